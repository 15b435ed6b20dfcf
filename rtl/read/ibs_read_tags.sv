// Burst tag table

module ibs_read_tags
  import ibs_pkg::*;
  import ibs_read_pkg::*;
#(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned TAGS = 256,
    localparam int unsigned TAG_SEL_W = $clog2(TAGS),
    localparam int unsigned SWEEP_W = TAG_SEL_W - 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 flush,
    input  logic                 issue_take,
    input  logic                 name_valid,
    input  logic [TAG_IDX_W-1:0] name_tag,
    input  logic [   LEVELS-1:0] name_run,
    input  logic                 release_valid,
    input  logic [TAG_IDX_W-1:0] release_tag,
    input  logic [TAG_IDX_W-1:0] prev_early,
    input  logic                 burst_valid,
    input  logic [TAG_IDX_W-1:0] burst_tag,
    input  logic [MAX_RUN_W-1:0] burst_run,
    input  logic                 burst_prev_valid,
    input  logic [TAG_IDX_W-1:0] burst_prev_tag,
    input  logic                 ar_fire_chunk,
    input  logic [TAG_SEL_W-1:0] ar_tag,
    input  logic [ AXI_ID_W-1:0] ar_id,
    input  logic                 end_open,
    input  logic [TAG_IDX_W-1:0] end_tag,
    input  logic [TAG_IDX_W-1:0] done_early,
    input  logic                 done_valid,
    input  logic [TAG_SEL_W-1:0] done_tag,
    input  logic                 done_fail,
    input  logic                 done_park,
    input  logic                 retry_push,
    input  logic [TAG_IDX_W-1:0] commit_early,
    input  logic                 commit_go,
    input  logic [TAG_SEL_W-1:0] commit_tag,
    input  logic                 drop_hold,
    input  logic [TAG_IDX_W-1:0] drop_hold_tag,
    input  logic                 drop_queued,
    input  logic [TAG_IDX_W-1:0] drop_queued_tag,
    input  logic                 drop_retry,
    input  logic [TAG_IDX_W-1:0] drop_retry_tag,
    input  logic [  SWEEP_W-1:0] sweep_row,
    output logic                 free,
    output logic [TAG_IDX_W-1:0] next,
    output logic                 done_orphan,
    output logic                 done_pred_pending,
    output logic [          1:0] done_attempt,
    output logic                 commit_succ_valid,
    output logic [TAG_IDX_W-1:0] commit_succ,
    output logic                 commit_succ_parked,
    output logic                 commit_parked,
    output logic [          1:0] sweep_open,
    output logic [ AXI_ID_W-1:0] sweep_id          [2],
    output logic [MAX_RUN_W-1:0] sweep_run         [2]
);

  logic link;
  logic [MAX_RUN_W-1:0] prev_run;

  // Allocation, busy and orphan marks
  ibs_read_tag_state #(
      .TAGS(TAGS)
  ) u_state (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .issue_take      (issue_take),
      .name_valid      (name_valid),
      .name_tag        (name_tag),
      .release_valid   (release_valid),
      .release_tag     (release_tag),
      .prev_early      (prev_early),
      .prev_run        (prev_run),
      .burst_tag       (burst_tag),
      .burst_run       (burst_run),
      .burst_prev_valid(burst_prev_valid),
      .burst_prev_tag  (burst_prev_tag),
      .end_open        (end_open),
      .end_tag         (end_tag),
      .done_early      (done_early),
      .done_valid      (done_valid),
      .done_tag        (done_tag),
      .done_fail       (done_fail),
      .commit_go       (commit_go),
      .commit_tag      (commit_tag),
      .drop_hold       (drop_hold),
      .drop_hold_tag   (drop_hold_tag),
      .drop_queued     (drop_queued),
      .drop_queued_tag (drop_queued_tag),
      .drop_retry      (drop_retry),
      .drop_retry_tag  (drop_retry_tag),
      .free            (free),
      .next            (next),
      .link            (link),
      .done_orphan     (done_orphan)
  );

  // Chunk order and attempt counts
  ibs_read_tag_chain #(
      .TAGS(TAGS)
  ) u_chain (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (flush),
      .burst_valid       (burst_valid),
      .burst_tag         (burst_tag),
      .burst_prev_tag    (burst_prev_tag),
      .link              (link),
      .done_early        (done_early),
      .done_tag          (done_tag),
      .done_park         (done_park),
      .retry_push        (retry_push),
      .commit_early      (commit_early),
      .commit_go         (commit_go),
      .commit_tag        (commit_tag),
      .done_pred_pending (done_pred_pending),
      .done_attempt      (done_attempt),
      .commit_succ_valid (commit_succ_valid),
      .commit_succ       (commit_succ),
      .commit_succ_parked(commit_succ_parked),
      .commit_parked     (commit_parked)
  );

  // Runs, ARIDs and open marks
  ibs_read_tag_fields #(
      .LEVELS(LEVELS),
      .TAGS  (TAGS)
  ) u_fields (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .name_valid   (name_valid),
      .name_tag     (name_tag),
      .name_run     (name_run),
      .ar_fire_chunk(ar_fire_chunk),
      .ar_tag       (ar_tag),
      .ar_id        (ar_id),
      .end_open     (end_open),
      .end_tag      (end_tag),
      .prev_early   (prev_early),
      .sweep_row    (sweep_row),
      .prev_run     (prev_run),
      .sweep_open   (sweep_open),
      .sweep_id     (sweep_id),
      .sweep_run    (sweep_run)
  );

endmodule
