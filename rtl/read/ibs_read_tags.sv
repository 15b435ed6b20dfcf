// Burst tag table

module ibs_read_tags
  import ibs_pkg::*;
  import ibs_read_pkg::*;
#(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned TAGS = 256,
    localparam int unsigned TAG_SEL_W = $clog2(TAGS)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 flush,
    input  logic                 issue_take,
    input  logic [   LEVELS-1:0] issue_run,
    input  logic                 release_valid,
    input  logic [TAG_IDX_W-1:0] release_tag,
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
    input  logic                 done_valid,
    input  logic [TAG_SEL_W-1:0] done_tag,
    input  logic                 done_fail,
    input  logic                 done_park,
    input  logic                 retry_push,
    input  logic                 commit_go,
    input  logic [TAG_SEL_W-1:0] commit_tag,
    input  logic                 drop_hold,
    input  logic [TAG_IDX_W-1:0] drop_hold_tag,
    input  logic                 drop_queued,
    input  logic [TAG_IDX_W-1:0] drop_queued_tag,
    input  logic                 drop_retry,
    input  logic [TAG_IDX_W-1:0] drop_retry_tag,
    input  logic [TAG_SEL_W-1:0] look_tag,
    output logic                 free,
    output logic [TAG_IDX_W-1:0] next,
    output logic [     TAGS-1:0] open,
    output logic                 done_orphan,
    output logic                 done_pred_pending,
    output logic [          1:0] done_attempt,
    output logic                 commit_succ_valid,
    output logic [TAG_IDX_W-1:0] commit_succ,
    output logic                 commit_succ_parked,
    output logic [ AXI_ID_W-1:0] tag_id            [TAGS],
    output logic [MAX_RUN_W-1:0] look_run
);

  typedef logic [TAGS-1:0] tag_mask_t;

  tag_mask_t tag_busy;
  tag_mask_t pred_pending;
  tag_mask_t parked;
  tag_mask_t succ_valid;
  tag_mask_t rlast_pend;
  tag_mask_t orphan;
  logic [TAG_IDX_W-1:0] succ_tag[TAGS];
  logic [MAX_RUN_W-1:0] tag_run[TAGS];
  logic [1:0] attempt[TAGS];
  logic pick_valid;
  logic [TAG_SEL_W-1:0] pick;
  tag_mask_t alloc;
  tag_mask_t release_mask;
  logic [TAG_SEL_W-1:0] prev_index;
  logic link;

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

  // Chain a chunk behind its predecessor when that one is not added yet
  assign prev_index = TAG_SEL_W'(burst_prev_tag);
  assign link = burst_prev_valid && 32'(burst_prev_tag) < TAGS && burst_prev_tag != burst_tag &&
      tag_busy[prev_index] && tag_run[prev_index] == burst_run &&
      !(commit_go && commit_tag == prev_index);

  // Take tags at issue and return them at commit or at a final failure
  always_comb begin
    alloc = '0;
    release_mask = '0;
    if (issue_take) begin
      alloc[TAG_SEL_W'(next)] = 1'b1;
    end
    if (release_valid) begin
      release_mask[TAG_SEL_W'(release_tag)] = 1'b1;
    end
    if (commit_go) begin
      release_mask[commit_tag] = 1'b1;
    end
    if (done_valid && !flush && (orphan[done_tag] || done_fail)) begin
      release_mask[done_tag] = 1'b1;
    end
    if (drop_hold) begin
      release_mask[TAG_SEL_W'(drop_hold_tag)] = 1'b1;
    end
    if (drop_queued) begin
      release_mask[TAG_SEL_W'(drop_queued_tag)] = 1'b1;
    end
    if (drop_retry) begin
      release_mask[TAG_SEL_W'(drop_retry_tag)] = 1'b1;
    end
    if (flush) begin
      release_mask = release_mask | (tag_busy & ~rlast_pend);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_busy <= '0;
      open <= '0;
      rlast_pend <= '0;
      orphan <= '0;
    end else begin
      tag_busy <= (tag_busy & ~release_mask) | alloc;
      if (ar_fire_chunk) begin
        open[ar_tag] <= 1'b1;
      end

      // Skip stale ARIDs, whose tag may already belong to a newer burst
      if (end_open) begin
        open[TAG_SEL_W'(end_tag)] <= 1'b0;
        rlast_pend[TAG_SEL_W'(end_tag)] <= 1'b1;
      end
      if (done_valid) begin
        rlast_pend[done_tag] <= 1'b0;
        orphan[done_tag] <= 1'b0;
      end
      if (flush) begin
        orphan <= orphan | rlast_pend;
        open   <= '0;
      end
    end
  end

  // Chunk order within a run
  assign commit_succ_valid = succ_valid[commit_tag];
  assign commit_succ = succ_tag[commit_tag];
  assign commit_succ_parked = parked[TAG_SEL_W'(commit_succ)];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pred_pending <= '0;
      parked <= '0;
      succ_valid <= '0;
    end else begin
      if (burst_valid) begin
        pred_pending[TAG_SEL_W'(burst_tag)] <= link;
        parked[TAG_SEL_W'(burst_tag)] <= 1'b0;
        succ_valid[TAG_SEL_W'(burst_tag)] <= 1'b0;
        if (link) begin
          succ_valid[prev_index] <= 1'b1;
        end
      end
      if (done_park) begin
        parked[done_tag] <= 1'b1;
      end
      if (commit_go && commit_succ_valid) begin
        succ_valid[commit_tag] <= 1'b0;
        pred_pending[TAG_SEL_W'(commit_succ)] <= 1'b0;
        parked[TAG_SEL_W'(commit_succ)] <= 1'b0;
      end
    end
  end

  // Per-tag fields
  always_ff @(posedge clk) begin
    if (burst_valid && link) begin
      succ_tag[prev_index] <= burst_tag;
    end
    if (issue_take) begin
      tag_run[TAG_SEL_W'(next)] <= MAX_RUN_W'(issue_run);
    end
    if (retry_push) begin
      attempt[done_tag] <= attempt[done_tag] + 1'b1;
    end
    if (burst_valid) begin
      attempt[TAG_SEL_W'(burst_tag)] <= '0;
    end
    if (ar_fire_chunk) begin
      tag_id[ar_tag] <= ar_id;
    end
  end

  assign done_orphan = orphan[done_tag];
  assign done_pred_pending = pred_pending[done_tag];
  assign done_attempt = attempt[done_tag];
  assign look_run = tag_run[look_tag];

endmodule
