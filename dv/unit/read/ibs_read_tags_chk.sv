// Tag table read checks

module ibs_read_tags_chk
  import ibs_pkg::*;
  import ibs_read_pkg::*;
#(
    parameter int unsigned TAGS = 256,
    localparam int unsigned TAG_SEL_W = $clog2(TAGS),
    localparam int unsigned SWEEP_W = TAG_SEL_W - 1
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [     TAGS-1:0]                tag_busy,
    input logic [     TAGS-1:0][MAX_RUN_W-1:0] run_q,
    input logic [     TAGS-1:0]                succ_valid,
    input logic [     TAGS-1:0][TAG_IDX_W-1:0] succ_tag,
    input logic [     TAGS-1:0]                succ_done,
    input logic [     TAGS-1:0]                parked,
    input logic [     TAGS-1:0]                orphan,
    input logic [     TAGS-1:0]                pred_pending,
    input logic [     TAGS-1:0][          1:0] attempt,
    input logic [     TAGS-1:0][TAG_IDX_W-1:0] pred_tag,
    input logic [     TAGS-1:0]                open,
    input logic [     TAGS-1:0][ AXI_ID_W-1:0] tag_id,
    input logic                                burst_valid,
    input logic                                burst_prev_valid,
    input logic [TAG_SEL_W-1:0]                prev_index,
    input logic                                prev_busy,
    input logic [MAX_RUN_W-1:0]                prev_run,
    input logic [TAG_SEL_W-1:0]                commit_tag,
    input logic                                commit_succ_valid,
    input logic [TAG_IDX_W-1:0]                commit_succ,
    input logic                                commit_succ_parked,
    input logic                                commit_parked,
    input logic [TAG_SEL_W-1:0]                done_tag,
    input logic                                done_orphan,
    input logic                                done_pred_pending,
    input logic [          1:0]                done_attempt,
    input logic [TAG_SEL_W-1:0]                done_pred,
    input logic [  SWEEP_W-1:0]                sweep_row,
    input logic [          1:0]                sweep_open,
    input logic [ AXI_ID_W-1:0]                sweep_id          [2],
    input logic [MAX_RUN_W-1:0]                sweep_run         [2]
);

  logic [1:0] up;
  logic [SWEEP_W-1:0] row_q;

  // Count two cycles out of reset, after which every split register holds a read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      up <= '0;
    end else if (!up[1]) begin
      up <= up + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    row_q <= sweep_row;
  end

  // Predecessor of a new burst
  assert property (@(posedge clk) disable iff (!rst_n) up[1] && burst_valid && burst_prev_valid |->
      prev_busy == tag_busy[prev_index] && prev_run == run_q[prev_index])
  else $error("predecessor read differs from the tag table");

  // Successor and park marks of the commit lookup
  assert property (@(posedge clk) disable iff (!rst_n) up[1] |->
      commit_succ_valid == succ_valid[commit_tag] &&
      commit_succ_parked == succ_done[commit_tag] && commit_parked == parked[commit_tag])
  else $error("commit read differs from the tag table");

  assert property (@(posedge clk) disable iff (!rst_n) up[1] && commit_succ_valid |->
      commit_succ == succ_tag[commit_tag])
  else $error("successor read differs from the tag table");

  // Marks of a finished attempt
  assert property (@(posedge clk) disable iff (!rst_n) up[1] |->
      done_orphan == orphan[done_tag] && done_pred_pending == pred_pending[done_tag] &&
      done_attempt == attempt[done_tag])
  else $error("done read differs from the tag table");

  assert property (@(posedge clk) disable iff (!rst_n) up[1] && done_pred_pending |->
      done_pred == TAG_SEL_W'(pred_tag[done_tag]))
  else $error("predecessor tag read differs from the tag table");

  // Both tags of the sweep row
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    assert property (@(posedge clk) disable iff (!rst_n) up[1] |->
        sweep_open[bank] == open[{row_q, 1'(bank)}] &&
        sweep_id[bank] == tag_id[{row_q, 1'(bank)}] &&
        sweep_run[bank] == run_q[{row_q, 1'(bank)}])
    else $error("sweep read differs from the tag table");
  end

endmodule

bind ibs_read_tags ibs_read_tags_chk #(
    .TAGS(TAGS)
) u_tags_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .tag_busy          (u_state.tag_busy),
    .run_q             (u_fields.run_q),
    .succ_valid        (u_chain.succ_valid),
    .succ_tag          (u_chain.succ_tag),
    .succ_done         (u_chain.succ_done),
    .parked            (u_chain.parked),
    .orphan            (u_state.orphan),
    .pred_pending      (u_chain.pred_pending),
    .attempt           (u_chain.attempt),
    .pred_tag          (u_chain.pred_tag),
    .open              (u_fields.open),
    .tag_id            (u_fields.tag_id),
    .burst_valid       (burst_valid),
    .burst_prev_valid  (burst_prev_valid),
    .prev_index        (u_state.prev_index),
    .prev_busy         (u_state.prev_busy),
    .prev_run          (prev_run),
    .commit_tag        (commit_tag),
    .commit_succ_valid (commit_succ_valid),
    .commit_succ       (commit_succ),
    .commit_succ_parked(commit_succ_parked),
    .commit_parked     (commit_parked),
    .done_tag          (done_tag),
    .done_orphan       (done_orphan),
    .done_pred_pending (done_pred_pending),
    .done_attempt      (done_attempt),
    .done_pred         (u_chain.done_pred),
    .sweep_row         (sweep_row),
    .sweep_open        (sweep_open),
    .sweep_id          (sweep_id),
    .sweep_run         (sweep_run)
);
