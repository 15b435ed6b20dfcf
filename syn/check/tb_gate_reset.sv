// Reset from an unknown state on the synthesized netlist

`timescale 1ns / 10ps

module tb_gate_reset;
  import ibs_pkg::*;

  localparam int RESET_CYCLES = 16;
  localparam int IDLE_CYCLES = 64;
  localparam int READ_LIMIT = 64;

  `include "tb_top_dut.svh"

  int errors = 0;
  int cycle = 0;

  initial clk = 1'b0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void error(string message);
    if (errors < 20) $display("ERROR [cycle %0d] %s", cycle, message);
    errors++;
  endfunction

  // Check every control output, and the attributes of a request whose VALID is
  // high. Icarus returns 1 from $isunknown on a known concatenation, so an
  // unknown bit is found by the reduction XOR instead.
  function automatic void check_known(string when);
    if (^(
            {irq, s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid}
        ) === 1'bx)
      error($sformatf("AXI-Lite control or irq unknown %s", when));
    if (^({m_axi_rd_arvalid, m_axi_rd_rready}) === 1'bx)
      error($sformatf("read port VALID or READY unknown %s", when));
    if (^({m_axi_wr_awvalid, m_axi_wr_wvalid, m_axi_wr_bready}) === 1'bx)
      error($sformatf("write port VALID or READY unknown %s", when));
    if (m_axi_rd_arvalid === 1'b1 && ^(
            {m_axi_rd_arid, m_axi_rd_araddr, m_axi_rd_arlen, m_axi_rd_arsize, m_axi_rd_arburst,
             m_axi_rd_arcache, m_axi_rd_arprot}
        ) === 1'bx)
      error($sformatf("AR attributes unknown with ARVALID high %s", when));
    if (m_axi_wr_awvalid === 1'b1 && ^(
            {m_axi_wr_awid, m_axi_wr_awaddr, m_axi_wr_awlen, m_axi_wr_awsize, m_axi_wr_awburst,
             m_axi_wr_awcache, m_axi_wr_awprot}
        ) === 1'bx)
      error($sformatf("AW attributes unknown with AWVALID high %s", when));
    if (m_axi_wr_wvalid === 1'b1 && ^({m_axi_wr_wlast, m_axi_wr_wstrb}) === 1'bx)
      error($sformatf("WLAST or WSTRB unknown with WVALID high %s", when));
    if (s_axil_bvalid === 1'b1 && ^(s_axil_bresp) === 1'bx)
      error($sformatf("BRESP unknown with BVALID high %s", when));
    if (s_axil_rvalid === 1'b1 && ^(s_axil_rresp) === 1'bx)
      error($sformatf("RRESP unknown with RVALID high %s", when));
  endfunction

  // Hold every VALID low and leave the rest unknown during reset
  task automatic drive_reset_inputs();
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_arvalid = 1'b0;
    m_axi_rd_rvalid = 1'b0;
    m_axi_wr_bvalid = 1'b0;
    {s_axil_awaddr, s_axil_awprot, s_axil_wdata, s_axil_wstrb, s_axil_bready} = 'x;
    {s_axil_araddr, s_axil_arprot, s_axil_rready} = 'x;
    {m_axi_rd_arready, m_axi_rd_rid, m_axi_rd_rdata, m_axi_rd_rresp, m_axi_rd_rlast} = 'x;
    {m_axi_wr_awready, m_axi_wr_wready, m_axi_wr_bid, m_axi_wr_bresp} = 'x;
  endtask

  task automatic drive_idle_inputs();
    {s_axil_awaddr, s_axil_awprot, s_axil_wdata, s_axil_wstrb} = '0;
    {s_axil_araddr, s_axil_arprot} = '0;
    s_axil_bready = 1'b1;
    s_axil_rready = 1'b1;
    {m_axi_rd_rid, m_axi_rd_rdata, m_axi_rd_rresp, m_axi_rd_rlast} = '0;
    {m_axi_wr_bid, m_axi_wr_bresp} = '0;
    m_axi_rd_arready = 1'b1;
    m_axi_wr_awready = 1'b1;
    m_axi_wr_wready = 1'b1;
  endtask

  // Read the ID register to see that the register file answers
  task automatic read_id();
    int waited = 0;
    s_axil_araddr = REG_ID;
    s_axil_arvalid = 1'b1;
    @(negedge clk);
    while (s_axil_arready !== 1'b1 && waited < READ_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    @(posedge clk);
    #0.1 s_axil_arvalid = 1'b0;
    while (s_axil_rvalid !== 1'b1 && waited < READ_LIMIT) begin
      @(negedge clk);
      check_known("while the ID read is open");
      waited++;
    end
    if (waited >= READ_LIMIT) error("no answer to the ID read");
    else if (s_axil_rdata !== REG_ID_VALUE) error($sformatf("ID reads %h", s_axil_rdata));
    else $display("[cycle %0d] ID read %h", cycle, s_axil_rdata);
  endtask

  initial begin
    $display("[cycle %0d] start from X with reset asserted", cycle);
    rst_n = 1'b0;
    drive_reset_inputs();
    repeat (RESET_CYCLES) @(negedge clk);
    check_known("at the end of reset");
    $display("[cycle %0d] reset released", cycle);
    drive_idle_inputs();
    rst_n = 1'b1;
    repeat (IDLE_CYCLES) begin
      @(negedge clk);
      check_known("after reset");
    end
    $display("[cycle %0d] outputs checked for %0d idle cycles", cycle, IDLE_CYCLES);
    read_id();
    if (errors != 0) begin
      $display("FAIL gate-reset: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS gate-reset");
    $finish;
  end

endmodule
