// Ironbridge-Sort top level

module ibs_top
  import ibs_pkg::*;
#(
    parameter int unsigned LEVELS = LEVELS_DEF,
    parameter int unsigned DEEP_LEVELS = DEEP_LEVELS_DEF,
    parameter int unsigned KEY_W = KEY_W_DEF
) (
    input logic clk,
    input logic rst_n,
    output logic irq,

    // AXI4-Lite subordinate
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    // AXI4 read manager
    output logic [  AXI_ID_W-1:0] m_axi_rd_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_rd_araddr,
    output logic [           7:0] m_axi_rd_arlen,
    output logic [           2:0] m_axi_rd_arsize,
    output logic [           1:0] m_axi_rd_arburst,
    output logic [           3:0] m_axi_rd_arcache,
    output logic [           2:0] m_axi_rd_arprot,
    output logic                  m_axi_rd_arvalid,
    input  logic                  m_axi_rd_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rd_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rd_rdata,
    input  logic [           1:0] m_axi_rd_rresp,
    input  logic                  m_axi_rd_rlast,
    input  logic                  m_axi_rd_rvalid,
    output logic                  m_axi_rd_rready,

    // AXI4 write manager
    output logic [  AXI_ID_W-1:0] m_axi_wr_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_wr_awaddr,
    output logic [           7:0] m_axi_wr_awlen,
    output logic [           2:0] m_axi_wr_awsize,
    output logic [           1:0] m_axi_wr_awburst,
    output logic [           3:0] m_axi_wr_awcache,
    output logic [           2:0] m_axi_wr_awprot,
    output logic                  m_axi_wr_awvalid,
    input  logic                  m_axi_wr_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wr_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wr_wstrb,
    output logic                  m_axi_wr_wlast,
    output logic                  m_axi_wr_wvalid,
    input  logic                  m_axi_wr_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_wr_bid,
    input  logic [           1:0] m_axi_wr_bresp,
    input  logic                  m_axi_wr_bvalid,
    output logic                  m_axi_wr_bready
);

  // Reset copies, one per unit
  localparam int unsigned RESET_CSR = 0;
  localparam int unsigned RESET_JOB = 1;
  localparam int unsigned RESET_CKPT = 2;
  localparam int unsigned RESET_READ = 3;
  localparam int unsigned RESET_STAGING = 4;
  localparam int unsigned RESET_TREE = 5;
  localparam int unsigned RESET_RUNFORM = 6;
  localparam int unsigned RESET_OUT = 7;
  localparam int unsigned RESET_INTEGRITY = 8;
  localparam int unsigned RESET_WRITE = 9;
  localparam int unsigned RESET_COPIES = 10;

  logic [RESET_COPIES-1:0] unit_rst_n;

  // Unit connections
  ibs_csr_if csr_link ();
  ibs_job_if job_link ();
  ibs_ctrl_rd_if ctrl_link ();
  ibs_run_load_if #(.RUN_W(LEVELS)) load_link ();
  ibs_beat_if #(.RUN_W(LEVELS)) beat_link ();
  ibs_chunk_if #(.RUN_W(LEVELS)) chunk_link ();
  ibs_refill_if #(.RUN_W(LEVELS)) refill_link ();
  ibs_pick_if #(.RUN_W(LEVELS)) pick_link ();
  ibs_alloc_if alloc_link ();
  ibs_arrive_if #(.RUN_W(LEVELS)) arrive_link ();
  ibs_keyslot_if #(
      .RUN_W(LEVELS),
      .KEY_W(KEY_W)
  ) key_link ();
  ibs_pop_if #(
      .RUN_W(LEVELS),
      .KEY_W(KEY_W)
  ) pop_link ();
  ibs_tree_out_if #(
      .RUN_W(LEVELS),
      .KEY_W(KEY_W)
  ) root_link ();
  ibs_payload_rd_if #(.RUN_W(LEVELS)) payload_link ();
  ibs_seed_if #(
      .RUN_W(LEVELS),
      .KEY_W(KEY_W)
  ) seed_link ();
  ibs_wr_stream_if packed_link ();
  ibs_wr_stream_if checked_link ();
  ibs_rec_wr_if record_link ();
  ibs_err_if read_err ();
  ibs_err_if staging_err ();
  ibs_err_if tree_err ();
  ibs_err_if out_err ();
  ibs_err_if integrity_err ();
  ibs_err_if write_err ();
  ibs_err_if runform_err ();
  ibs_run_load_if #(.RUN_W(LEVELS)) rf_load_link ();
  ibs_rf_if #(
      .RUN_W(LEVELS),
      .KEY_W(KEY_W)
  ) rf_link ();
  logic rf_tile;
  ibs_err_if ckpt_err ();
  ibs_rec_wr_if ckpt_record_link ();

  evt_t read_evt;
  evt_t staging_evt;
  evt_t tree_evt;
  evt_t out_evt;
  evt_t integrity_evt;
  evt_t write_evt;
  evt_t runform_evt;
  evt_t job_evt;
  evt_t ckpt_evt;
  evt_t all_evt;

  // Checkpoint feed and requests
  logic ckpt_line;
  logic ckpt_close;
  logic ckpt_commit;
  logic ckpt_write_req;
  logic ckpt_write_clear;
  logic [AXI_DATA_W-1:0] ckpt_desc;
  logic ckpt_write_done;
  logic ckpt_write_ok;
  logic [31:0] rf_tiles;
  logic [CRC_W-1:0] out_sum_settled;
  logic [CNT_W-1:0] rf_out_count;
  logic [CRC_W-1:0] rf_out_sum;
  logic [CNT_W-1:0] rf_in_count;
  logic [CRC_W-1:0] rf_in_sum;
  logic count_load_we;
  logic count_load_arrived;
  logic [LEVELS-5:0] count_load_line;
  logic [15:0][31:0] count_load_data;
  logic count_lookup_re;
  logic [LEVELS-5:0] count_lookup_line;
  logic count_lookup_valid;
  logic [LEVELS-5:0] count_lookup_rline;
  logic [15:0][31:0] count_lookup_committed;
  logic [15:0][31:0] count_lookup_arrived;

  // Gather counter events
  always_comb begin
    job_evt = '0;
    job_evt.rf_tile = rf_tile;
  end

  assign all_evt = read_evt | staging_evt | tree_evt | out_evt | integrity_evt | write_evt
      | ckpt_evt | runform_evt | job_evt;

  // Reset distribution
  ibs_reset_fanout #(
      .COPIES(RESET_COPIES)
  ) u_reset (
      .clk(clk),
      .rst_n(rst_n),
      .unit_rst_n(unit_rst_n)
  );

  // Registers
  ibs_csr #(
      .LEVELS(LEVELS),
      .DEEP_LEVELS(DEEP_LEVELS),
      .KEY_W(KEY_W)
  ) u_csr (
      .clk(clk),
      .rst_n(unit_rst_n[RESET_CSR]),
      .csr(csr_link.csr),
      .evt(all_evt),
      .irq(irq),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready)
  );

  // Job sequencing
  ibs_job_engine #(
      .LEVELS(LEVELS)
  ) u_job_engine (
      .clk(clk),
      .rst_n(unit_rst_n[RESET_JOB]),
      .csr(csr_link.engine),
      .job(job_link.engine),
      .ctrl(ctrl_link.engine),
      .load(load_link.engine),
      .rf_load(rf_load_link.rd),
      .rec(record_link.src),
      .err_rd(read_err.dst),
      .err_stg(staging_err.dst),
      .err_tree(tree_err.dst),
      .err_out(out_err.dst),
      .err_int(integrity_err.dst),
      .err_wr(write_err.dst),
      .err_rf(runform_err.dst),
      .rf_tile(rf_tile),
      .err_ckpt(ckpt_err.dst),
      .ckpt_rec(ckpt_record_link.wr),
      .ckpt_write_req(ckpt_write_req),
      .ckpt_write_clear(ckpt_write_clear),
      .ckpt_desc(ckpt_desc),
      .ckpt_write_done(ckpt_write_done),
      .ckpt_write_ok(ckpt_write_ok),
      .rf_tiles(rf_tiles),
      .rf_out_count(rf_out_count),
      .rf_out_sum(rf_out_sum),
      .rf_in_count(rf_in_count),
      .rf_in_sum(rf_in_sum),
      .out_sum_settled(out_sum_settled),
      .axi_response((m_axi_rd_rvalid && m_axi_rd_rready) || (m_axi_wr_bvalid && m_axi_wr_bready)),
      .count_load_we(count_load_we),
      .count_load_arrived(count_load_arrived),
      .count_load_line(count_load_line),
      .count_load_data(count_load_data),
      .count_lookup_re(count_lookup_re),
      .count_lookup_line(count_lookup_line),
      .count_lookup_valid(count_lookup_valid),
      .count_lookup_rline(count_lookup_rline),
      .count_lookup_committed(count_lookup_committed),
      .count_lookup_arrived(count_lookup_arrived)
  );

  // Checkpoints
  ibs_ckpt #(
      .LEVELS(LEVELS)
  ) u_ckpt (
      .clk(clk),
      .rst_n(unit_rst_n[RESET_CKPT]),
      .job(job_link.ckpt),
      .arrive(arrive_link.ckpt),
      .line_push(ckpt_line),
      .line_count(checked_link.count),
      .line_runs(checked_link.runs),
      .line_offsets(checked_link.offsets),
      .line_key(checked_link.key),
      .burst_close(ckpt_close),
      .burst_commit(ckpt_commit),
      .load_we(count_load_we),
      .load_arrived(count_load_arrived),
      .load_line(count_load_line),
      .load_data(count_load_data),
      .lookup_re(count_lookup_re),
      .lookup_line(count_lookup_line),
      .lookup_valid(count_lookup_valid),
      .lookup_rline(count_lookup_rline),
      .lookup_committed(count_lookup_committed),
      .lookup_arrived(count_lookup_arrived),
      .write_req(ckpt_write_req),
      .write_clear(ckpt_write_clear),
      .desc_line(ckpt_desc),
      .out_count(job_link.out_count),
      .out_sum(job_link.out_sum),
      .in_count(job_link.in_count),
      .in_sum(job_link.in_sum),
      .tiles_done(rf_tiles),
      .tile_out_count(rf_out_count),
      .tile_out_sum(rf_out_sum),
      .tile_in_count(rf_in_count),
      .tile_in_sum(rf_in_sum),
      .write_done(ckpt_write_done),
      .write_ok(ckpt_write_ok),
      .rec(ckpt_record_link.src),
      .err(ckpt_err.src),
      .evt(ckpt_evt)
  );

  // Read side
  ibs_read_sched #(
      .LEVELS(LEVELS)
  ) u_read_sched (
      .clk(clk),
      .rst_n(unit_rst_n[RESET_READ]),
      .job(job_link.rd),
      .ctrl(ctrl_link.rd),
      .load(load_link.rd),
      .beat(beat_link.rd),
      .chunk(chunk_link.rd),
      .arrive(arrive_link.rd),
      .refill(refill_link.rd),
      .pick(pick_link.rd),
      .alloc(alloc_link.rd),
      .err(read_err.src),
      .evt(read_evt),
      .m_axi_rd_arid(m_axi_rd_arid),
      .m_axi_rd_araddr(m_axi_rd_araddr),
      .m_axi_rd_arlen(m_axi_rd_arlen),
      .m_axi_rd_arsize(m_axi_rd_arsize),
      .m_axi_rd_arburst(m_axi_rd_arburst),
      .m_axi_rd_arcache(m_axi_rd_arcache),
      .m_axi_rd_arprot(m_axi_rd_arprot),
      .m_axi_rd_arvalid(m_axi_rd_arvalid),
      .m_axi_rd_arready(m_axi_rd_arready),
      .m_axi_rd_rid(m_axi_rd_rid),
      .m_axi_rd_rdata(m_axi_rd_rdata),
      .m_axi_rd_rresp(m_axi_rd_rresp),
      .m_axi_rd_rlast(m_axi_rd_rlast),
      .m_axi_rd_rvalid(m_axi_rd_rvalid),
      .m_axi_rd_rready(m_axi_rd_rready)
  );

  ibs_staging #(
      .LEVELS(LEVELS),
      .DEEP_LEVELS(DEEP_LEVELS)
  ) u_staging (
      .clk(clk),
      .rst_n(unit_rst_n[RESET_STAGING]),
      .job(job_link.stg),
      .beat(beat_link.stg),
      .chunk(chunk_link.stg),
      .refill(refill_link.stg),
      .pick(pick_link.stg),
      .alloc(alloc_link.stg),
      .keys(key_link.stg),
      .rf(rf_link.stg),
      .pay(payload_link.stg),
      .seed(seed_link.stg),
      .tree_end(root_link.valid && root_link.fin),
      .err(staging_err.src),
      .evt(staging_evt)
  );

  // Merge tree
  ibs_tree #(
      .LEVELS(LEVELS),
      .DEEP_LEVELS(DEEP_LEVELS),
      .KEY_W(KEY_W)
  ) u_tree (
      .clk(clk),
      .rst_n(unit_rst_n[RESET_TREE]),
      .job(job_link.tree),
      .keys(key_link.tree),
      .out(root_link.tree),
      .pop(pop_link.tree),
      .err(tree_err.src),
      .evt(tree_evt)
  );

  // Run formation
  ibs_run_former #(
      .LEVELS(LEVELS),
      .KEY_W(KEY_W)
  ) u_run_former (
      .clk(clk),
      .rst_n(unit_rst_n[RESET_RUNFORM]),
      .job(job_link.rf),
      .rf(rf_link.rf),
      .load(rf_load_link.engine),
      .root_eot(root_link.valid && root_link.eot),
      .err(runform_err.src),
      .evt(runform_evt)
  );

  // Write side
  ibs_out_asm #(
      .LEVELS(LEVELS),
      .KEY_W(KEY_W)
  ) u_out_asm (
      .clk(clk),
      .rst_n(unit_rst_n[RESET_OUT]),
      .job(job_link.out),
      .load(load_link.monitor),
      .tree(root_link.out),
      .pay(payload_link.out),
      .line(packed_link.src),
      .err(out_err.src),
      .evt(out_evt)
  );

  ibs_integrity #(
      .LEVELS(LEVELS),
      .KEY_W(KEY_W)
  ) u_integrity (
      .clk(clk),
      .rst_n(unit_rst_n[RESET_INTEGRITY]),
      .job(job_link.monitor),
      .in(packed_link.snk),
      .out(checked_link.src),
      .pop(pop_link.chk),
      .seed(seed_link.chk),
      .err(integrity_err.src),
      .evt(integrity_evt)
  );

  ibs_write_mgr u_write_mgr (
      .clk(clk),
      .rst_n(unit_rst_n[RESET_WRITE]),
      .job(job_link.wr),
      .stream(checked_link.snk),
      .rec(record_link.wr),
      .err(write_err.src),
      .evt(write_evt),
      .ckpt_line(ckpt_line),
      .ckpt_close(ckpt_close),
      .ckpt_commit(ckpt_commit),
      .out_sum_settled(out_sum_settled),
      .m_axi_wr_awid(m_axi_wr_awid),
      .m_axi_wr_awaddr(m_axi_wr_awaddr),
      .m_axi_wr_awlen(m_axi_wr_awlen),
      .m_axi_wr_awsize(m_axi_wr_awsize),
      .m_axi_wr_awburst(m_axi_wr_awburst),
      .m_axi_wr_awcache(m_axi_wr_awcache),
      .m_axi_wr_awprot(m_axi_wr_awprot),
      .m_axi_wr_awvalid(m_axi_wr_awvalid),
      .m_axi_wr_awready(m_axi_wr_awready),
      .m_axi_wr_wdata(m_axi_wr_wdata),
      .m_axi_wr_wstrb(m_axi_wr_wstrb),
      .m_axi_wr_wlast(m_axi_wr_wlast),
      .m_axi_wr_wvalid(m_axi_wr_wvalid),
      .m_axi_wr_wready(m_axi_wr_wready),
      .m_axi_wr_bid(m_axi_wr_bid),
      .m_axi_wr_bresp(m_axi_wr_bresp),
      .m_axi_wr_bvalid(m_axi_wr_bvalid),
      .m_axi_wr_bready(m_axi_wr_bready)
  );

endmodule
