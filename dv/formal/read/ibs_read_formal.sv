// ARID uniqueness proof harness

module ibs_read_formal
  import ibs_pkg::*;
#(
    parameter int unsigned LEVELS   = 12,
    parameter int unsigned ID_COUNT = RD_IDS
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  start,
    input logic                  stop,
    input logic                  flush,
    input logic [          12:0] num_runs,
    input logic [           1:0] esz,
    input logic [          31:0] timeout,
    input logic                  ctrl_req_valid,
    input logic [AXI_ADDR_W-1:0] ctrl_req_addr,
    input logic [           2:0] ctrl_req_beats,
    input logic [CTRL_TAG_W-1:0] ctrl_req_tag,
    input logic                  load_valid,
    input logic [    LEVELS-1:0] load_run,
    input logic [AXI_ADDR_W-1:0] load_base,
    input logic [ RUN_LEN_W-1:0] load_length,
    input logic [ RUN_LEN_W-1:0] load_first,
    input logic [ RUN_LEN_W-1:0] load_arrived,
    input logic                  beat_ready,
    input logic                  pick_valid,
    input logic [    LEVELS-1:0] pick_run,
    input logic [           5:0] alloc_count,
    input logic [          59:0] alloc_line,
    input logic                  arready,
    input logic [  AXI_ID_W-1:0] rid,
    input logic [AXI_DATA_W-1:0] rdata,
    input logic [           1:0] rresp,
    input logic                  rlast,
    input logic                  rvalid
);

  // The proof needs a known first cycle, which only this harness may rely on.
  /* verilator lint_off PROCASSINIT */
  logic init = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic core_rst_n;
  logic [ID_COUNT-1:0] outstanding;

  ibs_job_if job_bus ();
  ibs_ctrl_rd_if ctrl_bus ();
  ibs_run_load_if #(.RUN_W(LEVELS)) load_bus ();
  ibs_beat_if #(.RUN_W(LEVELS)) beat_bus ();
  ibs_chunk_if #(.RUN_W(LEVELS)) chunk_bus ();
  ibs_arrive_if #(.RUN_W(LEVELS)) arrive_bus ();
  ibs_refill_if #(.RUN_W(LEVELS)) refill_bus ();
  ibs_pick_if #(.RUN_W(LEVELS)) pick_bus ();
  ibs_alloc_if alloc_bus ();
  ibs_err_if err_bus ();

  // The counters are outside the property.
  /* verilator lint_off UNUSEDSIGNAL */
  evt_t evt;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [AXI_ID_W-1:0] arid;
  // Only the ID and the handshake matter to the property.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic arvalid;
  logic rready;

  // Start every trace in reset
  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  assign core_rst_n = rst_n && !init;

  // Drive the engine and staging sides
  always_comb begin
    job_bus.start = start;
    job_bus.stop = stop;
    job_bus.flush = flush;
    job_bus.cfg = '0;
    job_bus.seed = '0;
    job_bus.cfg.num_runs = num_runs;
    job_bus.cfg.esz = esz;
    job_bus.cfg.timeout = timeout;
    job_bus.stg_idle = 1'b1;
    job_bus.tree_idle = 1'b1;
    job_bus.out_idle = 1'b1;
    job_bus.wr_idle = 1'b1;
    job_bus.out_done = 1'b0;
    job_bus.out_count = '0;
    job_bus.out_sum = '0;
    ctrl_bus.req_valid = ctrl_req_valid;
    ctrl_bus.req_addr = ctrl_req_addr;
    ctrl_bus.req_beats = ctrl_req_beats;
    ctrl_bus.req_tag = ctrl_req_tag;
    load_bus.valid = load_valid;
    load_bus.run = load_run;
    load_bus.base = load_base;
    load_bus.length = load_length;
    load_bus.first = load_first;
    load_bus.arrived = load_arrived;
    beat_bus.ready = beat_ready;
    pick_bus.valid = pick_valid;
    pick_bus.run = pick_run;
    alloc_bus.count = alloc_count;
    alloc_bus.line = alloc_line;
  end

  ibs_read_sched #(
      .LEVELS  (LEVELS),
      .ID_COUNT(ID_COUNT)
  ) u_dut (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .job             (job_bus.rd),
      .ctrl            (ctrl_bus.rd),
      .load            (load_bus.rd),
      .beat            (beat_bus.rd),
      .chunk           (chunk_bus.rd),
      .arrive          (arrive_bus.rd),
      .refill          (refill_bus.rd),
      .pick            (pick_bus.rd),
      .alloc           (alloc_bus.rd),
      .err             (err_bus.src),
      .evt             (evt),
      .m_axi_rd_arid   (arid),
      .m_axi_rd_araddr (araddr),
      .m_axi_rd_arlen  (arlen),
      .m_axi_rd_arsize (arsize),
      .m_axi_rd_arburst(arburst),
      .m_axi_rd_arcache(arcache),
      .m_axi_rd_arprot (arprot),
      .m_axi_rd_arvalid(arvalid),
      .m_axi_rd_arready(arready),
      .m_axi_rd_rid    (rid),
      .m_axi_rd_rdata  (rdata),
      .m_axi_rd_rresp  (rresp),
      .m_axi_rd_rlast  (rlast),
      .m_axi_rd_rvalid (rvalid),
      .m_axi_rd_rready (rready)
  );

  // Abstract ID tracker: outstanding from the AR handshake to an RLAST with that ID
  always_ff @(posedge clk) begin
    if (!core_rst_n) begin
      outstanding <= '0;
    end else begin
      for (int i = 0; i < ID_COUNT; i++) begin
        if (rvalid && rready && rlast && 32'(rid) == i) begin
          outstanding[i] <= 1'b0;
        end
        if (arvalid && arready && 32'(arid) == i) begin
          outstanding[i] <= 1'b1;
        end
      end
    end
  end

  // No AR names an outstanding ID or one outside the pool
  always @(posedge clk) begin
    if (core_rst_n) begin
      assert (!arvalid || (32'(arid) < ID_COUNT && !outstanding[arid[$clog2(ID_COUNT)-1:0]]));
    end
  end

endmodule
