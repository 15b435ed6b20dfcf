// Burst tag chunk order table

module ibs_read_tag_chain
  import ibs_pkg::*;
  import ibs_read_pkg::*;
#(
    parameter int unsigned TAGS = 256,
    localparam int unsigned TAG_SEL_W = $clog2(TAGS)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 flush,
    input  logic                 burst_valid,
    input  logic [TAG_IDX_W-1:0] burst_tag,
    input  logic [TAG_IDX_W-1:0] burst_prev_tag,
    input  logic                 link,
    input  logic [TAG_IDX_W-1:0] done_early,
    input  logic [TAG_SEL_W-1:0] done_tag,
    input  logic                 done_park,
    input  logic                 retry_push,
    input  logic [TAG_IDX_W-1:0] commit_early,
    input  logic                 commit_go,
    input  logic [TAG_SEL_W-1:0] commit_tag,
    output logic                 done_pred_pending,
    output logic [          1:0] done_attempt,
    output logic                 commit_succ_valid,
    output logic [TAG_IDX_W-1:0] commit_succ,
    output logic                 commit_succ_parked,
    output logic                 commit_parked
);

  typedef logic [TAGS-1:0] tag_mask_t;

  tag_mask_t pred_pending;
  tag_mask_t parked;
  tag_mask_t succ_valid;
  tag_mask_t succ_done;
  logic [TAGS-1:0][TAG_IDX_W-1:0] succ_tag;
  logic [TAGS-1:0][TAG_IDX_W-1:0] pred_tag;
  logic [TAGS-1:0][1:0] attempt;
  logic [TAG_SEL_W-1:0] prev_index;
  logic [TAG_SEL_W-1:0] succ_index;

  logic [TAG_SEL_W-1:0] commit_early_index;
  logic succ_valid_part;
  logic [TAG_IDX_W-1:0] succ_part;
  logic succ_done_part;
  logic parked_part;
  logic commit_flush_q;
  logic commit_cleared_q;
  logic commit_linked_q;
  logic commit_unlinked_q;
  logic commit_succ_parks_q;
  logic commit_parks_q;
  logic [TAG_IDX_W-1:0] commit_link_tag_q;

  logic [TAG_SEL_W-1:0] done_early_index;
  logic pred_part;
  logic [1:0] attempt_part;
  logic [TAG_IDX_W-1:0] pred_tag_part;
  logic [TAG_SEL_W-1:0] done_pred;
  logic done_flush_q;
  logic done_issued_q;
  logic done_link_q;
  logic done_succ_q;
  logic done_retry_q;
  logic [TAG_IDX_W-1:0] done_link_tag_q;
  logic [1:0] done_retry_attempt_q;

  assign prev_index = TAG_SEL_W'(burst_prev_tag);
  assign succ_index = TAG_SEL_W'(commit_succ);

  // Chunk order within a run
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pred_pending <= '0;
      parked <= '0;
      succ_valid <= '0;
      succ_done <= '0;
    end else begin
      for (int i = 0; i < TAGS; i++) begin
        if (done_park && done_pred == TAG_SEL_W'(i)) begin
          succ_done[i] <= 1'b1;
        end
        if (burst_valid && TAG_SEL_W'(burst_tag) == TAG_SEL_W'(i)) begin
          pred_pending[i] <= link;
          parked[i] <= 1'b0;
          succ_valid[i] <= 1'b0;
          succ_done[i] <= 1'b0;
        end
        if (burst_valid && link && prev_index == TAG_SEL_W'(i)) begin
          succ_valid[i] <= 1'b1;
          succ_done[i]  <= 1'b0;
        end
        if (done_park && done_tag == TAG_SEL_W'(i)) begin
          parked[i] <= 1'b1;
        end
        // A parked chunk keeps its mark until its tag is taken again, because
        // its chained lookup checks the mark after the predecessor's commit.
        if (commit_go && commit_succ_valid) begin
          if (commit_tag == TAG_SEL_W'(i)) begin
            succ_valid[i] <= 1'b0;
          end
          if (succ_index == TAG_SEL_W'(i)) begin
            pred_pending[i] <= 1'b0;
          end
        end
      end
    end
  end

  // Links and attempt counts
  always_ff @(posedge clk) begin
    for (int i = 0; i < TAGS; i++) begin
      if (burst_valid && link && prev_index == TAG_SEL_W'(i)) begin
        succ_tag[i] <= burst_tag;
      end
      if (burst_valid && link && TAG_SEL_W'(burst_tag) == TAG_SEL_W'(i)) begin
        pred_tag[i] <= burst_prev_tag;
      end
      if (retry_push && done_tag == TAG_SEL_W'(i)) begin
        attempt[i] <= done_attempt + 1'b1;
      end
      if (burst_valid && TAG_SEL_W'(burst_tag) == TAG_SEL_W'(i)) begin
        attempt[i] <= '0;
      end
    end
  end

  // Read the successor of a commit at the lookup stage before it
  assign commit_early_index = TAG_SEL_W'(commit_early);

  ibs_read_split #(
      .WIDTH(1),
      .COUNT(TAGS)
  ) u_succ_valid (
      .clk    (clk),
      .entries(succ_valid),
      .index  (commit_early_index),
      .value  (succ_valid_part)
  );

  ibs_read_split #(
      .WIDTH(TAG_IDX_W),
      .COUNT(TAGS)
  ) u_succ (
      .clk    (clk),
      .entries(succ_tag),
      .index  (commit_early_index),
      .value  (succ_part)
  );

  // The successor's park mark is kept at the predecessor, so the commit
  // reads it with the successor and chains it in the next cycle
  ibs_read_split #(
      .WIDTH(1),
      .COUNT(TAGS)
  ) u_succ_done (
      .clk    (clk),
      .entries(succ_done),
      .index  (commit_early_index),
      .value  (succ_done_part)
  );

  ibs_read_split #(
      .WIDTH(1),
      .COUNT(TAGS)
  ) u_parked (
      .clk    (clk),
      .entries(parked),
      .index  (commit_early_index),
      .value  (parked_part)
  );

  always_ff @(posedge clk) begin
    commit_flush_q <= flush || !rst_n;
    commit_unlinked_q <= burst_valid && TAG_SEL_W'(burst_tag) == commit_early_index;
    commit_linked_q <= burst_valid && link && prev_index == commit_early_index;
    commit_cleared_q <= commit_go && commit_succ_valid && commit_tag == commit_early_index;
    commit_succ_parks_q <= done_park && done_pred == commit_early_index;
    commit_parks_q <= done_park && done_tag == commit_early_index;
    commit_link_tag_q <= burst_tag;
  end

  always_comb begin
    commit_succ_valid = succ_valid_part;
    commit_succ = succ_part;
    commit_succ_parked = succ_done_part || commit_succ_parks_q;
    commit_parked = parked_part;
    if (commit_unlinked_q) begin
      commit_succ_valid = 1'b0;
      commit_succ_parked = 1'b0;
      commit_parked = 1'b0;
    end
    if (commit_parks_q) begin
      commit_parked = 1'b1;
    end
    if (commit_linked_q) begin
      commit_succ_valid = 1'b1;
      commit_succ = commit_link_tag_q;
      commit_succ_parked = 1'b0;
    end
    if (commit_cleared_q) begin
      commit_succ_valid = 1'b0;
    end
    if (commit_flush_q) begin
      commit_succ_valid = 1'b0;
      commit_succ_parked = 1'b0;
      commit_parked = 1'b0;
    end
  end

  // Read the tag of a finished attempt a cycle ahead, at the last sum stage
  assign done_early_index = TAG_SEL_W'(done_early);

  ibs_read_split #(
      .WIDTH(1),
      .COUNT(TAGS)
  ) u_pred (
      .clk    (clk),
      .entries(pred_pending),
      .index  (done_early_index),
      .value  (pred_part)
  );

  ibs_read_split #(
      .WIDTH(TAG_IDX_W),
      .COUNT(TAGS)
  ) u_pred_tag (
      .clk    (clk),
      .entries(pred_tag),
      .index  (done_early_index),
      .value  (pred_tag_part)
  );

  ibs_read_split #(
      .WIDTH(2),
      .COUNT(TAGS)
  ) u_attempt (
      .clk    (clk),
      .entries(attempt),
      .index  (done_early_index),
      .value  (attempt_part)
  );

  always_ff @(posedge clk) begin
    done_flush_q <= flush || !rst_n;
    done_issued_q <= burst_valid && TAG_SEL_W'(burst_tag) == done_early_index;
    done_link_q <= link;
    done_succ_q <= commit_go && commit_succ_valid && succ_index == done_early_index;
    done_retry_q <= retry_push && done_tag == done_early_index;
    done_retry_attempt_q <= done_attempt + 1'b1;
    done_link_tag_q <= burst_prev_tag;
  end

  always_comb begin
    done_pred_pending = pred_part;
    done_attempt = attempt_part;
    if (done_issued_q) begin
      done_pred_pending = done_link_q;
    end
    if (done_succ_q || done_flush_q) begin
      done_pred_pending = 1'b0;
    end
    if (done_retry_q) begin
      done_attempt = done_retry_attempt_q;
    end
    done_pred = TAG_SEL_W'(pred_tag_part);
    if (done_issued_q && done_link_q) begin
      done_pred = TAG_SEL_W'(done_link_tag_q);
    end
    if (done_issued_q) begin
      done_attempt = '0;
    end
  end

endmodule
