// Channel copy checker

module tb_tree_copy_chk #(
    parameter int unsigned CH_W   = 4,
    parameter int unsigned COPIES = 1
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        item_valid,
    input logic [  CH_W-1:0]           item_chan,
    input logic [COPIES-1:0][CH_W-1:0] item_chan_copy
);

  // Every copy names the channel of the item or push
  for (genvar g = 0; g < COPIES; g++) begin : g_copy
    assert property (@(posedge clk) disable iff (!rst_n)
        item_valid |-> item_chan_copy[g] == item_chan);
  end

endmodule

bind ibs_tree_cell_admit tb_tree_copy_chk #(
    .CH_W  (CH_W),
    .COPIES(COPIES)
) u_copy_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .item_valid    (item_valid),
    .item_chan     (item_chan),
    .item_chan_copy(item_chan_copy)
);

bind ibs_tree_cell tb_tree_copy_chk #(
    .CH_W  (CH_W),
    .COPIES(PUSH_COPIES)
) u_push_copy_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .item_valid    (push_valid),
    .item_chan     (push_chan),
    .item_chan_copy(push_chan_copy)
);
