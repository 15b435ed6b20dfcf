// Top-level ports and the block under test

  logic clk;
  logic rst_n;
  logic irq;

  logic [11:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [11:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;

  logic [6:0] m_axi_rd_arid;
  logic [47:0] m_axi_rd_araddr;
  logic [7:0] m_axi_rd_arlen;
  logic [2:0] m_axi_rd_arsize;
  logic [1:0] m_axi_rd_arburst;
  logic [3:0] m_axi_rd_arcache;
  logic [2:0] m_axi_rd_arprot;
  logic m_axi_rd_arvalid;
  logic m_axi_rd_arready;
  logic [6:0] m_axi_rd_rid;
  logic [511:0] m_axi_rd_rdata;
  logic [1:0] m_axi_rd_rresp;
  logic m_axi_rd_rlast;
  logic m_axi_rd_rvalid;
  logic m_axi_rd_rready;

  logic [6:0] m_axi_wr_awid;
  logic [47:0] m_axi_wr_awaddr;
  logic [7:0] m_axi_wr_awlen;
  logic [2:0] m_axi_wr_awsize;
  logic [1:0] m_axi_wr_awburst;
  logic [3:0] m_axi_wr_awcache;
  logic [2:0] m_axi_wr_awprot;
  logic m_axi_wr_awvalid;
  logic m_axi_wr_awready;
  logic [511:0] m_axi_wr_wdata;
  logic [63:0] m_axi_wr_wstrb;
  logic m_axi_wr_wlast;
  logic m_axi_wr_wvalid;
  logic m_axi_wr_wready;
  logic [6:0] m_axi_wr_bid;
  logic [1:0] m_axi_wr_bresp;
  logic m_axi_wr_bvalid;
  logic m_axi_wr_bready;

  // A netlist has its parameters built in and takes none
`ifdef IBS_NETLIST
  ibs_top u_dut (
`else
  ibs_top #(
      .LEVELS     (LEVELS),
      .DEEP_LEVELS(DEEP_LEVELS),
      .KEY_W      (KEY_W)
  ) u_dut (
`endif
      .clk             (clk),
      .rst_n           (rst_n),
      .irq             (irq),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awprot   (s_axil_awprot),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arprot   (s_axil_arprot),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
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
      .m_axi_rd_rready (m_axi_rd_rready),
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
