// FIFO checker

module ibs_fifo_chk #(
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic             pop,
    input logic [CNT_W-1:0] count
);

  // No push into a full FIFO
  assert property (@(posedge clk) disable iff (!rst_n) push |-> (count < CNT_W'(DEPTH) || pop));

  // No pop from an empty FIFO
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0);

endmodule

bind ibs_fifo ibs_fifo_chk #(
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .count(count)
);
