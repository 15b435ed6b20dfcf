// AXI4-Lite manager driver

module tb_axil_drv (
    input  logic        clk,
    output logic [11:0] awaddr,
    output logic [ 2:0] awprot,
    output logic        awvalid,
    input  logic        awready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    output logic        wvalid,
    input  logic        wready,
    input  logic [ 1:0] bresp,
    input  logic        bvalid,
    output logic        bready,
    output logic [11:0] araddr,
    output logic [ 2:0] arprot,
    output logic        arvalid,
    input  logic        arready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp,
    input  logic        rvalid,
    output logic        rready
);
  import tb_pkg::*;

  // The driver changes and samples signals on the falling edge only. Every
  // block output is a register, so a VALID and READY pair seen high there
  // completes on the next rising edge, with no race against the design.

  // Cycle in which the last address and data handshakes completed
  longint unsigned write_accept_cycle;
  longint unsigned read_accept_cycle;

  initial begin
    awaddr  = '0;
    awprot  = '0;
    awvalid = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    araddr  = '0;
    arprot  = '0;
    arvalid = 1'b0;
    rready  = 1'b0;
  end

  // Drop every request while the block is reset
  task automatic idle();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    arvalid = 1'b0;
    rready  = 1'b0;
  endtask

  // Raise AW, W or both in the current cycle without waiting
  task automatic write_issue(input logic [11:0] addr, input logic [31:0] data,
                             input logic [3:0] strb, input bit send_aw, input bit send_w);
    if (send_aw) begin
      awaddr  = addr;
      awprot  = 3'b000;
      awvalid = 1'b1;
    end
    if (send_w) begin
      wdata  = data;
      wstrb  = strb;
      wvalid = 1'b1;
    end
    bready = 1'b1;
  endtask

  // Finish a write whose channels were raised as the order selects
  task automatic write_finish(input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, input axil_order_e order,
                              output logic [1:0] resp);
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    bit b_done = 1'b0;
    bit aw_fire;
    bit w_fire;
    bit b_fire;
    forever begin
      aw_fire = awvalid && awready;
      w_fire  = wvalid && wready;
      b_fire  = bvalid && bready;
      if (b_fire) begin
        if (!(aw_done && w_done)) error($sformatf("AXI-Lite B for %h before AW and W", addr));
        resp = bresp;
      end
      if ((aw_fire || w_fire) && (aw_done || aw_fire) && (w_done || w_fire))
        write_accept_cycle = cycle;
      @(negedge clk);
      if (aw_fire) begin
        awvalid = 1'b0;
        aw_done = 1'b1;
        if (order == ORDER_AW_FIRST) write_issue(addr, data, strb, 1'b0, 1'b1);
      end
      if (w_fire) begin
        wvalid = 1'b0;
        w_done = 1'b1;
        if (order == ORDER_W_FIRST) write_issue(addr, data, strb, 1'b1, 1'b0);
      end
      if (b_fire) begin
        bready = 1'b0;
        break;
      end
    end
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hF, input axil_order_e order = ORDER_TOGETHER);
    logic [1:0] resp;
    write_issue(addr, data, strb, order != ORDER_W_FIRST, order != ORDER_AW_FIRST);
    write_finish(addr, data, strb, order, resp);
    if (resp != 2'b00) error($sformatf("AXI-Lite write %h: BRESP %0d", addr, resp));
  endtask

  // Complete AW and W, then leave the B response waiting with BREADY low
  task automatic write_held(input logic [11:0] addr, input logic [31:0] data);
    write_issue(addr, data, 4'hF, 1'b1, 1'b1);
    bready = 1'b0;
    while (awvalid || wvalid || !bvalid) begin
      bit aw_fire = awvalid && awready;
      bit w_fire = wvalid && wready;
      @(negedge clk);
      if (aw_fire) awvalid = 1'b0;
      if (w_fire) wvalid = 1'b0;
    end
  endtask

  // Complete AR, then leave the R response waiting with RREADY low
  task automatic read_held(input logic [11:0] addr);
    read_issue(addr);
    rready = 1'b0;
    while (arvalid || !rvalid) begin
      bit ar_fire = arvalid && arready;
      @(negedge clk);
      if (ar_fire) arvalid = 1'b0;
    end
  endtask

  task automatic read_issue(input logic [11:0] addr);
    araddr  = addr;
    arprot  = 3'b000;
    arvalid = 1'b1;
    rready  = 1'b1;
  endtask

  task automatic read_finish(input logic [11:0] addr, output logic [31:0] data);
    bit ar_done = 1'b0;
    bit ar_fire;
    bit r_fire;
    forever begin
      ar_fire = arvalid && arready;
      r_fire  = rvalid && rready;
      if (ar_fire) read_accept_cycle = cycle;
      if (r_fire) begin
        if (!ar_done) error($sformatf("AXI-Lite R for %h before AR", addr));
        if (rresp != 2'b00) error($sformatf("AXI-Lite read %h: RRESP %0d", addr, rresp));
        data = rdata;
      end
      @(negedge clk);
      if (ar_fire) begin
        arvalid = 1'b0;
        ar_done = 1'b1;
      end
      if (r_fire) begin
        rready = 1'b0;
        break;
      end
    end
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    read_issue(addr);
    read_finish(addr, data);
  endtask

endmodule
