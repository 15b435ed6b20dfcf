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
  localparam int unsigned TAG_SEL_W = $clog2(TAGS);
  localparam int unsigned AR_DEPTH = 4;
  localparam int unsigned AR_CNT_W = $clog2(AR_DEPTH + 1);

  typedef logic [ID_COUNT-1:0] id_mask_t;
  typedef logic [TAGS-1:0] tag_mask_t;

  // ARID pool and burst tags
  id_mask_t r_open;
  id_mask_t stale;
  id_mask_t is_ctrl;
  logic id_cand_valid;
  logic [AXI_ID_W-1:0] id_cand;
  logic free_valid;
  logic [AXI_ID_W-1:0] free_id;
  tag_mask_t tag_open;
  logic [AXI_ID_W-1:0] tag_id[TAGS];
  logic tag_free;
  logic [TAG_IDX_W-1:0] tag_next;
  logic done_orphan;
  logic done_pred_pending;
  logic [1:0] done_attempt;
  logic commit_succ_valid;
  logic commit_succ_parked;
  logic [MAX_RUN_W-1:0] time_bad_run;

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
  logic [INFO_CW_W-1:0] info_wdata;

  // AR path
  logic arq_pop;
  request_t arq_head;
  logic arq_empty;
  logic normal_pop;
  request_t normal_head;
  logic normal_empty;
  logic [AR_CNT_W-1:0] normal_count;
  logic urgent_pop;
  request_t urgent_head;
  logic urgent_empty;
  logic [AR_CNT_W-1:0] urgent_count;
  logic burst_urgent;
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
  logic retry_push;
  logic [TAG_IDX_W-1:0] retry_head;
  logic retry_empty;
  logic [AR_CNT_W-1:0] zero_count;
  logic chain_valid;
  logic to_pending;
  logic [TAG_IDX_W-1:0] to_tag;
  logic [TAG_IDX_W-1:0] sum_raddr;
  logic [TAG_SEL_W-1:0] l2_index;
  logic commit_go;
  logic [TAG_IDX_W-1:0] succ_of_commit;
  logic look_timeout;
  logic look_corr;
  logic look_uncorr;
  logic [MAX_RUN_W-1:0] look_run;
  logic [RUN_LEN_W-1:0] look_offset;
  logic commit_idle;

  // Timeout sweep over the tags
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
  err_t err_next;
  logic job_failed;
  evt_t evt_next;

  assign stop  = job.stop;
  assign flush = job.flush;
  assign esz   = job.cfg.esz;

  // ARID pool
  ibs_read_ids #(
      .ID_COUNT(ID_COUNT)
  ) u_ids (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .ar_load         (ar_load),
      .ar_load_ctrl    (use_ctrl),
      .ar_fire         (ar_fire),
      .ar_pending_chunk(ar_valid_q && !ar_ctrl_q),
      .ar_id           (ar_id_q),
      .free_valid      (free_valid),
      .free_id         (free_id),
      .expire_valid    (expire_chunk || time_bad),
      .expire_id       (tag_id[hit_index]),
      .ctrl_expired    (ctrl_expired),
      .ctrl_id         (ctrl_id),
      .cand_valid      (id_cand_valid),
      .cand            (id_cand),
      .r_open          (r_open),
      .stale           (stale),
      .is_ctrl         (is_ctrl)
  );

  // Burst tags
  ibs_read_tags #(
      .LEVELS(LEVELS),
      .TAGS  (TAGS)
  ) u_tags (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (flush),
      .issue_take        (issue_take),
      .issue_run         (issue_run),
      .release_valid     (release_valid),
      .release_tag       (release_tag),
      .burst_valid       (burst_valid),
      .burst_tag         (burst_tag),
      .burst_run         (burst_info.run),
      .burst_prev_valid  (burst_prev_valid),
      .burst_prev_tag    (burst_prev_tag),
      .ar_fire_chunk     (ar_fire && !ar_ctrl_q),
      .ar_tag            (ar_index),
      .ar_id             (ar_id_q),
      .end_open          (end_valid && !end_ctrl && !end_stale),
      .end_tag           (end_tag),
      .done_valid        (done_valid),
      .done_tag          (done_index),
      .done_fail         (done_outcome != OUT_OKAY && !retry_push),
      .done_park         (done_live && done_outcome == OUT_OKAY && !commit_push),
      .retry_push        (retry_push),
      .commit_go         (commit_go),
      .commit_tag        (l2_index),
      .drop_hold         (stop && retry_hold),
      .drop_hold_tag     (retry_hold_req.tag),
      .drop_queued       (arq_drop),
      .drop_queued_tag   (arq_head.tag),
      .drop_retry        (stop && !retry_empty),
      .drop_retry_tag    (retry_head),
      .look_tag          (hit_index),
      .free              (tag_free),
      .next              (tag_next),
      .open              (tag_open),
      .done_orphan       (done_orphan),
      .done_pred_pending (done_pred_pending),
      .done_attempt      (done_attempt),
      .commit_succ_valid (commit_succ_valid),
      .commit_succ       (succ_of_commit),
      .commit_succ_parked(commit_succ_parked),
      .tag_id            (tag_id),
      .look_run          (time_bad_run)
  );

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
      .ar_count        (normal_count),
      .ar_urgent_count (urgent_count),
      .zero_count      (zero_count),
      .burst_valid     (burst_valid),
      .burst_tag       (burst_tag),
      .burst_urgent    (burst_urgent),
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

  ibs_secded_enc #(
      .DATA_W(INFO_W)
  ) u_info_enc (
      .data(burst_info),
      .cw  (info_wdata)
  );

  // Chunk bursts wait here for an ARID and the AR channel, urgent ones first
  assign arq_empty = urgent_empty && normal_empty;
  assign arq_head = urgent_empty ? normal_head : urgent_head;
  assign arq_drop = stop && !arq_empty;
  assign urgent_pop = arq_pop && !urgent_empty;
  assign normal_pop = arq_pop && urgent_empty;

  // Unused FIFO status outputs are left open.
  /* verilator lint_off PINCONNECTEMPTY */
  ibs_fifo #(
      .WIDTH($bits(request_t)),
      .DEPTH(AR_DEPTH)
  ) u_arq_urgent (
      .clk  (clk),
      .rst_n(rst_n && !flush),
      .push (burst_valid && burst_urgent && !flush),
      .wdata({burst_tag, burst_info.line, burst_info.len}),
      .pop  (urgent_pop),
      .rdata(urgent_head),
      .full (),
      .empty(urgent_empty),
      .count(urgent_count)
  );

  ibs_fifo #(
      .WIDTH($bits(request_t)),
      .DEPTH(AR_DEPTH)
  ) u_arq_normal (
      .clk  (clk),
      .rst_n(rst_n && !flush),
      .push (burst_valid && !burst_urgent && !flush),
      .wdata({burst_tag, burst_info.line, burst_info.len}),
      .pop  (normal_pop),
      .rdata(normal_head),
      .full (),
      .empty(normal_empty),
      .count(normal_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Retries go first, then control reads, then urgent and normal chunks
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
      .sum_raddr(sum_raddr),
      .sum_rdata(sum_rdata),
      .info_corr(info_corr),
      .info_uncorr(info_uncorr),
      .sum_bad(sum_bad),
      .bad_run(bad_run),
      .idle(beats_idle)
  );

  assign m_axi_rd_rready = rready && rst_n;
  assign done_index = TAG_SEL_W'(done_tag);
  assign done_live = done_valid && !flush && !done_orphan;

  // Commit finished bursts in chunk order
  ibs_read_commit #(
      .LEVELS  (LEVELS),
      .TAGS    (TAGS),
      .AR_DEPTH(AR_DEPTH)
  ) u_commit (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (job.start),
      .stop              (stop),
      .flush             (flush),
      .seed_count        (job.seed.in_count),
      .seed_sum          (job.seed.in_sum),
      .job_failed        (job_failed),
      .info_we           (burst_valid),
      .info_waddr        (burst_tag),
      .info_wdata        (info_wdata),
      .done_live         (done_live),
      .done_tag          (done_tag),
      .done_outcome      (done_outcome),
      .done_attempt      (done_attempt),
      .done_pred_pending (done_pred_pending),
      .commit_succ_valid (commit_succ_valid),
      .commit_succ       (succ_of_commit),
      .commit_succ_parked(commit_succ_parked),
      .zero_valid        (zero_valid),
      .zero_run          (zero_run),
      .zero_chunk        (zero_chunk),
      .zero_count        (zero_count),
      .sum_re            (sum_re),
      .sum_raddr         (sum_raddr),
      .sum_rdata         (sum_rdata),
      .to_pending        (to_pending),
      .to_tag            (to_tag),
      .retry_taken       (ar_load && use_retry),
      .commit_push       (commit_push),
      .retry_push        (retry_push),
      .commit_go         (commit_go),
      .commit_tag        (l2_index),
      .chain_valid       (chain_valid),
      .retry_hold        (retry_hold),
      .retry_hold_req    (retry_hold_req),
      .retry_empty       (retry_empty),
      .retry_head        (retry_head),
      .look_timeout      (look_timeout),
      .look_corr         (look_corr),
      .look_uncorr       (look_uncorr),
      .look_run          (look_run),
      .look_offset       (look_offset),
      .in_count          (job.in_count),
      .in_sum            (job.in_sum),
      .chunk             (chunk),
      .arrive            (arrive),
      .idle              (commit_idle)
  );

  // Time the chunk bursts
  ibs_read_timer #(
      .ID_COUNT(ID_COUNT)
  ) u_timer (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .timeout      (job.cfg.timeout),
      .ar_fire_chunk(ar_fire && !ar_ctrl_q),
      .ar_tag       (ar_index),
      .tag_open     (tag_open),
      .stale        (stale),
      .tag_id       (tag_id),
      .hold         (chain_valid),
      .expire       (expire_chunk),
      .time_bad     (time_bad),
      .hit_tag      (hit_index),
      .pending      (to_pending),
      .pending_tag  (to_tag)
  );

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

  // Report the fault with the highest priority this cycle
  always_comb begin
    err_next = '0;
    if (done_live &&
        (done_outcome == OUT_DECERR || (done_outcome == OUT_SLVERR && !retry_push && !stop))) begin
      err_next.valid = 1'b1;
      err_next.code = done_outcome == OUT_DECERR ? ERR_RD_DECERR : ERR_RD_SLVERR;
      err_next.run = 32'(done_run);
      err_next.offset = 32'(done_offset);
    end else if (look_timeout) begin
      err_next.valid = 1'b1;
      err_next.code = ERR_RD_TIMEOUT;
      err_next.run = 32'(look_run);
      err_next.offset = 32'(look_offset);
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
    end else if (look_uncorr) begin
      err_next.valid = 1'b1;
      err_next.code  = ERR_STATE_ECC;
      err_next.run   = 32'(look_run);
    end else if (time_bad) begin
      err_next.valid = 1'b1;
      err_next.code  = ERR_STATE_ECC;
      err_next.run   = 32'(time_bad_run);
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
    evt_next.state_corr = issue_ecc_corr || info_corr || look_corr;
    evt_next.state_uncorr = issue_ecc_uncorr || info_uncorr || sum_bad || look_uncorr || time_bad;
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
          !ar_valid_q && commit_idle && !to_pending && ctrl_idle;
    end
  end

endmodule
