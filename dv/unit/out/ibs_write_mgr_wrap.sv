// Write manager with plain ports

module ibs_write_mgr_wrap
  import ibs_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      start,
    input  logic                                      stop,
    input  logic                                      flush,
    input  job_cfg_t                                  cfg,
    input  job_seed_t                                 job_seed,
    output logic                                      wr_idle,
    output logic                                      wr_ids_retired,
    output logic                                      out_done,
    output logic      [     CNT_W-1:0]                out_count,
    output logic      [     CRC_W-1:0]                out_sum,
    input  logic                                      stream_valid,
    output logic                                      stream_ready,
    input  logic      [AXI_DATA_W-1:0]                stream_data,
    input  logic      [AXI_STRB_W-1:0]                stream_strb,
    input  logic      [           2:0]                stream_count,
    input  logic      [     CRC_W-1:0]                stream_sum,
    input  logic      [           3:0][MAX_RUN_W-1:0] stream_runs,
    input  logic      [ KEY_W_DEF-1:0]                stream_key,
    input  logic      [           3:0][RUN_LEN_W-1:0] stream_offsets,
    input  logic                                      stream_last,
    input  logic                                      stream_eot,
    input  logic                                      stream_eos,
    input  logic                                      stream_bad,
    input  logic                                      rec_valid,
    output logic                                      rec_ready,
    input  logic      [AXI_ADDR_W-1:0]                rec_addr,
    input  logic      [AXI_DATA_W-1:0]                rec_data,
    input  logic      [AXI_STRB_W-1:0]                rec_strb,
    input  logic      [           2:0]                rec_beats,
    input  logic                                      rec_last,
    output logic                                      rec_done,
    output logic                                      rec_err,
    output err_t                                      err_out,
    output evt_t                                      evt,
    output logic                                      ckpt_line,
    output logic                                      ckpt_close,
    output logic                                      ckpt_commit,
    output logic      [     CRC_W-1:0]                out_sum_settled,
    output logic      [  AXI_ID_W-1:0]                m_axi_wr_awid,
    output logic      [AXI_ADDR_W-1:0]                m_axi_wr_awaddr,
    output logic      [           7:0]                m_axi_wr_awlen,
    output logic      [           2:0]                m_axi_wr_awsize,
    output logic      [           1:0]                m_axi_wr_awburst,
    output logic      [           3:0]                m_axi_wr_awcache,
    output logic      [           2:0]                m_axi_wr_awprot,
    output logic                                      m_axi_wr_awvalid,
    input  logic                                      m_axi_wr_awready,
    output logic      [AXI_DATA_W-1:0]                m_axi_wr_wdata,
    output logic      [AXI_STRB_W-1:0]                m_axi_wr_wstrb,
    output logic                                      m_axi_wr_wlast,
    output logic                                      m_axi_wr_wvalid,
    input  logic                                      m_axi_wr_wready,
    input  logic      [  AXI_ID_W-1:0]                m_axi_wr_bid,
    input  logic      [           1:0]                m_axi_wr_bresp,
    input  logic                                      m_axi_wr_bvalid,
    output logic                                      m_axi_wr_bready
);

  ibs_job_if job ();
  ibs_wr_stream_if stream ();
  ibs_rec_wr_if rec ();
  ibs_err_if err_bus ();

  // Job control
  assign job.start = start;
  assign job.stop = stop;
  assign job.flush = flush;
  assign job.cfg = cfg;
  assign job.seed = job_seed;
  assign wr_idle = job.wr_idle;
  assign wr_ids_retired = job.wr_ids_retired;
  assign out_done = job.out_done;
  assign out_count = job.out_count;
  assign out_sum = job.out_sum;

  // Checked lines in
  assign stream.valid = stream_valid;
  assign stream_ready = stream.ready;
  assign stream.data = stream_data;
  assign stream.strb = stream_strb;
  assign stream.count = stream_count;
  assign stream.sum = stream_sum;
  assign stream.runs = stream_runs;
  assign stream.key = stream_key;
  assign stream.offsets = stream_offsets;
  assign stream.last = stream_last;
  assign stream.eot = stream_eot;
  assign stream.eos = stream_eos;
  assign stream.bad = stream_bad;

  // Record writes and errors
  assign rec.valid = rec_valid;
  assign rec_ready = rec.ready;
  assign rec.addr = rec_addr;
  assign rec.data = rec_data;
  assign rec.strb = rec_strb;
  assign rec.beats = rec_beats;
  assign rec.last = rec_last;
  assign rec_done = rec.done;
  assign rec_err = rec.err;
  assign err_out = err_bus.err;

  ibs_write_mgr u_write (
      .clk             (clk),
      .rst_n           (rst_n),
      .job             (job.wr),
      .stream          (stream.snk),
      .rec             (rec.wr),
      .err             (err_bus.src),
      .evt             (evt),
      .ckpt_line       (ckpt_line),
      .ckpt_close      (ckpt_close),
      .ckpt_commit     (ckpt_commit),
      .out_sum_settled (out_sum_settled),
      .m_axi_wr_awid   (m_axi_wr_awid),
      .m_axi_wr_awaddr (m_axi_wr_awaddr),
      .m_axi_wr_awlen  (m_axi_wr_awlen),
      .m_axi_wr_awsize (m_axi_wr_awsize),
      .m_axi_wr_awburst(m_axi_wr_awburst),
      .m_axi_wr_awcache(m_axi_wr_awcache),
      .m_axi_wr_awprot (m_axi_wr_awprot),
      .m_axi_wr_awvalid(m_axi_wr_awvalid),
      .m_axi_wr_awready(m_axi_wr_awready),
      .m_axi_wr_wdata  (m_axi_wr_wdata),
      .m_axi_wr_wstrb  (m_axi_wr_wstrb),
      .m_axi_wr_wlast  (m_axi_wr_wlast),
      .m_axi_wr_wvalid (m_axi_wr_wvalid),
      .m_axi_wr_wready (m_axi_wr_wready),
      .m_axi_wr_bid    (m_axi_wr_bid),
      .m_axi_wr_bresp  (m_axi_wr_bresp),
      .m_axi_wr_bvalid (m_axi_wr_bvalid),
      .m_axi_wr_bready (m_axi_wr_bready)
  );

endmodule
