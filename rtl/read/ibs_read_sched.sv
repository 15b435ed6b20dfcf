// Read scheduler

module ibs_read_sched
  import ibs_pkg::*;
  import ibs_read_pkg::*;
#(
    parameter int unsigned LEVELS   = 12,
    parameter int unsigned ID_COUNT = RD_IDS
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
           ibs_job_if.rd                                job,
           ibs_ctrl_rd_if.rd                            ctrl,
           ibs_run_load_if.rd                           load,
           ibs_beat_if.rd                               beat,
           ibs_chunk_if.rd                              chunk,
           ibs_arrive_if.rd                             arrive,
           ibs_refill_if.rd                             refill,
           ibs_err_if.src                               err,
    output ibs_pkg::evt_t                               evt,
    output logic              [  ibs_pkg::AXI_ID_W-1:0] m_axi_rd_arid,
    output logic              [ibs_pkg::AXI_ADDR_W-1:0] m_axi_rd_araddr,
    output logic              [                    7:0] m_axi_rd_arlen,
    output logic              [                    2:0] m_axi_rd_arsize,
    output logic              [                    1:0] m_axi_rd_arburst,
    output logic              [                    3:0] m_axi_rd_arcache,
    output logic              [                    2:0] m_axi_rd_arprot,
    output logic                                        m_axi_rd_arvalid,
    input  logic                                        m_axi_rd_arready,
    input  logic              [  ibs_pkg::AXI_ID_W-1:0] m_axi_rd_rid,
    input  logic              [ibs_pkg::AXI_DATA_W-1:0] m_axi_rd_rdata,
    input  logic              [                    1:0] m_axi_rd_rresp,
    input  logic                                        m_axi_rd_rlast,
    input  logic                                        m_axi_rd_rvalid,
    output logic                                        m_axi_rd_rready
);

  localparam int unsigned TAGS = 2 * ID_COUNT;
  localparam int unsigned SLOT_W = $clog2(ID_COUNT);
  localparam int unsigned TAG_SEL_W = $clog2(TAGS);
  localparam int unsigned SWEEP_W = TAG_SEL_W - 1;
  localparam int unsigned AR_DEPTH = 4;
  localparam int unsigned AR_CNT_W = $clog2(AR_DEPTH + 1);

  typedef logic [ID_COUNT-1:0] id_mask_t;
  typedef logic [TAGS-1:0] tag_mask_t;

  typedef struct packed {
    logic [TAG_IDX_W-1:0] tag;
    logic [LINE_W-1:0] line;
    logic [1:0] len;
  } request_t;

  typedef enum logic [1:0] {
    LOOK_COMMIT  = 2'd0,
    LOOK_ZERO    = 2'd1,
    LOOK_RETRY   = 2'd2,
    LOOK_TIMEOUT = 2'd3
  } look_e;

  // ARID pool
  id_mask_t id_busy;
  id_mask_t r_open;
  id_mask_t stale;
  id_mask_t is_ctrl;
  logic id_free;
  logic [AXI_ID_W-1:0] id_next;
  logic id_pick_valid;
  logic [AXI_ID_W-1:0] id_pick;
  logic id_cand_valid;
  logic [AXI_ID_W-1:0] id_cand;
  logic free_valid;
  logic [AXI_ID_W-1:0] free_id;
  id_mask_t id_alloc;
  id_mask_t id_release;

  // Burst tags, which hold a chunk from issue to commit
  tag_mask_t tag_busy;
  tag_mask_t tag_open;
  tag_mask_t pred_pending;
  tag_mask_t parked;
  tag_mask_t succ_valid;
  tag_mask_t rlast_pend;
  tag_mask_t orphan;
  logic [TAG_IDX_W-1:0] succ_tag[TAGS];
  logic [MAX_RUN_W-1:0] tag_run[TAGS];
  logic [1:0] attempt[TAGS];
  logic [AXI_ID_W-1:0] tag_id[TAGS];
  logic tag_free;
  logic [TAG_IDX_W-1:0] tag_next;
  logic tag_pick_valid;
  logic [TAG_IDX_W-1:0] tag_pick;
  tag_mask_t tag_alloc;
  tag_mask_t tag_release;

  logic stop;
  logic flush;
  logic [1:0] esz;

  // Issue pipeline
  logic issue_take;
  logic [LEVELS-1:0] issue_run;
  logic burst_valid;
  logic [TAG_IDX_W-1:0] burst_tag;
  burst_info_t burst_info;
  logic burst_prev_valid;
  logic [TAG_IDX_W-1:0] burst_prev_tag;
  logic release_valid;
  logic [TAG_IDX_W-1:0] release_tag;
  logic zero_valid;
  logic [LEVELS-1:0] zero_run;
  logic [CHUNK_W-1:0] zero_chunk;
  logic issue_ecc_corr;
  logic issue_ecc_uncorr;
  logic [LEVELS-1:0] issue_ecc_run;
  logic issue_idle;
  logic link;
  logic [TAG_SEL_W-1:0] prev_index;
  logic [INFO_CW_W-1:0] info_wdata;

  // AR path
  logic arq_pop;
  request_t arq_head;
  logic arq_empty;
  logic [AR_CNT_W-1:0] arq_count;
  logic arq_drop;
  logic retry_hold;
  request_t retry_hold_req;
  logic ar_valid_q;
  logic [AXI_ID_W-1:0] ar_id_q;
  request_t ar_req_q;
  logic ar_retry_q;
  logic ar_ctrl_q;
  logic ar_source;
  logic ar_load;
  logic ar_fire;
  logic [TAG_SEL_W-1:0] ar_index;
  logic use_retry;
  logic use_ctrl;

  // Beat pipeline
  logic accepted;
  logic stray;
  logic end_valid;
  logic [TAG_IDX_W-1:0] end_tag;
  logic end_stale;
  logic end_ctrl;
  logic ctrl_beat_valid;
  logic [CTRL_TAG_W-1:0] ctrl_beat_tag;
  logic [1:0] ctrl_beat_num;
  logic [AXI_DATA_W-1:0] ctrl_beat_data;
  logic ctrl_beat_last;
  outcome_e ctrl_beat_outcome;
  logic done_valid;
  logic [TAG_IDX_W-1:0] done_tag;
  outcome_e done_outcome;
  logic [MAX_RUN_W-1:0] done_run;
  logic [RUN_LEN_W-1:0] done_offset;
  logic [TAG_SEL_W-1:0] done_index;
  logic done_live;
  logic sum_re;
  partial_t sum_rdata;
  logic info_corr;
  logic info_uncorr;
  logic sum_bad;
  logic [MAX_RUN_W-1:0] bad_run;
  logic beats_idle;
  logic rready;

  // Completion and lookups
  logic commit_push;
  logic commit_pop;
  logic [TAG_IDX_W-1:0] commit_head;
  logic commit_empty;
  logic retry_push;
  logic retry_pop;
  logic [TAG_IDX_W-1:0] retry_head;
  logic retry_empty;
  logic zero_pop;
  logic [LEVELS+CHUNK_W-1:0] zero_head;
  logic zero_empty;
  logic [AR_CNT_W-1:0] zero_count;
  logic chain_valid;
  logic [TAG_IDX_W-1:0] chain_tag;
  logic to_pending;
  logic [TAG_IDX_W-1:0] to_tag;
  logic retry_busy;

  logic l0_valid;
  look_e l0_kind;
  logic [TAG_IDX_W-1:0] l0_tag;
  logic l1_valid;
  look_e l1_kind;
  logic [TAG_IDX_W-1:0] l1_tag;
  logic [LEVELS+CHUNK_W-1:0] l1_zero;
  logic [INFO_CW_W-1:0] info_b_rdata;
  burst_info_t info_b_dec;
  logic info_b_corr;
  logic info_b_uncorr;
  logic l2_valid;
  look_e l2_kind;
  logic [TAG_IDX_W-1:0] l2_tag;
  logic [TAG_SEL_W-1:0] l2_index;
  logic [LEVELS+CHUNK_W-1:0] l2_zero;
  // The first counted slot matters only on the beat path.
  /* verilator lint_off UNUSEDSIGNAL */
  burst_info_t l2_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic l2_corr;
  logic l2_uncorr;
  logic [2:0] l2_count;
  logic [CRC_W-1:0] l2_sum;
  logic commit_go;
  logic [TAG_IDX_W-1:0] succ_of_commit;

  // Timeout sweep over the tags
  logic [TIME_W-1:0] now;
  logic [SWEEP_W-1:0] sweep_index;
  logic [TIME_W:0] time_rdata[2];
  logic t1_valid;
  logic [SWEEP_W-1:0] t1_index;
  logic [1:0] t1_fresh;
  logic t2_valid;
  logic [SWEEP_W-1:0] t2_index;
  logic [1:0] t2_fresh;
  logic [TIME_W-1:0] t2_age[2];
  logic [1:0] t2_perr;
  logic [1:0] t2_live;
  logic [1:0] t2_expired;
  logic [TAG_SEL_W-1:0] hit_index;
  logic expire_chunk;
  logic time_bad;

  // Control reads
  logic ctrl_send;
  logic [LINE_W-1:0] ctrl_line;
  logic [1:0] ctrl_len;
  logic ctrl_send_retry;
  logic [CTRL_TAG_W-1:0] ctrl_slot;
  logic [AXI_ID_W-1:0] ctrl_id;
  logic ctrl_expired;
  logic ctrl_fail;
  err_code_e ctrl_fail_code;
  logic ctrl_slverr;
  logic ctrl_decerr;
  logic ctrl_idle;

  // Totals, errors and events
  logic [CNT_W-1:0] in_count;
  logic [CRC_W-1:0] in_sum;
  err_t err_next;
  logic job_failed;
  evt_t evt_next;

  assign stop  = job.stop;
  assign flush = job.flush;
  assign esz   = job.cfg.esz;

  // Pick the lowest free ARID and tag a cycle ahead. The held candidate is
  // left out of the pick so the next one is ready when it is taken. With no
  // candidate held, an ARID returned by an RLAST handshake goes straight to
  // the AR register, so it is on the bus again in the next cycle.
  always_comb begin
    id_mask_t taken;
    taken = id_busy;
    if (id_free) begin
      taken[SLOT_W'(id_next)] = 1'b1;
    end
    id_pick_valid = 1'b0;
    id_pick = '0;
    for (int i = ID_COUNT - 1; i >= 0; i--) begin
      if (!taken[i]) begin
        id_pick_valid = 1'b1;
        id_pick = AXI_ID_W'(i);
      end
    end
  end

  always_comb begin
    tag_mask_t taken;
    taken = tag_busy;
    if (tag_free) begin
      taken[TAG_SEL_W'(tag_next)] = 1'b1;
    end
    tag_pick_valid = 1'b0;
    tag_pick = '0;
    for (int i = TAGS - 1; i >= 0; i--) begin
      if (!taken[i]) begin
        tag_pick_valid = 1'b1;
        tag_pick = TAG_IDX_W'(i);
      end
    end
  end

  assign id_cand_valid = id_free || free_valid;
  assign id_cand = id_free ? id_next : free_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_free  <= 1'b0;
      tag_free <= 1'b0;
    end else begin
      if (!id_free || ar_load) begin
        id_free <= id_pick_valid || (free_valid && !(ar_load && !id_free));
      end
      if (!tag_free || issue_take) begin
        tag_free <= tag_pick_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!id_free || ar_load) begin
      id_next <= id_pick_valid ? id_pick : free_id;
    end
    if (!tag_free || issue_take) begin
      tag_next <= tag_pick;
    end
  end

  ibs_read_issue #(
      .LEVELS  (LEVELS),
      .AR_DEPTH(AR_DEPTH)
  ) u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (job.start),
      .stop            (stop),
      .flush           (flush),
      .num_runs        (job.cfg.num_runs),
      .esz             (esz),
      .load_valid      (load.valid),
      .load_ready      (load.ready),
      .load_run        (load.run),
      .load_line       (load.base[AXI_ADDR_W-1:6]),
      .load_length     (load.length),
      .load_first      (load.first),
      .load_arrived    (load.arrived),
      .refill_valid    (refill.valid),
      .refill_ready    (refill.ready),
      .refill_run      (refill.run),
      .refill_urgent   (refill.urgent),
      .tag_free        (tag_free),
      .tag_next        (tag_next),
      .tag_take        (issue_take),
      .take_run        (issue_run),
      .ar_count        (arq_count),
      .zero_count      (zero_count),
      .burst_valid     (burst_valid),
      .burst_tag       (burst_tag),
      .burst_info      (burst_info),
      .burst_prev_valid(burst_prev_valid),
      .burst_prev_tag  (burst_prev_tag),
      .release_valid   (release_valid),
      .release_tag     (release_tag),
      .zero_valid      (zero_valid),
      .zero_run        (zero_run),
      .zero_chunk      (zero_chunk),
      .ecc_corr        (issue_ecc_corr),
      .ecc_uncorr      (issue_ecc_uncorr),
      .ecc_run         (issue_ecc_run),
      .idle            (issue_idle)
  );

  // Chain a chunk behind its predecessor when that one is not added yet
  assign prev_index = TAG_SEL_W'(burst_prev_tag);
  assign link = burst_prev_valid && 32'(burst_prev_tag) < TAGS && burst_prev_tag != burst_tag &&
      tag_busy[prev_index] && tag_run[prev_index] == burst_info.run &&
      !(commit_go && l2_tag == burst_prev_tag);

  ibs_secded_enc #(
      .DATA_W(INFO_W)
  ) u_info_enc (
      .data(burst_info),
      .cw  (info_wdata)
  );

  ibs_ram_1r1w #(
      .WIDTH(INFO_CW_W),
      .DEPTH(TAGS)
  ) u_info_b (
      .clk  (clk),
      .we   (burst_valid),
      .waddr(TAG_SEL_W'(burst_tag)),
      .wdata(info_wdata),
      .re   (l0_valid),
      .raddr(TAG_SEL_W'(l0_tag)),
      .rdata(info_b_rdata)
  );

  // Chunk bursts wait here for an ARID and the AR channel
  assign arq_drop = stop && !arq_empty;

  // Unused FIFO status outputs are left open.
  /* verilator lint_off PINCONNECTEMPTY */
  ibs_fifo #(
      .WIDTH($bits(request_t)),
      .DEPTH(AR_DEPTH)
  ) u_arq (
      .clk  (clk),
      .rst_n(rst_n && !flush),
      .push (burst_valid && !flush),
      .wdata({burst_tag, burst_info.line, burst_info.len}),
      .pop  (arq_pop),
      .rdata(arq_head),
      .full (),
      .empty(arq_empty),
      .count(arq_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Retries go first, then control reads, then chunks
  assign use_retry = retry_hold;
  assign use_ctrl  = !retry_hold && ctrl_send;
  assign ar_source = retry_hold || ctrl_send || !arq_empty;
  assign ar_load   = (!ar_valid_q || m_axi_rd_arready) && !stop && id_cand_valid && ar_source;
  assign ar_fire   = ar_valid_q && m_axi_rd_arready;
  assign arq_pop   = arq_drop || (ar_load && !use_retry && !use_ctrl);
  assign ar_index  = TAG_SEL_W'(ar_req_q.tag);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
    end else if (ar_fire) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      ar_id_q <= id_cand;
      ar_retry_q <= use_retry || (use_ctrl && ctrl_send_retry);
      ar_ctrl_q <= use_ctrl;
      if (use_retry) begin
        ar_req_q <= retry_hold_req;
      end else if (use_ctrl) begin
        ar_req_q <= {TAG_IDX_W'(ctrl_slot), ctrl_line, ctrl_len};
      end else begin
        ar_req_q <= arq_head;
      end
    end
  end

  assign m_axi_rd_arvalid = ar_valid_q && rst_n;
  assign m_axi_rd_arid = ar_id_q;
  assign m_axi_rd_araddr = {ar_req_q.line, 6'd0};
  assign m_axi_rd_arlen = {6'd0, ar_req_q.len};
  assign m_axi_rd_arsize = AXSIZE_64B;
  assign m_axi_rd_arburst = AXBURST_INCR;
  assign m_axi_rd_arcache = AXCACHE_NORMAL;
  assign m_axi_rd_arprot = AXPROT_DATA;

  // Route R beats
  ibs_read_beats #(
      .LEVELS  (LEVELS),
      .ID_COUNT(ID_COUNT)
  ) u_beats (
      .clk(clk),
      .rst_n(rst_n),
      .esz(esz),
      .rid(m_axi_rd_rid),
      .rdata(m_axi_rd_rdata),
      .rresp(m_axi_rd_rresp),
      .rlast(m_axi_rd_rlast),
      .rvalid(m_axi_rd_rvalid),
      .rready(rready),
      .r_open(r_open),
      .stale(stale),
      .is_ctrl(is_ctrl),
      .map_we(ar_load),
      .map_id(id_cand),
      .map_tag(use_retry ? retry_hold_req.tag : use_ctrl ? TAG_IDX_W'(ctrl_slot) : arq_head.tag),
      .info_we(burst_valid),
      .info_waddr(burst_tag),
      .info_wdata(info_wdata),
      .accepted(accepted),
      .stray(stray),
      .free_valid(free_valid),
      .free_id(free_id),
      .end_valid(end_valid),
      .end_tag(end_tag),
      .end_stale(end_stale),
      .end_ctrl(end_ctrl),
      .ctrl_valid(ctrl_beat_valid),
      .ctrl_tag(ctrl_beat_tag),
      .ctrl_beat(ctrl_beat_num),
      .ctrl_data(ctrl_beat_data),
      .ctrl_last(ctrl_beat_last),
      .ctrl_outcome(ctrl_beat_outcome),
      .beat_valid(beat.valid),
      .beat_ready(beat.ready),
      .beat_run(beat.run),
      .beat_half(beat.half),
      .beat_num(beat.beat),
      .beat_data(beat.data),
      .beat_seed(beat.seed),
      .beat_seed_slot(beat.seed_slot),
      .beat_seed_only(beat.seed_only),
      .done_valid(done_valid),
      .done_tag(done_tag),
      .done_outcome(done_outcome),
      .done_run(done_run),
      .done_offset(done_offset),
      .sum_re(sum_re),
      .sum_raddr(l0_tag),
      .sum_rdata(sum_rdata),
      .info_corr(info_corr),
      .info_uncorr(info_uncorr),
      .sum_bad(sum_bad),
      .bad_run(bad_run),
      .idle(beats_idle)
  );

  assign m_axi_rd_rready = rready && rst_n;
  assign done_index = TAG_SEL_W'(done_tag);
  assign done_live = done_valid && !flush && !orphan[done_index];

  // Queue finished attempts
  assign commit_push = done_live && done_outcome == OUT_OKAY &&
      (!pred_pending[done_index] ||
       (commit_go && succ_valid[l2_index] && succ_of_commit == done_tag));
  assign retry_push = done_live && done_outcome == OUT_SLVERR && !stop &&
      attempt[done_index] < 2'(RD_RETRIES);

  // Unused FIFO status outputs are left open.
  /* verilator lint_off PINCONNECTEMPTY */
  ibs_fifo #(
      .WIDTH(TAG_IDX_W),
      .DEPTH(TAGS)
  ) u_commit_q (
      .clk  (clk),
      .rst_n(rst_n && !flush),
      .push (commit_push),
      .wdata(done_tag),
      .pop  (commit_pop),
      .rdata(commit_head),
      .full (),
      .empty(commit_empty),
      .count()
  );

  ibs_fifo #(
      .WIDTH(TAG_IDX_W),
      .DEPTH(TAGS)
  ) u_retry_q (
      .clk  (clk),
      .rst_n(rst_n && !flush),
      .push (retry_push),
      .wdata(done_tag),
      .pop  (retry_pop),
      .rdata(retry_head),
      .full (),
      .empty(retry_empty),
      .count()
  );

  ibs_fifo #(
      .WIDTH(LEVELS + CHUNK_W),
      .DEPTH(AR_DEPTH)
  ) u_zero_q (
      .clk  (clk),
      .rst_n(rst_n && !flush),
      .push (zero_valid && !flush),
      .wdata({zero_run, zero_chunk}),
      .pop  (zero_pop),
      .rdata(zero_head),
      .full (),
      .empty(zero_empty),
      .count(zero_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Look up one tag per cycle for a commit, retry or timeout report
  assign retry_busy = retry_hold || (l1_valid && l1_kind == LOOK_RETRY) ||
      (l2_valid && l2_kind == LOOK_RETRY);

  always_comb begin
    l0_valid = 1'b1;
    l0_kind = LOOK_COMMIT;
    l0_tag = commit_head;
    commit_pop = 1'b0;
    retry_pop = 1'b0;
    zero_pop = 1'b0;
    if (chain_valid) begin
      l0_tag = chain_tag;
    end else if (to_pending) begin
      l0_kind = LOOK_TIMEOUT;
      l0_tag  = to_tag;
    end else if (!retry_empty && !retry_busy && !stop) begin
      l0_kind   = LOOK_RETRY;
      l0_tag    = retry_head;
      retry_pop = 1'b1;
    end else if (!zero_empty) begin
      l0_kind  = LOOK_ZERO;
      zero_pop = 1'b1;
    end else if (!commit_empty) begin
      commit_pop = 1'b1;
    end else begin
      l0_valid = 1'b0;
    end
    if (flush) begin
      l0_valid = 1'b0;
    end
    if (stop && !retry_empty) begin
      retry_pop = 1'b1;
    end
  end

  assign sum_re = l0_valid && l0_kind == LOOK_COMMIT;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      l1_valid <= 1'b0;
      l2_valid <= 1'b0;
    end else begin
      l1_valid <= l0_valid;
      l2_valid <= l1_valid;
    end
  end

  always_ff @(posedge clk) begin
    l1_kind <= l0_kind;
    l1_tag  <= l0_tag;
    l1_zero <= zero_head;
  end

  ibs_secded_dec #(
      .DATA_W(INFO_W)
  ) u_info_b_dec (
      .cw           (info_b_rdata),
      .data         (info_b_dec),
      .corrected    (info_b_corr),
      .uncorrectable(info_b_uncorr)
  );

  always_ff @(posedge clk) begin
    l2_kind <= l1_kind;
    l2_tag <= l1_tag;
    l2_zero <= l1_zero;
    l2_info <= info_b_dec;
    l2_corr <= info_b_corr && l1_kind != LOOK_ZERO;
    l2_uncorr <= (info_b_uncorr && l1_kind != LOOK_ZERO) || (l1_kind == LOOK_COMMIT && ^sum_rdata);
    l2_count <= sum_rdata.count;
    l2_sum <= sum_rdata.sum;
  end

  assign l2_index = TAG_SEL_W'(l2_tag);
  // Commit nothing once the job has failed. A chunk issued after its
  // predecessor failed for good is not chained, and would otherwise be shown
  // to staging out of order.
  assign commit_go = l2_valid && l2_kind == LOOK_COMMIT && !l2_uncorr && !job_failed;
  assign succ_of_commit = succ_tag[l2_index];

  // Add a committed chunk to the job totals and show it to staging
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_count <= '0;
      in_sum   <= '0;
    end else if (job.start) begin
      in_count <= job.seed.in_count;
      in_sum   <= job.seed.in_sum;
    end else if (commit_go) begin
      in_count <= in_count + CNT_W'(l2_count);
      in_sum   <= in_sum + l2_sum;
    end
  end

  assign job.in_count = in_count;
  assign job.in_sum   = in_sum;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chunk.valid <= 1'b0;
    end else begin
      chunk.valid <= (commit_go && !l2_info.seed_only) || (l2_valid && l2_kind == LOOK_ZERO);
    end
  end

  always_ff @(posedge clk) begin
    if (l2_kind == LOOK_ZERO) begin
      chunk.run    <= l2_zero[CHUNK_W+:LEVELS];
      chunk.half   <= 1'b0;
      chunk.first  <= 2'd0;
      chunk.count  <= 3'd0;
      chunk.last   <= 1'b1;
      chunk.number <= l2_zero[CHUNK_W-1:0];
    end else begin
      chunk.run    <= LEVELS'(l2_info.run);
      chunk.half   <= l2_info.half;
      chunk.first  <= l2_info.first;
      chunk.count  <= l2_info.limit - {1'b0, l2_info.first};
      chunk.last   <= l2_info.last;
      chunk.number <= l2_info.offset[RUN_LEN_W-1:2];
    end
  end

  // Report the new counted prefix of every chunk that adds entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrive.valid <= 1'b0;
    end else begin
      arrive.valid <= commit_go && l2_info.count_from < l2_info.limit;
    end
  end

  always_ff @(posedge clk) begin
    arrive.run   <= LEVELS'(l2_info.run);
    arrive.count <= {l2_info.offset[RUN_LEN_W-1:2], 2'd0} + RUN_LEN_W'(l2_info.limit);
  end

  // Hand on a successor that finished while waiting
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      chain_valid <= 1'b0;
    end else if (commit_go && succ_valid[l2_index] && parked[TAG_SEL_W'(succ_of_commit)]) begin
      chain_valid <= 1'b1;
    end else if (chain_valid) begin
      chain_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    chain_tag <= succ_of_commit;
  end

  // Hold a retry until an ARID is free
  always_ff @(posedge clk) begin
    if (!rst_n || flush || stop) begin
      retry_hold <= 1'b0;
    end else if (l2_valid && l2_kind == LOOK_RETRY && !l2_uncorr) begin
      retry_hold <= 1'b1;
    end else if (ar_load && use_retry) begin
      retry_hold <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (l2_valid && l2_kind == LOOK_RETRY) begin
      retry_hold_req <= {l2_tag, l2_info.line, l2_info.len};
    end
  end

  // Sweep the issue times of the tags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
      sweep_index <= '0;
      t1_valid <= 1'b0;
      t2_valid <= 1'b0;
    end else begin
      now <= now + 1'b1;
      sweep_index <= sweep_index + 1'b1;
      t1_valid <= 1'b1;
      t2_valid <= t1_valid;
    end
  end

  // Keep even and odd tags in separate banks so the sweep covers every tag in 128 cycles
  for (genvar b = 0; b < 2; b++) begin : g_time
    ibs_ram_1r1w #(
        .WIDTH(TIME_W + 1),
        .DEPTH(TAGS / 2)
    ) u_time (
        .clk  (clk),
        .we   (ar_fire && !ar_ctrl_q && ar_index[0] == 1'(b)),
        .waddr(ar_index[TAG_SEL_W-1:1]),
        .wdata({^now, now}),
        .re   (1'b1),
        .raddr(sweep_index),
        .rdata(time_rdata[b])
    );

    always_ff @(posedge clk) begin
      t1_fresh[b] <= !(ar_fire && !ar_ctrl_q && ar_index == {sweep_index, 1'(b)});
      t2_fresh[b] <= t1_fresh[b] && !(ar_fire && !ar_ctrl_q && ar_index == {t1_index, 1'(b)});
      t2_age[b]   <= now - time_rdata[b][TIME_W-1:0];
      t2_perr[b]  <= ^time_rdata[b];
    end

    assign t2_live[b] = t2_valid && t2_fresh[b] && tag_open[{t2_index, 1'(b)}] &&
        !stale[SLOT_W'(tag_id[{t2_index, 1'(b)}])];
    assign t2_expired[b] = t2_live[b] && !t2_perr[b] && job.cfg.timeout != '0 &&
        t2_age[b] > TIME_W'(job.cfg.timeout);
  end

  always_ff @(posedge clk) begin
    t1_index <= sweep_index;
    t2_index <= t1_index;
  end

  // Handle one tag per cycle, the other waits for the next pass
  always_comb begin
    hit_index = {t2_index, 1'b0};
    if (!t2_expired[0] && (t2_expired[1] || !(t2_live[0] && t2_perr[0]))) begin
      hit_index = {t2_index, 1'b1};
    end
  end

  assign expire_chunk = t2_expired[hit_index[0]] && !to_pending;
  assign time_bad = t2_live[hit_index[0]] && t2_perr[hit_index[0]] && !t2_expired[hit_index[0]];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      to_pending <= 1'b0;
    end else if (expire_chunk) begin
      to_pending <= 1'b1;
    end else if (!chain_valid) begin
      to_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (expire_chunk) begin
      to_tag <= TAG_IDX_W'(hit_index);
    end
  end

  // Control reads
  ibs_read_ctrl u_ctrl (
      .clk         (clk),
      .rst_n       (rst_n),
      .stop        (stop),
      .timeout     (job.cfg.timeout),
      .req_valid   (ctrl.req_valid),
      .req_ready   (ctrl.req_ready),
      .req_line    (ctrl.req_addr[AXI_ADDR_W-1:6]),
      .req_beats   (ctrl.req_beats),
      .req_tag     (ctrl.req_tag),
      .rsp_valid   (ctrl.rsp_valid),
      .rsp_data    (ctrl.rsp_data),
      .rsp_last    (ctrl.rsp_last),
      .rsp_err     (ctrl.rsp_err),
      .rsp_tag     (ctrl.rsp_tag),
      .send        (ctrl_send),
      .send_line   (ctrl_line),
      .send_len    (ctrl_len),
      .send_retry  (ctrl_send_retry),
      .send_slot   (ctrl_slot),
      .sent        (ar_load && use_ctrl),
      .sent_id     (id_cand),
      .fired       (ar_fire && ar_ctrl_q),
      .fired_slot  (CTRL_TAG_W'(ar_req_q.tag)),
      .ended       (end_valid && end_ctrl && !end_stale),
      .ended_slot  (CTRL_TAG_W'(end_tag)),
      .beat_valid  (ctrl_beat_valid),
      .beat_slot   (ctrl_beat_tag),
      .beat_num    (ctrl_beat_num),
      .beat_data   (ctrl_beat_data),
      .beat_last   (ctrl_beat_last),
      .beat_outcome(ctrl_beat_outcome),
      .id          (ctrl_id),
      .expired     (ctrl_expired),
      .fail        (ctrl_fail),
      .fail_code   (ctrl_fail_code),
      .slverr      (ctrl_slverr),
      .decerr      (ctrl_decerr),
      .idle        (ctrl_idle)
  );

  // Take ARIDs at AR load and return them at RLAST
  always_comb begin
    id_alloc   = '0;
    id_release = '0;
    if (ar_load) begin
      id_alloc[SLOT_W'(id_cand)] = 1'b1;
    end
    if (free_valid) begin
      id_release[SLOT_W'(free_id)] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_busy <= '0;
      r_open  <= '0;
      stale   <= '0;
      is_ctrl <= '0;
    end else begin
      id_busy <= (id_busy & ~id_release) | id_alloc;
      if (ar_load) begin
        is_ctrl[SLOT_W'(id_cand)] <= use_ctrl;
        stale[SLOT_W'(id_cand)]   <= 1'b0;
      end
      if (ar_fire) begin
        r_open[SLOT_W'(ar_id_q)] <= 1'b1;
      end
      if (free_valid) begin
        r_open[SLOT_W'(free_id)] <= 1'b0;
      end
      // An ID freed by RLAST in the cycle its deadline passes may already be
      // taken again, so the new burst must not inherit the stale mark.
      if ((expire_chunk || time_bad) && !(ar_load && id_cand == tag_id[hit_index])) begin
        stale[SLOT_W'(tag_id[hit_index])] <= 1'b1;
      end
      if (ctrl_expired && !(ar_load && id_cand == ctrl_id)) begin
        stale[SLOT_W'(ctrl_id)] <= 1'b1;
      end
      if (flush) begin
        stale <= stale | (r_open & ~is_ctrl);
        if (ar_valid_q && !ar_ctrl_q) begin
          stale[SLOT_W'(ar_id_q)] <= 1'b1;
        end
      end
    end
  end

  // Take tags at issue and return them at commit or at a final failure
  always_comb begin
    tag_alloc   = '0;
    tag_release = '0;
    if (issue_take) begin
      tag_alloc[TAG_SEL_W'(tag_next)] = 1'b1;
    end
    if (release_valid) begin
      tag_release[TAG_SEL_W'(release_tag)] = 1'b1;
    end
    if (commit_go) begin
      tag_release[l2_index] = 1'b1;
    end
    if (done_valid && !flush &&
        (orphan[done_index] || (done_outcome != OUT_OKAY && !retry_push))) begin
      tag_release[done_index] = 1'b1;
    end
    if (stop && retry_hold) begin
      tag_release[TAG_SEL_W'(retry_hold_req.tag)] = 1'b1;
    end
    if (arq_drop) begin
      tag_release[TAG_SEL_W'(arq_head.tag)] = 1'b1;
    end
    if (stop && !retry_empty) begin
      tag_release[TAG_SEL_W'(retry_head)] = 1'b1;
    end
    if (flush) begin
      tag_release = tag_release | (tag_busy & ~rlast_pend);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_busy <= '0;
      tag_open <= '0;
      rlast_pend <= '0;
      orphan <= '0;
    end else begin
      tag_busy <= (tag_busy & ~tag_release) | tag_alloc;
      if (ar_fire && !ar_ctrl_q) begin
        tag_open[ar_index] <= 1'b1;
      end
      // Skip stale ARIDs, whose tag may already belong to a newer burst
      if (end_valid && !end_ctrl && !end_stale) begin
        tag_open[TAG_SEL_W'(end_tag)]   <= 1'b0;
        rlast_pend[TAG_SEL_W'(end_tag)] <= 1'b1;
      end
      if (done_valid) begin
        rlast_pend[done_index] <= 1'b0;
        orphan[done_index] <= 1'b0;
      end
      if (flush) begin
        orphan   <= orphan | rlast_pend;
        tag_open <= '0;
      end
    end
  end

  // Chunk order within a run
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pred_pending <= '0;
      parked <= '0;
      succ_valid <= '0;
    end else begin
      if (burst_valid) begin
        pred_pending[TAG_SEL_W'(burst_tag)] <= link;
        parked[TAG_SEL_W'(burst_tag)] <= 1'b0;
        succ_valid[TAG_SEL_W'(burst_tag)] <= 1'b0;
        if (link) begin
          succ_valid[prev_index] <= 1'b1;
        end
      end
      if (done_live && done_outcome == OUT_OKAY && !commit_push) begin
        parked[done_index] <= 1'b1;
      end
      if (commit_go && succ_valid[l2_index]) begin
        succ_valid[l2_index] <= 1'b0;
        pred_pending[TAG_SEL_W'(succ_of_commit)] <= 1'b0;
        parked[TAG_SEL_W'(succ_of_commit)] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (burst_valid && link) begin
      succ_tag[prev_index] <= burst_tag;
    end
    if (issue_take) begin
      tag_run[TAG_SEL_W'(tag_next)] <= MAX_RUN_W'(issue_run);
    end
    if (retry_push) begin
      attempt[done_index] <= attempt[done_index] + 1'b1;
    end
    if (burst_valid) begin
      attempt[TAG_SEL_W'(burst_tag)] <= '0;
    end
    if (ar_fire && !ar_ctrl_q) begin
      tag_id[ar_index] <= ar_id_q;
    end
  end

  // Report the fault with the highest priority this cycle
  always_comb begin
    err_next = '0;
    if (done_live &&
        (done_outcome == OUT_DECERR || (done_outcome == OUT_SLVERR && !retry_push && !stop))) begin
      err_next.valid = 1'b1;
      err_next.code = done_outcome == OUT_DECERR ? ERR_RD_DECERR : ERR_RD_SLVERR;
      err_next.run = 32'(done_run);
      err_next.offset = 32'(done_offset);
    end else if (l2_valid && l2_kind == LOOK_TIMEOUT && !l2_uncorr) begin
      err_next.valid = 1'b1;
      err_next.code = ERR_RD_TIMEOUT;
      err_next.run = 32'(l2_info.run);
      err_next.offset = 32'(l2_info.offset);
    end else if (ctrl_fail) begin
      err_next.valid = 1'b1;
      err_next.code  = ctrl_fail_code;
    end else if (issue_ecc_uncorr) begin
      err_next.valid = 1'b1;
      err_next.code  = ERR_STATE_ECC;
      err_next.run   = 32'(issue_ecc_run);
    end else if (info_uncorr || sum_bad) begin
      err_next.valid = 1'b1;
      err_next.code  = ERR_STATE_ECC;
      err_next.run   = 32'(bad_run);
    end else if (l2_valid && l2_uncorr && l2_kind != LOOK_ZERO) begin
      err_next.valid = 1'b1;
      err_next.code  = ERR_STATE_ECC;
      err_next.run   = 32'(l2_info.run);
    end else if (time_bad) begin
      err_next.valid = 1'b1;
      err_next.code  = ERR_STATE_ECC;
      err_next.run   = 32'(tag_run[hit_index]);
    end
    if (err_next.valid) begin
      err_next.unit = UNIT_READ;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.err <= '0;
    end else begin
      err.err <= err_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job.start || flush) begin
      job_failed <= 1'b0;
    end else if (err_next.valid) begin
      job_failed <= 1'b1;
    end
  end

  // Counter events
  always_comb begin
    evt_next = '0;
    evt_next.rd_beat = accepted;
    evt_next.rd_stray = stray;
    evt_next.rd_retry = ar_fire && ar_retry_q;
    evt_next.rd_slverr = (done_live && done_outcome == OUT_SLVERR) || ctrl_slverr;
    evt_next.rd_decerr = (done_live && done_outcome == OUT_DECERR) || ctrl_decerr;
    evt_next.rd_timeout = expire_chunk || ctrl_expired;
    evt_next.state_corr = issue_ecc_corr || info_corr || (l2_valid && l2_corr);
    evt_next.state_uncorr = issue_ecc_uncorr || info_uncorr || sum_bad ||
        (l2_valid && l2_uncorr && l2_kind != LOOK_ZERO) || time_bad;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt <= '0;
    end else begin
      evt <= evt_next;
    end
  end

  // Idle once nothing live is outstanding or queued
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job.rd_idle <= 1'b0;
    end else begin
      job.rd_idle <= !(|(r_open & ~stale)) && issue_idle && beats_idle && arq_empty &&
          !ar_valid_q && !retry_hold && retry_empty && commit_empty && zero_empty && !l1_valid &&
          !l2_valid && !chain_valid && !to_pending && ctrl_idle;
    end
  end

endmodule
