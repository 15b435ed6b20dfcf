// CSR block checker

module ibs_csr_chk (
    input logic clk,
    input logic rst_n,
    input logic irq,
    input logic [2:0] irq_status,
    input logic [2:0] irq_enable,
    input logic write_fire,
    input logic abort,
    input logic preempt,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,
    input logic s_axil_rvalid,
    input logic s_axil_rready
);
  import ibs_pkg::*;

  // Reset
  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_axil_awready && !s_axil_wready && !s_axil_arready);
  resp_low_after_reset :
  assert property (@(posedge clk) !rst_n |=> !s_axil_bvalid && !s_axil_rvalid && !irq);

  // Responses hold until taken
  b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid);
  r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ));
  b_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> s_axil_bresp == RESP_OKAY);
  r_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> s_axil_rresp == RESP_OKAY);
  b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) !s_axil_bvalid ##1 s_axil_bvalid |-> $past(
      write_fire
  ));

  // Commands and interrupt
  one_command :
  assert property (@(posedge clk) disable iff (!rst_n) !(abort && preempt));
  irq_follows :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n ##1 rst_n |-> irq == $past(
      |(irq_status & irq_enable)
  ));

endmodule

bind ibs_csr ibs_csr_chk u_csr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .irq(irq),
    .irq_status(irq_status),
    .irq_enable(irq_enable),
    .write_fire(write_fire),
    .abort(csr.abort),
    .preempt(csr.preempt),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready(s_axil_wready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready)
);
