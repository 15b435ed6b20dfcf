// Merge tree checker

module ibs_tree_chk #(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned DEEP_LEVELS = 7,
    parameter int unsigned KEY_W = 132
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       job_start,
    input logic                       job_flush,
    input logic                       active,
    input logic                       local_mode,
    input logic                       out_req,
    input logic                       out_valid,
    input logic          [ KEY_W-1:0] out_key,
    input logic          [LEVELS-1:0] out_run,
    input logic                       out_fin,
    input ibs_pkg::evt_t              evt
);

  import ibs_pkg::*;

  localparam int unsigned NRUN = 2 ** LEVELS;
  localparam int unsigned ROOT_LAT = 3;
  localparam int unsigned SETTLE = 3 * (LEVELS - DEEP_LEVELS) + 7;

  logic off;
  assign off = !rst_n || job_flush;

  // Track grants, order and the end of the job
  logic [31:0] granted;
  logic fin_done;
  logic have_prev;
  logic [KEY_W+LEVELS-1:0] prev_pair;

  always_ff @(posedge clk) begin
    if (off) begin
      granted   <= '0;
      fin_done  <= 1'b0;
      have_prev <= 1'b0;
      prev_pair <= '0;
    end else begin
      granted <= granted + 32'(out_req && (active || job_start)) - 32'(out_valid);
      if (out_valid && out_fin) begin
        fin_done <= 1'b1;
      end
      if (out_valid && !out_fin) begin
        have_prev <= 1'b1;
        prev_pair <= {out_key, out_run};
      end
    end
  end

  // Present only granted entries
  a_granted :
  assert property (@(posedge clk) disable iff (off) out_valid |-> granted != '0);

  // Present the finished entry once and nothing after it
  a_fin_last :
  assert property (@(posedge clk) disable iff (off) out_valid |-> !fin_done);

  // Leave in (key, run) order
  a_sorted :
  assert property (@(posedge clk) disable iff (off)
      out_valid && !out_fin && have_prev && !local_mode |-> {out_key, out_run} >= prev_pair);

  // Keep every run in its own order: a run's keys leave the root in the order its leaf popped them
  logic [KEY_W-1:0] popped_keys[NRUN][$];

  always @(posedge clk) begin
    if (off) begin
      for (int unsigned r = 0; r < NRUN; r++) begin
        popped_keys[r].delete();
      end
    end else begin
      if (out_valid && !out_fin) begin
        a_stable :
        assert (popped_keys[out_run].size() != 0 && popped_keys[out_run][0] == out_key)
        else $error("run %0d left the root with key %h out of its pop order", out_run, out_key);
        if (popped_keys[out_run].size() != 0) begin
          void'(popped_keys[out_run].pop_front());
        end
      end
      if (g_level[LEVELS].g_leaf.u_src.pop_valid) begin
        popped_keys[g_level[LEVELS].g_leaf.u_src.pop_idx].push_back(
            g_level[LEVELS].g_leaf.u_src.pop_key);
      end
    end
  end

  // Drive only the tree event bits
  a_evt_bits :
  assert property (@(posedge clk) disable iff (off) (evt & ~('0 | evt_t
'{
      ecc_key_corr: 1'b1,
      ecc_key_uncorr: 1'b1,
      tree_parity: 1'b1,
      tree_table: 1'b1,
      pred_hold: 1'b1,
      tree_defer: 1'b1,
      default: 1'b0
  }
  )) == '0);

  // Mirror the leaf run state from arrivals and pops
  logic [3:0] leaf_avail[NRUN];
  logic leaf_last[NRUN];
  logic [2:0] leaf_pos[NRUN];

  always_ff @(posedge clk) begin
    if (off) begin
      for (int unsigned r = 0; r < NRUN; r++) begin
        leaf_avail[r] <= '0;
        leaf_last[r]  <= 1'b0;
        leaf_pos[r]   <= '0;
      end
    end else begin
      for (int unsigned r = 0; r < NRUN; r++) begin
        logic add;
        logic sub;
        add = g_level[LEVELS].g_leaf.u_src.avail_valid
            && g_level[LEVELS].g_leaf.u_src.avail_run == LEVELS'(r);
        sub = g_level[LEVELS].g_leaf.u_src.pop_valid
            && g_level[LEVELS].g_leaf.u_src.pop_idx == LEVELS'(r);
        leaf_avail[r] <= leaf_avail[r]
            + (add ? 4'(g_level[LEVELS].g_leaf.u_src.avail_count) : 4'd0) - 4'(sub);
        if (sub) begin
          leaf_pos[r] <= leaf_pos[r] + 3'd1;
        end else if (add && leaf_avail[r] == '0) begin
          leaf_pos[r] <= g_level[LEVELS].g_leaf.u_src.avail_first;
        end
        if (add && g_level[LEVELS].g_leaf.u_src.avail_last) begin
          leaf_last[r] <= 1'b1;
        end
      end
    end
  end

  // Settle once every leaf is ready and nothing is owed or queued below the boundary

  logic leaf_ready;
  logic [LEVELS:1] lower_quiet;
  logic quiet_now;
  logic [7:0] settled_for;
  logic settled;

  always_comb begin
    leaf_ready = 1'b1;
    for (int unsigned r = 0; r < NRUN; r++) begin
      if (leaf_avail[r] < 4'd2 && 13'(r) < g_level[LEVELS].g_leaf.u_src.num_runs
          && !(leaf_last[r] && leaf_avail[r] == '0)) begin
        leaf_ready = 1'b0;
      end
    end
  end

  assign quiet_now = leaf_ready && &lower_quiet;

  always_ff @(posedge clk) begin
    if (off || job_start || !quiet_now) begin
      settled_for <= '0;
    end else if (settled_for != 8'hFF) begin
      settled_for <= settled_for + 1'b1;
    end
  end

  assign settled = settled_for >= 8'(SETTLE);

  // Return the root entry in a fixed time once the root holds both heads
  logic root_ready;
  assign root_ready = (g_chk[1].g_store.count_m[0] != '0 || g_chk[1].g_store.fin_m[0])
      && (g_chk[1].g_store.count_m[1] != '0 || g_chk[1].g_store.fin_m[1])
      && g_chk[1].owed_m[0] == '0 && g_level[1].u_cell.rq_empty && g_level[1].u_cell.wq_empty
      && !g_level[1].u_cell.sweeping && g_level[1].u_cell.credits != '0;

  a_root_latency :
  assert property (@(posedge clk) disable iff (off)
      out_req && granted == '0 && root_ready && !fin_done |-> ##ROOT_LAT out_valid);

  for (genvar k = 1; k <= LEVELS; k++) begin : g_chk
    localparam bit ROOT = k == 1;
    localparam bit LEAF = k == LEVELS;
    localparam bit SHALLOW = k > DEEP_LEVELS;
    localparam int unsigned SRC_LAT = LEAF ? KEYSLOT_RD_LAT + 2 : 1;
    localparam int unsigned OWED_INIT = k - 1 <= DEEP_LEVELS ? 8 : 2;
    localparam int unsigned DEPTH = k <= DEEP_LEVELS ? 8 : 2;
    localparam int unsigned NCH = 2 ** (k > 1 ? k - 1 : 1);
    localparam int unsigned IN_W = (k > 1 ? k - 1 : 1) + 1;

    // Mirror the channel tables from their write events
    logic [15:0] owed_m[NCH];
    logic queued_m[NCH];
    logic exh_a_m[NCH];
    logic exh_b_m[NCH];

    always_ff @(posedge clk) begin
      if (off) begin
        for (int unsigned c = 0; c < NCH; c++) begin
          owed_m[c]   <= '0;
          queued_m[c] <= 1'b0;
          exh_a_m[c]  <= 1'b0;
          exh_b_m[c]  <= 1'b0;
        end
      end else if (job_start) begin
        for (int unsigned c = 0; c < NCH; c++) begin
          owed_m[c] <= ROOT ? '0 : 16'(OWED_INIT);
        end
      end else begin
        if (g_level[k].u_cell.c2.valid) begin
          owed_m[g_level[k].u_cell.c2.chan]  <= 16'(g_level[k].u_cell.owed_new);
          exh_a_m[g_level[k].u_cell.c2.chan] <= g_level[k].u_cell.exh_a_new;
          exh_b_m[g_level[k].u_cell.c2.chan] <= g_level[k].u_cell.exh_b_new;
        end
        if (g_level[k].u_cell.rq_take) begin
          queued_m[g_level[k].u_cell.rq_chan] <= 1'b0;
        end
        if (g_level[k].u_cell.wq_take) begin
          queued_m[g_level[k].u_cell.wq_chan] <= 1'b0;
        end
        if (g_level[k].u_cell.requeue) begin
          queued_m[g_level[k].u_cell.c2.chan] <= 1'b1;
        end
        if (g_level[k].u_cell.wake_enq) begin
          queued_m[g_level[k].u_cell.wake_chan] <= 1'b1;
        end
      end
    end

    // Read back every table write in the decision and wake stages
    a_table_decide :
    assert property (@(posedge clk) disable iff (off)
        g_level[k].u_cell.c2.valid |->
        16'(g_level[k].u_cell.owed) == owed_m[g_level[k].u_cell.c2.chan]
        && g_level[k].u_cell.queued == queued_m[g_level[k].u_cell.c2.chan]
        && g_level[k].u_cell.exh_a == exh_a_m[g_level[k].u_cell.c2.chan]
        && g_level[k].u_cell.exh_b == exh_b_m[g_level[k].u_cell.c2.chan]);

    a_table_wake :
    assert property (@(posedge clk) disable iff (off || job_start)
        g_level[k].u_cell.wake_valid && active |->
        16'(g_level[k].u_cell.wake_owed) == owed_m[g_level[k].u_cell.wake_chan]
        && g_level[k].u_cell.wake_queued == queued_m[g_level[k].u_cell.wake_chan]
        && g_level[k].u_cell.wake_exh_a == exh_a_m[g_level[k].u_cell.wake_chan]
        && g_level[k].u_cell.wake_exh_b == exh_b_m[g_level[k].u_cell.wake_chan]);

    // Mark a level quiet when nothing is owed, queued or waiting
    logic owed_zero;
    always_comb begin
      owed_zero = 1'b1;
      for (int unsigned c = 0; c < NCH; c++) begin
        if (owed_m[c] != '0) begin
          owed_zero = 1'b0;
        end
      end
    end

    if (k > DEEP_LEVELS) begin : g_quiet
      assign lower_quiet[k] = owed_zero && g_level[k].u_cell.rq_empty
          && g_level[k].u_cell.wq_empty && !g_level[k].u_cell.sweeping
          && g_level[k].u_cell.u_admit.g_queue_in.q_empty;
    end else begin : g_loud
      assign lower_quiet[k] = 1'b1;
    end

    // Keep owed counts within the FIFO above
    if (!ROOT) begin : g_owed
      a_owed_bound :
      assert property (@(posedge clk) disable iff (off)
          g_level[k].u_cell.c2.valid |->
          owed_m[g_level[k].u_cell.c2.chan] <= 16'(OWED_INIT));
    end

    // Admit only with a credit for the cell below
    if (!LEAF) begin : g_credit
      a_credit :
      assert property (@(posedge clk) disable iff (off)
          g_level[k].u_cell.rd_valid |-> g_level[k].u_cell.credits != '0);
    end

    // Leave no channel eligible without a retry
    a_requeue_defer :
    assert property (@(posedge clk) disable iff (off)
        g_level[k].u_cell.defer && g_level[k].u_cell.ready_a_now
        && g_level[k].u_cell.ready_b_now |=>
        queued_m[$past(
        g_level[k].u_cell.c2.chan
    )] || g_level[k].u_cell.pipe[0].valid && g_level[k].u_cell.pipe[0].chan == $past(
        g_level[k].u_cell.c2.chan
    ));

    a_requeue_retry :
    assert property (@(posedge clk) disable iff (off)
        g_level[k].u_cell.c2.retry && g_level[k].u_cell.serve
        && g_level[k].u_cell.owed > 1 |=>
        queued_m[$past(
        g_level[k].u_cell.c2.chan
    )] || g_level[k].u_cell.pipe[0].valid && g_level[k].u_cell.pipe[0].chan == $past(
        g_level[k].u_cell.c2.chan
    ));

    // Take a retry only for a channel marked queued, so no queue holds a stale copy
    a_retry_queued :
    assert property (@(posedge clk) disable iff (off)
        g_level[k].u_cell.rq_take |-> queued_m[g_level[k].u_cell.rq_chan]);

    a_wake_queued :
    assert property (@(posedge clk) disable iff (off)
        g_level[k].u_cell.wq_take |-> queued_m[g_level[k].u_cell.wq_chan]);

    a_wake :
    assert property (@(posedge clk) disable iff (off)
        g_level[k].u_cell.wake_valid
        && owed_m[g_level[k].u_cell.wake_chan] != '0
        && (g_level[k].u_cell.wake_a_ok || exh_a_m[g_level[k].u_cell.wake_chan])
        && (g_level[k].u_cell.wake_b_ok || exh_b_m[g_level[k].u_cell.wake_chan])
        |=> queued_m[$past(
        g_level[k].u_cell.wake_chan
    )] || g_level[k].u_cell.pipe[0].valid && g_level[k].u_cell.pipe[0].chan == $past(
        g_level[k].u_cell.wake_chan
    ));

    // Serve in fixed time after the read
    a_serve_time :
    assert property (@(posedge clk) disable iff (off) g_level[k].u_cell.serve |-> $past(
        g_level[k].u_cell.rd_valid, SRC_LAT + 1
    ));

    a_serve_push :
    assert property (@(posedge clk) disable iff (off)
        g_level[k].u_cell.serve |=> g_level[k].u_cell.push_valid);

    // Defer no request below the boundary on a settled tree
    if (SHALLOW && !LEAF) begin : g_no_defer
      a_no_defer :
      assert property (@(posedge clk) disable iff (off)
          g_level[k].u_cell.defer && !g_level[k].u_cell.c2.retry |-> !settled);
    end

    if (!LEAF) begin : g_store
      logic [IN_W-1:0] push_idx;
      logic [IN_W-1:0] pop_idx;
      assign push_idx = g_level[k].g_store.u_store.push_idx;
      assign pop_idx  = g_level[k].g_store.u_store.pop_idx;

      // Mirror the FIFO counts from pushes and pops
      localparam int unsigned NIN = 2 ** IN_W;
      logic [3:0] count_m[NIN];
      logic fin_m[NIN];
      logic push_counts;

      assign push_counts = !g_level[k].g_store.u_store.clearing;

      always_ff @(posedge clk) begin
        if (off) begin
          for (int unsigned i = 0; i < NIN; i++) begin
            count_m[i] <= '0;
            fin_m[i]   <= 1'b0;
          end
        end else begin
          for (int unsigned i = 0; i < NIN; i++) begin
            count_m[i] <= count_m[i] + 4'(g_level[k].g_store.u_store.push_store && push_counts
                && push_idx == IN_W'(i)) - 4'(g_level[k].g_store.u_store.pop_valid
                && pop_idx == IN_W'(i));
          end
          if (g_level[k].g_store.u_store.push_valid && push_counts
              && g_level[k].g_store.u_store.push_ent[1]) begin
            fin_m[push_idx] <= 1'b1;
          end
        end
      end

      // Read back the live state of the decided channel
      a_store_live :
      assert property (@(posedge clk) disable iff (off)
          g_level[k].u_cell.c2.valid |->
          g_level[k].g_store.u_store.q_a_some == (count_m[{g_level[k].u_cell.c2.chan, 1'b0}] != '0)
          && g_level[k].g_store.u_store.q_b_some
          == (count_m[{g_level[k].u_cell.c2.chan, 1'b1}] != '0)
          && g_level[k].g_store.u_store.q_a_fin
          == (fin_m[{g_level[k].u_cell.c2.chan, 1'b0}]
          && count_m[{g_level[k].u_cell.c2.chan, 1'b0}] == '0)
          && g_level[k].g_store.u_store.q_b_fin
          == (fin_m[{g_level[k].u_cell.c2.chan, 1'b1}]
          && count_m[{g_level[k].u_cell.c2.chan, 1'b1}] == '0));

      // Keep every logical FIFO within its depth
      a_no_overflow :
      assert property (@(posedge clk) disable iff (off)
          g_level[k].g_store.u_store.push_store |->
          count_m[push_idx] < 4'(DEPTH)
          || g_level[k].g_store.u_store.pop_valid && pop_idx == push_idx);

      // Pop only a FIFO that holds entries
      a_no_underflow :
      assert property (@(posedge clk) disable iff (off)
          g_level[k].g_store.u_store.pop_valid |->
          count_m[pop_idx] != '0);

      // Push nothing after a finished entry
      a_fin_tail :
      assert property (@(posedge clk) disable iff (off)
          g_level[k].g_store.u_store.push_store |-> !fin_m[push_idx]);

      // Give the bank read every push and pop up to the cycle before, which sets the refill
      // round trip. A register-file store forms the count a cycle after the read.
      localparam bit TABLE_RAM = NIN > 256;
      logic [1:0][3:0] item_count;
      logic item_read;
      logic [IN_W-1:0] read_idx_a;

      assign read_idx_a = {g_level[k].g_store.u_store.bank_chan, 1'b0};

      if (TABLE_RAM) begin : g_ram_read
        always_ff @(posedge clk) begin
          item_read <= g_level[k].g_store.u_store.bank_re;
          item_count[0] <= count_m[read_idx_a];
          item_count[1] <= count_m[read_idx_a|IN_W'(1)];
        end
      end else begin : g_flop_read
        assign item_read = g_level[k].g_store.u_store.bank_re;
        assign item_count[0] = count_m[read_idx_a];
        assign item_count[1] = count_m[read_idx_a|IN_W'(1)];
      end

      // Requeue a deferred channel only when both of its inputs can go
      logic [IN_W-1:0] defer_a;
      logic [IN_W-1:0] defer_b;
      logic can_go_a;
      logic can_go_b;
      assign defer_a = {g_level[k].u_cell.c2.chan, 1'b0};
      assign defer_b = {g_level[k].u_cell.c2.chan, 1'b1};
      assign can_go_a = count_m[defer_a] != '0
          || fin_m[defer_a]
          || exh_a_m[g_level[k].u_cell.c2.chan]
          || g_level[k].g_store.u_store.push_valid && push_idx == defer_a;
      assign can_go_b = count_m[defer_b] != '0
          || fin_m[defer_b]
          || exh_b_m[g_level[k].u_cell.c2.chan]
          || g_level[k].g_store.u_store.push_valid && push_idx == defer_b;

      a_requeue_ready :
      assert property (@(posedge clk) disable iff (off)
          g_level[k].u_cell.defer && g_level[k].u_cell.requeue |->
          (can_go_a || !g_level[k].u_cell.need_a) && (can_go_b || !g_level[k].u_cell.need_b));

      a_refill_visible :
      assert property (@(posedge clk) disable iff (off)
          item_read |-> 4'(g_level[k].g_store.u_store.bank_count[0]) == item_count[0]
          && 4'(g_level[k].g_store.u_store.bank_count[1]) == item_count[1]);
    end else begin : g_leaf
      // Pop only visible keys, at the run's read position
      a_leaf_underflow :
      assert property (@(posedge clk) disable iff (off)
          g_level[k].g_leaf.u_src.pop_valid |->
          leaf_avail[g_level[k].g_leaf.u_src.pop_idx] != '0);

      a_leaf_position :
      assert property (@(posedge clk) disable iff (off)
          g_level[k].g_leaf.u_src.pop_valid |->
          g_level[k].g_leaf.u_src.pop_pos == leaf_pos[g_level[k].g_leaf.u_src.pop_idx]);
    end
  end

endmodule

bind ibs_tree ibs_tree_chk #(
    .LEVELS     (LEVELS),
    .DEEP_LEVELS(DEEP_LEVELS),
    .KEY_W      (KEY_W)
) u_tree_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .job_start (job.start),
    .job_flush (job.flush),
    .active    (active),
    .local_mode(local_mode),
    .out_req   (out.req),
    .out_valid (out.valid),
    .out_key   (out.key),
    .out_run   (out.run),
    .out_fin   (out.fin),
    .evt       (evt)
);
