// AXI4-Lite subordinate port checker

module ibs_axil_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        irq,
    input logic [11:0] s_axil_awaddr,
    input logic [ 2:0] s_axil_awprot,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [11:0] s_axil_araddr,
    input logic [ 2:0] s_axil_arprot,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready
);
  import ibs_pkg::*;

  localparam int unsigned CNT_W = 32;
  localparam int unsigned RESET_LATENCY = 3;

  // Accepted requests against responses given
  logic [CNT_W-1:0] aw_count_q;
  logic [CNT_W-1:0] w_count_q;
  logic [CNT_W-1:0] b_count_q;
  logic [CNT_W-1:0] ar_count_q;
  logic [CNT_W-1:0] r_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count_q <= '0;
      w_count_q  <= '0;
      b_count_q  <= '0;
      ar_count_q <= '0;
      r_count_q  <= '0;
    end else begin
      aw_count_q <= aw_count_q + CNT_W'(s_axil_awvalid && s_axil_awready);
      w_count_q  <= w_count_q + CNT_W'(s_axil_wvalid && s_axil_wready);
      b_count_q  <= b_count_q + CNT_W'(s_axil_bvalid && s_axil_bready);
      ar_count_q <= ar_count_q + CNT_W'(s_axil_arvalid && s_axil_arready);
      r_count_q  <= r_count_q + CNT_W'(s_axil_rvalid && s_axil_rready);
    end
  end

  // Reset behavior. The ports follow rst_n RESET_LATENCY cycles late, so they
  // are quiet from that many cycles into a reset until as long after it.
  resp_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n [* RESET_LATENCY] |=>
      (!s_axil_bvalid && !s_axil_rvalid) [* RESET_LATENCY]);
  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n [* RESET_LATENCY] |=>
      (!s_axil_awready && !s_axil_wready && !s_axil_arready) [* RESET_LATENCY]);
  irq_low_in_reset :
  assert property (@(posedge clk) !rst_n [* RESET_LATENCY] |=> !irq [* RESET_LATENCY]);

  // Manager side holds its requests
  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ) && $stable(
      s_axil_awprot
  ));
  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));
  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ) && $stable(
      s_axil_arprot
  ));

  // Block side holds its responses
  b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // Responses follow their requests and are always OKAY
  b_after_aw_and_w :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> b_count_q < aw_count_q && b_count_q < w_count_q);
  r_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> r_count_q < ar_count_q);
  b_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> s_axil_bresp == RESP_OKAY);
  r_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> s_axil_rresp == RESP_OKAY);

endmodule

bind ibs_top ibs_axil_chk u_ibs_axil_chk (.*);
