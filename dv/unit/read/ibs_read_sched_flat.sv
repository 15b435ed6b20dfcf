// Read scheduler with plain ports for synthesis

module ibs_read_sched_flat
  import ibs_pkg::*;
#(
    parameter int unsigned LEVELS = 12
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       job_start,
    input  logic                       job_stop,
    input  logic                       job_flush,
    input  job_cfg_t                   job_cfg,
    input  job_seed_t                  job_seed,
    output logic                       job_rd_idle,
    output logic      [     CNT_W-1:0] job_in_count,
    output logic      [     CRC_W-1:0] job_in_sum,
    input  logic                       ctrl_req_valid,
    output logic                       ctrl_req_ready,
    input  logic      [AXI_ADDR_W-1:0] ctrl_req_addr,
    input  logic      [           2:0] ctrl_req_beats,
    input  logic      [CTRL_TAG_W-1:0] ctrl_req_tag,
    output logic                       ctrl_rsp_valid,
    output logic      [AXI_DATA_W-1:0] ctrl_rsp_data,
    output logic                       ctrl_rsp_last,
    output logic                       ctrl_rsp_err,
    output logic      [CTRL_TAG_W-1:0] ctrl_rsp_tag,
    input  logic                       load_valid,
    output logic                       load_ready,
    input  logic      [    LEVELS-1:0] load_run,
    input  logic      [AXI_ADDR_W-1:0] load_base,
    input  logic      [ RUN_LEN_W-1:0] load_length,
    input  logic      [ RUN_LEN_W-1:0] load_first,
    input  logic      [ RUN_LEN_W-1:0] load_arrived,
    output logic                       beat_valid,
    input  logic                       beat_ready,
    output logic      [    LEVELS-1:0] beat_run,
    output logic                       beat_half,
    output logic      [           1:0] beat_beat,
    output logic      [AXI_DATA_W-1:0] beat_data,
    output logic                       beat_seed,
    output logic      [           1:0] beat_seed_slot,
    output logic                       beat_seed_only,
    output logic                       chunk_valid,
    output logic      [    LEVELS-1:0] chunk_run,
    output logic                       chunk_half,
    output logic      [           1:0] chunk_first,
    output logic      [           2:0] chunk_count,
    output logic                       chunk_last,
    output logic      [ RUN_LEN_W-3:0] chunk_number,
    output logic                       arrive_valid,
    output logic      [    LEVELS-1:0] arrive_run,
    output logic      [ RUN_LEN_W-1:0] arrive_count,
    output logic                       pick_credit,
    input  logic                       pick_valid,
    input  logic      [    LEVELS-1:0] pick_run,
    output logic                       drop_valid,
    output logic      [    LEVELS-1:0] drop_run,
    input  logic      [             5:0] alloc_count,
    input  logic      [             3:0][PTAG_LINE_W-1:0] alloc_line,
    output logic                       alloc_take,
    output logic      [             2:0] alloc_take_count,
    output err_t                       err,
    output evt_t                       evt,
    output logic      [  AXI_ID_W-1:0] m_axi_rd_arid,
    output logic      [AXI_ADDR_W-1:0] m_axi_rd_araddr,
    output logic      [           7:0] m_axi_rd_arlen,
    output logic      [           2:0] m_axi_rd_arsize,
    output logic      [           1:0] m_axi_rd_arburst,
    output logic      [           3:0] m_axi_rd_arcache,
    output logic      [           2:0] m_axi_rd_arprot,
    output logic                       m_axi_rd_arvalid,
    input  logic                       m_axi_rd_arready,
    input  logic      [  AXI_ID_W-1:0] m_axi_rd_rid,
    input  logic      [AXI_DATA_W-1:0] m_axi_rd_rdata,
    input  logic      [           1:0] m_axi_rd_rresp,
    input  logic                       m_axi_rd_rlast,
    input  logic                       m_axi_rd_rvalid,
    output logic                       m_axi_rd_rready
);

  ibs_job_if job_link ();
  ibs_ctrl_rd_if ctrl_link ();
  ibs_run_load_if #(.RUN_W(LEVELS)) load_link ();
  ibs_beat_if #(.RUN_W(LEVELS)) beat_link ();
  ibs_chunk_if #(.RUN_W(LEVELS)) chunk_link ();
  ibs_arrive_if #(.RUN_W(LEVELS)) arrive_link ();
  ibs_refill_if #(.RUN_W(LEVELS)) refill_link ();
  ibs_pick_if #(.RUN_W(LEVELS)) pick_link ();
  ibs_alloc_if alloc_link ();
  ibs_err_if err_link ();

  // Flatten the interfaces
  assign job_link.start = job_start;
  assign job_link.stop = job_stop;
  assign job_link.flush = job_flush;
  assign job_link.cfg = job_cfg;
  assign job_link.seed = job_seed;
  assign job_rd_idle = job_link.rd_idle;
  assign job_in_count = job_link.in_count;
  assign job_in_sum = job_link.in_sum;

  assign ctrl_link.req_valid = ctrl_req_valid;
  assign ctrl_req_ready = ctrl_link.req_ready;
  assign ctrl_link.req_addr = ctrl_req_addr;
  assign ctrl_link.req_beats = ctrl_req_beats;
  assign ctrl_link.req_tag = ctrl_req_tag;
  assign ctrl_rsp_valid = ctrl_link.rsp_valid;
  assign ctrl_rsp_data = ctrl_link.rsp_data;
  assign ctrl_rsp_last = ctrl_link.rsp_last;
  assign ctrl_rsp_err = ctrl_link.rsp_err;
  assign ctrl_rsp_tag = ctrl_link.rsp_tag;

  assign load_link.valid = load_valid;
  assign load_ready = load_link.ready;
  assign load_link.run = load_run;
  assign load_link.base = load_base;
  assign load_link.length = load_length;
  assign load_link.first = load_first;
  assign load_link.arrived = load_arrived;

  assign beat_valid = beat_link.valid;
  assign beat_link.ready = beat_ready;
  assign beat_run = beat_link.run;
  assign beat_half = beat_link.half;
  assign beat_beat = beat_link.beat;
  assign beat_data = beat_link.data;
  assign beat_seed = beat_link.seed;
  assign beat_seed_slot = beat_link.seed_slot;
  assign beat_seed_only = beat_link.seed_only;

  assign chunk_valid = chunk_link.valid;
  assign chunk_run = chunk_link.run;
  assign chunk_half = chunk_link.half;
  assign chunk_first = chunk_link.first;
  assign chunk_count = chunk_link.count;
  assign chunk_last = chunk_link.last;
  assign chunk_number = chunk_link.number;

  assign arrive_valid = arrive_link.valid;
  assign arrive_run = arrive_link.run;
  assign arrive_count = arrive_link.count;

  assign drop_valid = refill_link.drop_valid;
  assign drop_run = refill_link.drop_run;
  assign alloc_link.count = alloc_count;
  assign alloc_link.line = alloc_line;
  assign alloc_take = alloc_link.take;
  assign alloc_take_count = alloc_link.take_count;
  assign pick_credit = pick_link.credit;
  assign pick_link.valid = pick_valid;
  assign pick_link.run = pick_run;

  assign err = err_link.err;

  ibs_read_sched #(
      .LEVELS(LEVELS)
  ) u_read_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .job             (job_link.rd),
      .ctrl            (ctrl_link.rd),
      .load            (load_link.rd),
      .beat            (beat_link.rd),
      .chunk           (chunk_link.rd),
      .arrive          (arrive_link.rd),
      .refill          (refill_link.rd),
      .pick            (pick_link.rd),
      .alloc           (alloc_link.rd),
      .err             (err_link.src),
      .evt             (evt),
      .m_axi_rd_arid   (m_axi_rd_arid),
      .m_axi_rd_araddr (m_axi_rd_araddr),
      .m_axi_rd_arlen  (m_axi_rd_arlen),
      .m_axi_rd_arsize (m_axi_rd_arsize),
      .m_axi_rd_arburst(m_axi_rd_arburst),
      .m_axi_rd_arcache(m_axi_rd_arcache),
      .m_axi_rd_arprot (m_axi_rd_arprot),
      .m_axi_rd_arvalid(m_axi_rd_arvalid),
      .m_axi_rd_arready(m_axi_rd_arready),
      .m_axi_rd_rid    (m_axi_rd_rid),
      .m_axi_rd_rdata  (m_axi_rd_rdata),
      .m_axi_rd_rresp  (m_axi_rd_rresp),
      .m_axi_rd_rlast  (m_axi_rd_rlast),
      .m_axi_rd_rvalid (m_axi_rd_rvalid),
      .m_axi_rd_rready (m_axi_rd_rready)
  );

endmodule
