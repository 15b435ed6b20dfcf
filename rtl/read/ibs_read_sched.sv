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
           ibs_pick_if.rd                               pick,
           ibs_alloc_if.rd                              alloc,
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
  localparam int unsigned AR_DEPTH = 5;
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
  logic tag_free;
  logic [TAG_IDX_W-1:0] tag_next;
  logic done_orphan;
  logic done_pred_pending;
  logic [1:0] done_attempt;
  logic commit_succ_valid;
  logic commit_succ_parked;
  logic commit_parked;
  logic [1:0] sweep_open;
  logic [AXI_ID_W-1:0] sweep_id[2];
  logic [MAX_RUN_W-1:0] sweep_run[2];


  // Issue pipeline
  logic issue_take;
  logic name_valid;
  logic [TAG_IDX_W-1:0] name_tag;
  logic [LEVELS-1:0] name_run;
  logic burst_valid;
  logic [TAG_IDX_W-1:0] burst_tag;
  burst_info_t burst_info;
  logic burst_prev_valid;
  logic [TAG_IDX_W-1:0] burst_prev_tag;
  logic [TAG_IDX_W-1:0] prev_early;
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
  logic [AR_CNT_W-1:0] normal_count;
  logic [AR_CNT_W-1:0] urgent_count;
  logic arq_empty;
  logic arq_drop;
  logic [TAG_IDX_W-1:0] arq_tag;
  logic burst_urgent;
  logic retry_hold;
  request_t retry_hold_req;
  logic ar_load;
  logic use_retry;
  logic use_ctrl;
  logic [TAG_IDX_W-1:0] ar_load_tag;
  logic ar_fire;
  logic ar_valid_q;
  logic [AXI_ID_W-1:0] ar_id_q;
  logic [TAG_IDX_W-1:0] ar_tag_q;
  logic ar_retry_q;
  logic ar_ctrl_q;
  logic [TAG_SEL_W-1:0] ar_index;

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
  logic [TAG_IDX_W-1:0] done_early;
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
  logic [TAG_IDX_W-1:0] sum_raddr;
  logic [TAG_SEL_W-1:0] l2_index;
  logic [TAG_IDX_W-1:0] commit_early;
  logic commit_go;
  logic [TAG_IDX_W-1:0] succ_of_commit;
  logic finish_idle;

  // Timeout sweep over the tags
  logic [AXI_ID_W-1:0] hit_id;
  logic [TAG_SEL_W-2:0] sweep_row;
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

  // ARID pool
  ibs_read_ids #(
      .ID_COUNT(ID_COUNT)
  ) u_ids (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (job.flush),
      .ar_load         (ar_load),
      .ar_load_ctrl    (use_ctrl),
      .ar_fire         (ar_fire),
      .ar_pending_chunk(ar_valid_q && !ar_ctrl_q),
      .ar_id           (ar_id_q),
      .free_valid      (free_valid),
      .free_id         (free_id),
      .expire_valid    (expire_chunk || time_bad),
      .expire_id       (hit_id),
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
      .flush             (job.flush),
      .issue_take        (issue_take),
      .name_valid        (name_valid),
      .name_tag          (name_tag),
      .name_run          (name_run),
      .release_valid     (release_valid),
      .release_tag       (release_tag),
      .prev_early        (prev_early),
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
      .done_early        (done_early),
      .done_valid        (done_valid),
      .done_tag          (done_index),
      .done_fail         (done_outcome != OUT_OKAY && !retry_push),
      .done_park         (done_live && done_outcome == OUT_OKAY && !commit_push),
      .retry_push        (retry_push),
      .commit_early      (commit_early),
      .commit_go         (commit_go),
      .commit_tag        (l2_index),
      .drop_hold         (job.stop && retry_hold),
      .drop_hold_tag     (retry_hold_req.tag),
      .drop_queued       (arq_drop),
      .drop_queued_tag   (arq_tag),
      .drop_retry        (job.stop && !retry_empty),
      .drop_retry_tag    (retry_head),
      .sweep_row         (sweep_row),
      .free              (tag_free),
      .next              (tag_next),
      .done_orphan       (done_orphan),
      .done_pred_pending (done_pred_pending),
      .done_attempt      (done_attempt),
      .commit_succ_valid (commit_succ_valid),
      .commit_succ       (succ_of_commit),
      .commit_succ_parked(commit_succ_parked),
      .commit_parked     (commit_parked),
      .sweep_open        (sweep_open),
      .sweep_id          (sweep_id),
      .sweep_run         (sweep_run)
  );

  ibs_read_issue #(
      .LEVELS  (LEVELS),
      .AR_DEPTH(AR_DEPTH)
  ) u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (job.start),
      .stop            (job.stop),
      .flush           (job.flush),
      .num_runs        (job.cfg.num_runs),
      .esz             (job.cfg.esz),
      .load_valid      (load.valid),
      .load_ready      (load.ready),
      .load_run        (load.run),
      .load_line       (load.base[AXI_ADDR_W-1:6]),
      .load_length     (load.length),
      .load_first      (load.first),
      .load_arrived    (load.arrived),
      .pick_credit     (pick.credit),
      .pick_valid      (pick.valid),
      .pick_run        (pick.run),
      .tag_free        (tag_free),
      .tag_next        (tag_next),
      .tag_take        (issue_take),
      .alloc_count     (alloc.count),
      .alloc_line      (alloc.line),
      .alloc_take      (alloc.take),
      .alloc_take_count(alloc.take_count),
      .drop_valid      (refill.drop_valid),
      .drop_run        (refill.drop_run),
      .name_valid      (name_valid),
      .name_tag        (name_tag),
      .name_run        (name_run),
      .ar_count        (normal_count),
      .ar_urgent_count (urgent_count),
      .zero_count      (zero_count),
      .burst_valid     (burst_valid),
      .burst_tag       (burst_tag),
      .burst_urgent    (burst_urgent),
      .burst_info      (burst_info),
      .burst_prev_valid(burst_prev_valid),
      .burst_prev_tag  (burst_prev_tag),
      .prev_early      (prev_early),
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

  // AR queues and AR stage
  ibs_read_ar #(
      .AR_DEPTH(AR_DEPTH)
  ) u_ar (
      .clk             (clk),
      .rst_n           (rst_n),
      .stop            (job.stop),
      .flush           (job.flush),
      .burst_valid     (burst_valid),
      .burst_urgent    (burst_urgent),
      .burst_tag       (burst_tag),
      .burst_line      (burst_info.line),
      .burst_len       (burst_info.len),
      .retry_hold      (retry_hold),
      .retry_hold_req  (retry_hold_req),
      .ctrl_send       (ctrl_send),
      .ctrl_send_retry (ctrl_send_retry),
      .ctrl_slot       (ctrl_slot),
      .ctrl_line       (ctrl_line),
      .ctrl_len        (ctrl_len),
      .id_cand_valid   (id_cand_valid),
      .id_cand         (id_cand),
      .normal_count    (normal_count),
      .urgent_count    (urgent_count),
      .queue_empty     (arq_empty),
      .queue_drop      (arq_drop),
      .queue_tag       (arq_tag),
      .load            (ar_load),
      .load_retry      (use_retry),
      .load_ctrl       (use_ctrl),
      .load_tag        (ar_load_tag),
      .fire            (ar_fire),
      .valid_q         (ar_valid_q),
      .id_q            (ar_id_q),
      .tag_q           (ar_tag_q),
      .retry_q         (ar_retry_q),
      .ctrl_q          (ar_ctrl_q),
      .m_axi_rd_arid   (m_axi_rd_arid),
      .m_axi_rd_araddr (m_axi_rd_araddr),
      .m_axi_rd_arlen  (m_axi_rd_arlen),
      .m_axi_rd_arsize (m_axi_rd_arsize),
      .m_axi_rd_arburst(m_axi_rd_arburst),
      .m_axi_rd_arcache(m_axi_rd_arcache),
      .m_axi_rd_arprot (m_axi_rd_arprot),
      .m_axi_rd_arvalid(m_axi_rd_arvalid),
      .m_axi_rd_arready(m_axi_rd_arready)
  );

  assign ar_index = TAG_SEL_W'(ar_tag_q);

  // Route R beats
  ibs_read_beats #(
      .LEVELS  (LEVELS),
      .ID_COUNT(ID_COUNT)
  ) u_beats (
      .clk(clk),
      .rst_n(rst_n),
      .esz(job.cfg.esz),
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
      .map_tag(ar_load_tag),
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
      .beat_line_valid(beat.line_valid),
      .beat_line(beat.line),
      .beat_last_lane(beat.last_lane),
      .done_early(done_early),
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

  assign m_axi_rd_rready = rready;
  assign done_index = TAG_SEL_W'(done_tag);
  assign done_live = done_valid && !job.flush && !done_orphan;

  // Commit, timeouts and reports
  ibs_read_finish #(
      .LEVELS  (LEVELS),
      .ID_COUNT(ID_COUNT),
      .AR_DEPTH(AR_DEPTH)
  ) u_finish (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_start         (job.start),
      .job_stop          (job.stop),
      .job_flush         (job.flush),
      .seed_count        (job.seed.in_count),
      .seed_sum          (job.seed.in_sum),
      .job_timeout       (job.cfg.timeout),
      .in_count          (job.in_count),
      .in_sum            (job.in_sum),
      .chunk             (chunk),
      .arrive            (arrive),
      .err               (err),
      .evt               (evt),
      .info_we           (burst_valid),
      .info_waddr        (burst_tag),
      .info_wdata        (info_wdata),
      .done_live         (done_live),
      .done_tag          (done_tag),
      .done_outcome      (done_outcome),
      .done_run          (done_run),
      .done_offset       (done_offset),
      .done_attempt      (done_attempt),
      .done_pred_pending (done_pred_pending),
      .commit_succ_valid (commit_succ_valid),
      .commit_succ       (succ_of_commit),
      .commit_succ_parked(commit_succ_parked),
      .commit_parked     (commit_parked),
      .zero_valid        (zero_valid),
      .zero_run          (zero_run),
      .zero_chunk        (zero_chunk),
      .zero_count        (zero_count),
      .sum_re            (sum_re),
      .sum_raddr         (sum_raddr),
      .sum_rdata         (sum_rdata),
      .retry_taken       (ar_load && use_retry),
      .retry_fired       (ar_fire && ar_retry_q),
      .ar_fire_chunk     (ar_fire && !ar_ctrl_q),
      .ar_tag            (ar_index),
      .sweep_row         (sweep_row),
      .sweep_open        (sweep_open),
      .sweep_id          (sweep_id),
      .sweep_run         (sweep_run),
      .ctrl_fail         (ctrl_fail),
      .ctrl_fail_code    (ctrl_fail_code),
      .ctrl_slverr       (ctrl_slverr),
      .ctrl_decerr       (ctrl_decerr),
      .ctrl_expired      (ctrl_expired),
      .issue_corr        (issue_ecc_corr),
      .issue_uncorr      (issue_ecc_uncorr),
      .issue_run         (issue_ecc_run),
      .info_corr         (info_corr),
      .info_uncorr       (info_uncorr),
      .sum_bad           (sum_bad),
      .bad_run           (bad_run),
      .accepted          (accepted),
      .stray             (stray),
      .commit_push       (commit_push),
      .retry_push        (retry_push),
      .commit_go         (commit_go),
      .commit_tag        (l2_index),
      .commit_early      (commit_early),
      .retry_hold        (retry_hold),
      .retry_hold_req    (retry_hold_req),
      .retry_empty       (retry_empty),
      .retry_head        (retry_head),
      .expire_chunk      (expire_chunk),
      .time_bad          (time_bad),
      .hit_id            (hit_id),
      .idle              (finish_idle)
  );

  // Control reads
  ibs_read_ctrl u_ctrl (
      .clk         (clk),
      .rst_n       (rst_n),
      .stop        (job.stop),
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
      .fired_slot  (CTRL_TAG_W'(ar_tag_q)),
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

  // Idle once nothing live is outstanding or queued
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job.rd_idle <= 1'b0;
    end else begin
      job.rd_idle <= !(|(r_open & ~stale)) && issue_idle && beats_idle && arq_empty &&
          !ar_valid_q && finish_idle && ctrl_idle;
    end
  end

endmodule
