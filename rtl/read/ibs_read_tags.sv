// Burst tag table

module ibs_read_tags
  import ibs_pkg::*;
  import ibs_read_pkg::*;
#(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned TAGS = 256,
    localparam int unsigned TAG_SEL_W = $clog2(TAGS),
    localparam int unsigned SWEEP_W = TAG_SEL_W - 1,
    localparam int unsigned BANK = TAGS / 2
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

  typedef logic [TAGS-1:0] tag_mask_t;

  tag_mask_t tag_busy;
  tag_mask_t pred_pending;
  tag_mask_t parked;
  tag_mask_t succ_valid;
  tag_mask_t succ_done;
  tag_mask_t rlast_pend;
  tag_mask_t orphan;
  tag_mask_t open;
  tag_mask_t open_next;
  tag_mask_t orphan_next;
  tag_mask_t rlast_next;
  logic [TAGS-1:0][TAG_IDX_W-1:0] succ_tag;
  logic [TAGS-1:0][TAG_IDX_W-1:0] pred_tag;
  logic [TAGS-1:0][MAX_RUN_W-1:0] run_q;
  // The performance checkers read the run of every tag here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MAX_RUN_W-1:0] tag_run[TAGS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TAGS-1:0][1:0] attempt;
  logic [TAGS-1:0][AXI_ID_W-1:0] tag_id;
  logic [TAGS-1:0][MAX_RUN_W-1:0] run_next;
  logic [TAGS-1:0][AXI_ID_W-1:0] id_next;
  logic pick_valid;
  logic [TAG_SEL_W-1:0] pick;
  tag_mask_t alloc;
  tag_mask_t release_mask;
  logic [TAG_SEL_W-1:0] prev_index;
  logic [TAG_SEL_W-1:0] succ_index;
  logic done_release;
  logic link;

  logic [TAG_SEL_W-1:0] prev_early_index;
  logic prev_busy_part;
  logic [MAX_RUN_W-1:0] prev_run;
  logic prev_taken_q;
  logic prev_released_q;
  logic prev_busy;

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

  // Skip stale ARIDs, whose tag may already belong to a newer burst
  always_comb begin
    open_next = open;
    if (ar_fire_chunk) begin
      open_next = open_next | tag_bit(ar_tag);
    end
    if (end_open) begin
      open_next = open_next & ~tag_bit(TAG_SEL_W'(end_tag));
    end
    if (flush) begin
      open_next = '0;
    end
  end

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
      open <= '0;
      rlast_pend <= '0;
      orphan <= '0;
    end else begin
      tag_busy <= (tag_busy & ~release_mask) | alloc;
      open <= open_next;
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

  // Chunk order within a run
  assign succ_index = TAG_SEL_W'(commit_succ);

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

  // Per-tag fields
  always_comb begin
    for (int i = 0; i < TAGS; i++) begin
      run_next[i] = run_q[i];
      if (name_valid && TAG_SEL_W'(name_tag) == TAG_SEL_W'(i)) begin
        run_next[i] = MAX_RUN_W'(name_run);
      end
      id_next[i] = tag_id[i];
      if (ar_fire_chunk && ar_tag == TAG_SEL_W'(i)) begin
        id_next[i] = ar_id;
      end
    end
  end

  for (genvar i = 0; i < TAGS; i++) begin : g_run
    assign tag_run[i] = run_q[i];
  end

  always_ff @(posedge clk) begin
    run_q  <= run_next;
    tag_id <= id_next;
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

  ibs_read_split #(
      .WIDTH(MAX_RUN_W),
      .COUNT(TAGS)
  ) u_prev_run (
      .clk    (clk),
      .entries(run_next),
      .index  (prev_early_index),
      .value  (prev_run)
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
  ) u_orphan (
      .clk    (clk),
      .entries(orphan_next),
      .index  (done_early_index),
      .value  (done_orphan)
  );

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

  // Read both tags of the timeout sweep row a cycle ahead
  for (genvar bank = 0; bank < 2; bank++) begin : g_sweep
    logic [BANK-1:0] bank_open;
    logic [BANK-1:0][AXI_ID_W-1:0] bank_id;
    logic [BANK-1:0][MAX_RUN_W-1:0] bank_run;

    for (genvar row = 0; row < BANK; row++) begin : g_row
      assign bank_open[row] = open_next[2*row+bank];
      assign bank_id[row]   = id_next[2*row+bank];
      assign bank_run[row]  = run_next[2*row+bank];
    end

    ibs_read_split #(
        .WIDTH(1),
        .COUNT(BANK)
    ) u_open (
        .clk    (clk),
        .entries(bank_open),
        .index  (sweep_row),
        .value  (sweep_open[bank])
    );

    ibs_read_split #(
        .WIDTH(AXI_ID_W),
        .COUNT(BANK)
    ) u_id (
        .clk    (clk),
        .entries(bank_id),
        .index  (sweep_row),
        .value  (sweep_id[bank])
    );

    ibs_read_split #(
        .WIDTH(MAX_RUN_W),
        .COUNT(BANK)
    ) u_run (
        .clk    (clk),
        .entries(bank_run),
        .index  (sweep_row),
        .value  (sweep_run[bank])
    );
  end

endmodule
