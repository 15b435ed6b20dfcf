// CSR block lint top

module ibs_csr_lint (
    input logic clk,
    input logic rst_n,
    input ibs_pkg::evt_t evt,
    input logic busy,
    input logic draining,
    input logic cq_full_wait,
    input logic wr_ids_retired,
    input logic [7:0] cur_opcode,
    input logic [15:0] cur_tag,
    input logic [15:0] sq_head,
    input logic [15:0] cq_tail,
    input logic [15:0] eq_tail,
    input logic rf_active,
    input logic [15:0] rf_tiles,
    input logic [3:0] ckpt_info,
    input logic [31:0] ckpt_cycles,
    input logic ckpt_cycles_valid,
    input logic job_start,
    input logic enable_clr,
    input logic cq_written,
    input logic eq_written,
    input logic eq_dropped,
    input logic job_good,
    input logic job_failed,
    output logic [ibs_pkg::AXI_ADDR_W-1:0] ring_base_fold,
    output logic [31:0] control_fold,
    output logic irq,
    input logic [11:0] s_axil_awaddr,
    input logic [2:0] s_axil_awprot,
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic [3:0] s_axil_wstrb,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    output logic [1:0] s_axil_bresp,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [11:0] s_axil_araddr,
    input logic [2:0] s_axil_arprot,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,
    output logic s_axil_rvalid,
    input logic s_axil_rready
);

  ibs_csr_if csr_bus ();

  // Engine side
  assign csr_bus.busy = busy;
  assign csr_bus.draining = draining;
  assign csr_bus.cq_full_wait = cq_full_wait;
  assign csr_bus.wr_ids_retired = wr_ids_retired;
  assign csr_bus.cur_opcode = cur_opcode;
  assign csr_bus.cur_tag = cur_tag;
  assign csr_bus.sq_head = sq_head;
  assign csr_bus.cq_tail = cq_tail;
  assign csr_bus.eq_tail = eq_tail;
  assign csr_bus.rf_active = rf_active;
  assign csr_bus.rf_tiles = rf_tiles;
  assign csr_bus.ckpt_info = ckpt_info;
  assign csr_bus.ckpt_cycles = ckpt_cycles;
  assign csr_bus.ckpt_cycles_valid = ckpt_cycles_valid;
  assign csr_bus.job_start = job_start;
  assign csr_bus.enable_clr = enable_clr;
  assign csr_bus.cq_written = cq_written;
  assign csr_bus.eq_written = eq_written;
  assign csr_bus.eq_dropped = eq_dropped;
  assign csr_bus.job_good = job_good;
  assign csr_bus.job_failed = job_failed;

  // Fold the outputs so every bit is used
  assign ring_base_fold = csr_bus.sq_base ^ csr_bus.cq_base ^ csr_bus.eq_base;
  assign control_fold = csr_bus.timeout ^ {csr_bus.sq_tail, csr_bus.cq_head ^ csr_bus.eq_head} ^ {
    17'd0,
    csr_bus.enable,
    csr_bus.abort,
    csr_bus.preempt,
    csr_bus.sq_size,
    csr_bus.cq_size,
    csr_bus.eq_size
  };

  ibs_csr u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .csr(csr_bus.csr),
      .evt(evt),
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

endmodule
