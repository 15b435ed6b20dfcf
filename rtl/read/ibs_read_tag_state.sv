// Burst tag allocation

module ibs_read_tag_state
  import ibs_pkg::*;
  import ibs_read_pkg::*;
#(
    parameter int unsigned TAGS = 256,
    localparam int unsigned TAG_SEL_W = $clog2(TAGS)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 flush,
    input  logic                 issue_take,
    input  logic                 name_valid,
    input  logic [TAG_IDX_W-1:0] name_tag,
    input  logic                 release_valid,
    input  logic [TAG_IDX_W-1:0] release_tag,
    input  logic [TAG_IDX_W-1:0] prev_early,
    input  logic [MAX_RUN_W-1:0] prev_run,
    input  logic [TAG_IDX_W-1:0] burst_tag,
    input  logic [MAX_RUN_W-1:0] burst_run,
    input  logic                 burst_prev_valid,
    input  logic [TAG_IDX_W-1:0] burst_prev_tag,
    input  logic                 end_open,
    input  logic [TAG_IDX_W-1:0] end_tag,
    input  logic [TAG_IDX_W-1:0] done_early,
    input  logic                 done_valid,
    input  logic [TAG_SEL_W-1:0] done_tag,
    input  logic                 done_fail,
    input  logic                 commit_go,
    input  logic [TAG_SEL_W-1:0] commit_tag,
    input  logic                 drop_hold,
    input  logic [TAG_IDX_W-1:0] drop_hold_tag,
    input  logic                 drop_queued,
    input  logic [TAG_IDX_W-1:0] drop_queued_tag,
    input  logic                 drop_retry,
    input  logic [TAG_IDX_W-1:0] drop_retry_tag,
    output logic                 free,
    output logic [TAG_IDX_W-1:0] next,
    output logic                 link,
    output logic                 done_orphan
);

  typedef logic [TAGS-1:0] tag_mask_t;

  tag_mask_t tag_busy;
  tag_mask_t rlast_pend;
  tag_mask_t orphan;
  tag_mask_t orphan_next;
  tag_mask_t rlast_next;
  logic pick_valid;
  logic [TAG_SEL_W-1:0] pick;
  tag_mask_t alloc;
  tag_mask_t release_mask;
  logic [TAG_SEL_W-1:0] prev_index;
  logic done_release;

  logic [TAG_SEL_W-1:0] prev_early_index;
  logic prev_busy_part;
  logic prev_taken_q;
  logic prev_released_q;
  logic prev_busy;

  function automatic tag_mask_t tag_bit(input logic [TAG_SEL_W-1:0] index);
    for (int i = 0; i < TAGS; i++) begin
      tag_bit[i] = index == TAG_SEL_W'(i);
    end
  endfunction

  // Pick the lowest free tag a cycle ahead
  ibs_read_pick #(
      .COUNT(TAGS)
  ) u_pick (
      .busy      (tag_busy),
      .held      (free),
      .held_index(TAG_SEL_W'(next)),
      .found     (pick_valid),
      .index     (pick)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free <= 1'b0;
    end else if (!free || issue_take) begin
      free <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!free || issue_take) begin
      next <= TAG_IDX_W'(pick);
    end
  end

  // Take tags at issue and return them at commit or at a final failure
  assign done_release = done_valid && !flush && (done_orphan || done_fail);

  always_comb begin
    alloc = '0;
    release_mask = '0;
    if (issue_take) begin
      alloc = tag_bit(TAG_SEL_W'(next));
    end
    if (release_valid) begin
      release_mask = release_mask | tag_bit(TAG_SEL_W'(release_tag));
    end
    if (commit_go) begin
      release_mask = release_mask | tag_bit(commit_tag);
    end
    if (done_release) begin
      release_mask = release_mask | tag_bit(done_tag);
    end
    if (drop_hold) begin
      release_mask = release_mask | tag_bit(TAG_SEL_W'(drop_hold_tag));
    end
    if (drop_queued) begin
      release_mask = release_mask | tag_bit(TAG_SEL_W'(drop_queued_tag));
    end
    if (drop_retry) begin
      release_mask = release_mask | tag_bit(TAG_SEL_W'(drop_retry_tag));
    end
    if (flush) begin
      release_mask = release_mask | (tag_busy & ~rlast_pend);
    end
  end

  // Track the last beat and the orphans of a flush
  always_comb begin
    rlast_next = rlast_pend;
    if (end_open) begin
      rlast_next = rlast_next | tag_bit(TAG_SEL_W'(end_tag));
    end
    if (done_valid) begin
      rlast_next = rlast_next & ~tag_bit(done_tag);
    end
  end

  always_comb begin
    orphan_next = orphan;
    if (done_valid) begin
      orphan_next = orphan_next & ~tag_bit(done_tag);
    end
    if (flush) begin
      orphan_next = orphan | rlast_pend;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_busy <= '0;
      rlast_pend <= '0;
      orphan <= '0;
    end else begin
      tag_busy <= (tag_busy & ~release_mask) | alloc;
      orphan <= orphan_next;
      rlast_pend <= rlast_next;
    end
  end

  // Chain a chunk behind its predecessor when that one is not added yet. A tag
  // taken again in the cycle before still shows its old run, so it is left out.
  assign prev_index = TAG_SEL_W'(burst_prev_tag);
  assign link = burst_prev_valid && 32'(burst_prev_tag) < TAGS && burst_prev_tag != burst_tag &&
      prev_busy && prev_run == burst_run &&
      !(commit_go && commit_tag == prev_index) && !(name_valid && name_tag == burst_prev_tag);

  // Read the predecessor a cycle ahead, at the fetch-state stage, and apply
  // the tag writes of that cycle after the register
  assign prev_early_index = TAG_SEL_W'(prev_early);

  ibs_read_split #(
      .WIDTH(1),
      .COUNT(TAGS)
  ) u_prev_busy (
      .clk    (clk),
      .entries(tag_busy),
      .index  (prev_early_index),
      .value  (prev_busy_part)
  );

  always_ff @(posedge clk) begin
    prev_taken_q <= issue_take && TAG_SEL_W'(next) == prev_early_index;
    prev_released_q <= flush ||
        (release_valid && TAG_SEL_W'(release_tag) == prev_early_index) ||
        (commit_go && commit_tag == prev_early_index) ||
        (done_release && done_tag == prev_early_index) ||
        (drop_hold && TAG_SEL_W'(drop_hold_tag) == prev_early_index) ||
        (drop_queued && TAG_SEL_W'(drop_queued_tag) == prev_early_index) ||
        (drop_retry && TAG_SEL_W'(drop_retry_tag) == prev_early_index);
  end

  assign prev_busy = prev_taken_q || (!prev_released_q && prev_busy_part);

  // Read the orphan mark of a finished attempt a cycle ahead
  ibs_read_split #(
      .WIDTH(1),
      .COUNT(TAGS)
  ) u_orphan (
      .clk    (clk),
      .entries(orphan_next),
      .index  (TAG_SEL_W'(done_early)),
      .value  (done_orphan)
  );

endmodule
