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
    input logic          [       2:0] out_pos,
    input logic                       out_fin,
    input logic                       out_bad,
    input ibs_pkg::evt_t              evt
);

  import ibs_pkg::*;

  localparam int unsigned NRUN = 2 ** LEVELS;
  localparam int unsigned ROOT_LAT = 3;
  localparam int unsigned SETTLE = 3 * (LEVELS - DEEP_LEVELS) + 7;

  logic off;
  assign off = !rst_n || job_flush;

  // Stop checking the model from the cycle that a table word fails its parity until the flush
  logic [LEVELS:1] table_bad_now;
  logic table_fault;
  logic chk_off;

  always_ff @(posedge clk) begin
    if (off) begin
      table_fault <= 1'b0;
    end else if (leaf_bad_now || |table_bad_now) begin
      table_fault <= 1'b1;
    end
  end

  logic leaf_bad_now;

  assign leaf_bad_now = g_level[LEVELS].g_leaf.u_src.u_table.item_bad
      || g_level[LEVELS].g_leaf.u_src.u_table.live_bad
      || g_level[LEVELS].g_leaf.u_src.u_table.wake_bad
      || g_level[LEVELS].g_leaf.u_src.chunk_bad;
  assign chk_off = off || table_fault || leaf_bad_now || |table_bad_now;

  // Mark every output from the first popped entry with bad parity or a failed key slot on, until
  // a flush or a job start
  logic [LEVELS:1] pop_parity_bad;
  logic [LEVELS:1] pop_key_bad;
  logic fault_now_m;
  logic fault_seen_m;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_now_m <= 1'b0;
    end else begin
      fault_now_m <= |pop_parity_bad || |pop_key_bad;
    end
  end

  always_ff @(posedge clk) begin
    if (off || job_start) begin
      fault_seen_m <= 1'b0;
    end else if (fault_now_m) begin
      fault_seen_m <= 1'b1;
    end
  end

  a_out_bad :
  assert property (@(posedge clk) disable iff (off)
      out_valid |-> out_bad == (fault_seen_m || fault_now_m));

  // Track grants, order and the end of the job
  logic [31:0] granted;
  logic fin_done;
  logic have_prev;
  logic [KEY_W+LEVELS-1:0] prev_pair;
  logic run_seen[NRUN];
  logic [2:0] next_pos[NRUN];

  always_ff @(posedge clk) begin
    if (off) begin
      granted   <= '0;
      fin_done  <= 1'b0;
      have_prev <= 1'b0;
      prev_pair <= '0;
      for (int unsigned r = 0; r < NRUN; r++) begin
        run_seen[r] <= 1'b0;
        next_pos[r] <= '0;
      end
    end else begin
      granted <= granted + 32'(out_req && (active || job_start)) - 32'(out_valid);
      if (out_valid && out_fin) begin
        fin_done <= 1'b1;
      end
      if (out_valid && !out_fin) begin
        have_prev <= 1'b1;
        prev_pair <= {out_key, out_run};
        run_seen[out_run] <= 1'b1;
        next_pos[out_run] <= out_pos + 3'd1;
      end
    end
  end

  // Present only granted entries
  a_granted :
  assert property (@(posedge clk) disable iff (chk_off) out_valid |-> granted != '0);

  // Present the finished entry once and nothing after it
  a_fin_last :
  assert property (@(posedge clk) disable iff (chk_off) out_valid |-> !fin_done);

  // Leave in (key, run) order
  a_sorted :
  assert property (@(posedge clk) disable iff (chk_off)
      out_valid && !out_fin && have_prev && !local_mode |-> {out_key, out_run} >= prev_pair);

  // Keep every run in its own order
  a_stable :
  assert property (@(posedge clk) disable iff (chk_off)
      out_valid && !out_fin && run_seen[out_run] |-> out_pos == next_pos[out_run]);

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
  logic leaf_eot[NRUN];

  always_ff @(posedge clk) begin
    if (off) begin
      for (int unsigned r = 0; r < NRUN; r++) begin
        leaf_avail[r] <= '0;
        leaf_last[r]  <= 1'b0;
        leaf_pos[r]   <= '0;
        leaf_eot[r]   <= 1'b0;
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
        if (add && g_level[LEVELS].g_leaf.u_src.avail_eot) begin
          leaf_eot[r] <= 1'b1;
        end else if (sub && leaf_avail[r] == 4'd1) begin
          leaf_eot[r] <= 1'b0;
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
  assert property (@(posedge clk) disable iff (chk_off)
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

    // Recompute the parity of every entry that a cell above the leaf pops
    if (LEAF) begin : g_no_entry_parity
      assign pop_parity_bad[k] = 1'b0;
    end else begin : g_entry_parity
      assign pop_parity_bad[k] = g_level[k].u_cell.serve && ^g_level[k].u_cell.win_ent;
    end

    // Take the key check of every popped entry from the cell
    assign pop_key_bad[k] = g_level[k].u_cell.serve && g_level[k].u_cell.u_out.win_ebad;

    // Parity failures seen by the register-file tables of this level
    if (NCH > 256) begin : g_cell_bad
      logic cell_bad;
      assign cell_bad = g_level[k].u_cell.u_table.g_ram.cell_port_bad
          || g_level[k].u_cell.u_table.g_ram.wake_port_bad
          || g_level[k].u_cell.u_table.g_ram.req_port_bad
          || g_level[k].u_cell.u_table.g_ram.rec_port_bad;
    end
    if (!LEAF && 2 * NCH > 256) begin : g_store_bad
      logic store_bad;
      assign store_bad = g_level[k].g_store.u_store.g_ram.item_bad
          || g_level[k].g_store.u_store.g_ram.live_bad
          || g_level[k].g_store.u_store.g_ram.wake_bad;
    end
    if (NCH > 256 && !LEAF && 2 * NCH > 256) begin : g_both_bad
      assign table_bad_now[k] = g_cell_bad.cell_bad || g_store_bad.store_bad;
    end else if (NCH > 256) begin : g_cell_only
      assign table_bad_now[k] = g_cell_bad.cell_bad;
    end else if (!LEAF && 2 * NCH > 256) begin : g_store_only
      assign table_bad_now[k] = g_store_bad.store_bad;
    end else begin : g_no_ram
      assign table_bad_now[k] = 1'b0;
    end

    // Model the channel tables from pops, pushes, deferrals and queue events
    logic [15:0] owed_m[NCH];
    logic queued_m[NCH];
    logic exh_a_m[NCH];
    logic exh_b_m[NCH];
    logic ended_m[NCH];
    logic [IN_W-1:0] in_a;
    logic [IN_W-1:0] in_b;
    logic fin_a_m;
    logic fin_b_m;
    logic done_a_m;
    logic done_b_m;
    logic stale_m;
    logic pop_eot_m;
    logic other_done_m;
    logic woken_m;
    logic [IN_W-1:0] pop_in;
    logic [IN_W-1:0] next_in;
    logic fin_sent_m;

    assign in_a = {g_level[k].u_cell.c2.chan, 1'b0};
    assign in_b = {g_level[k].u_cell.c2.chan, 1'b1};
    assign pop_in = g_level[k].u_cell.pop_idx;
    assign fin_sent_m = fin_done || out_valid && out_fin;
    assign stale_m = g_level[k].u_cell.c2.retry && owed_m[g_level[k].u_cell.c2.chan] == '0
        || ROOT && fin_sent_m;
    assign done_a_m = fin_a_m || exh_a_m[g_level[k].u_cell.c2.chan];
    assign done_b_m = fin_b_m || exh_b_m[g_level[k].u_cell.c2.chan];
    assign other_done_m = pop_in[0] ? done_a_m : done_b_m;
    assign woken_m = g_level[k].u_cell.wake_valid
        && g_level[k].u_cell.wake_chan == g_level[k].u_cell.c2.chan;

    always_ff @(posedge clk) begin
      if (off) begin
        for (int unsigned c = 0; c < NCH; c++) begin
          owed_m[c]   <= '0;
          queued_m[c] <= 1'b0;
          exh_a_m[c]  <= 1'b0;
          exh_b_m[c]  <= 1'b0;
          ended_m[c]  <= 1'b0;
        end
      end else if (job_start) begin
        for (int unsigned c = 0; c < NCH; c++) begin
          owed_m[c] <= ROOT ? '0 : 16'(OWED_INIT);
        end
      end else begin
        logic [15:0] owed_c2;
        owed_c2 = owed_m[g_level[k].u_cell.c2.chan];
        if (g_level[k].u_cell.c2.valid && !stale_m) begin
          if (g_level[k].u_cell.fin_push) begin
            owed_c2 = '0;
          end else if (g_level[k].u_cell.c2.retry && g_level[k].u_cell.pop_valid) begin
            owed_c2 = owed_c2 - 16'd1;
          end else if (!g_level[k].u_cell.c2.retry && !g_level[k].u_cell.pop_valid) begin
            owed_c2 = owed_c2 + 16'd1;
          end
        end
        if (g_level[k].u_cell.skip_valid) begin
          owed_m[g_level[k].u_cell.skip_chan] <= owed_m[g_level[k].u_cell.skip_chan] + 16'd1;
        end
        if (g_level[k].u_cell.c2.valid) begin
          owed_m[g_level[k].u_cell.c2.chan] <= owed_c2 + 16'(g_level[k].u_cell.skip_valid
              && g_level[k].u_cell.skip_chan == g_level[k].u_cell.c2.chan);
        end

        // Exhausted marks from popped tile ends, cleared when both inputs are done
        if (g_level[k].u_cell.c2.valid && !stale_m && !(fin_a_m && fin_b_m)
            && !g_level[k].u_cell.pop_valid && done_a_m && done_b_m && !(ROOT && local_mode)) begin
          exh_a_m[g_level[k].u_cell.c2.chan] <= 1'b0;
          exh_b_m[g_level[k].u_cell.c2.chan] <= 1'b0;
        end
        if (g_level[k].u_cell.pop_valid && pop_eot_m && !(ROOT && local_mode)) begin
          if (other_done_m) begin
            exh_a_m[g_level[k].u_cell.c2.chan] <= 1'b0;
            exh_b_m[g_level[k].u_cell.c2.chan] <= 1'b0;
            if (local_mode && !ROOT && !woken_m && !(pop_in[0] ? fin_a_m : fin_b_m)) begin
              ended_m[g_level[k].u_cell.c2.chan] <= 1'b1;
            end
          end else if (!pop_in[0]) begin
            exh_a_m[g_level[k].u_cell.c2.chan] <= 1'b1;
          end else begin
            exh_b_m[g_level[k].u_cell.c2.chan] <= 1'b1;
          end
        end
        if (g_level[k].u_cell.wake_valid) begin
          ended_m[g_level[k].u_cell.wake_chan] <= 1'b0;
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

    // Skip a request only for a channel past its tile end and not woken in this cycle
    a_skip_ended :
    assert property (@(posedge clk) disable iff (chk_off)
        g_level[k].u_cell.skip_valid |-> ended_m[g_level[k].u_cell.skip_chan]
        && !(g_level[k].u_cell.wake_valid
        && g_level[k].u_cell.wake_chan == g_level[k].u_cell.skip_chan));

    // Read the past-the-end mark of an arriving request a cycle ahead
    a_table_side :
    assert property (@(posedge clk) disable iff (chk_off)
        g_level[k].u_cell.req_valid && local_mode && !ROOT |->
        g_level[k].u_cell.req_ended == ended_m[g_level[k].u_cell.req_chan]);

    // Read back every table write in the decision and wake stages
    a_table_decide :
    assert property (@(posedge clk) disable iff (chk_off)
        g_level[k].u_cell.c2.valid |->
        16'(g_level[k].u_cell.owed) == owed_m[g_level[k].u_cell.c2.chan]
        && g_level[k].u_cell.queued == queued_m[g_level[k].u_cell.c2.chan]
        && g_level[k].u_cell.exh_a == exh_a_m[g_level[k].u_cell.c2.chan]
        && g_level[k].u_cell.exh_b == exh_b_m[g_level[k].u_cell.c2.chan]);

    a_table_wake :
    assert property (@(posedge clk) disable iff (chk_off || job_start)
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
      assert property (@(posedge clk) disable iff (chk_off)
          g_level[k].u_cell.c2.valid |->
          owed_m[g_level[k].u_cell.c2.chan] <= 16'(OWED_INIT));
    end

    // Admit only with a credit for the cell below
    if (!LEAF) begin : g_credit
      a_credit :
      assert property (@(posedge clk) disable iff (chk_off)
          g_level[k].u_cell.rd_valid |-> g_level[k].u_cell.credits != '0);
    end

    // Count retries in flight behind stage C2 on its channel, and up to C2 on the woken one. A
    // channel that the fill sweep has yet to visit has one more on its way.
    int unsigned behind_m;
    int unsigned flight_m;
    logic sweep_wait_m;
    logic [15:0] owed_after_m;

    always_ff @(posedge clk) begin
      if (off) begin
        sweep_wait_m <= 1'b0;
      end else if (g_level[k].u_cell.start) begin
        sweep_wait_m <= 1'b1;
      end else if (g_level[k].u_cell.sweep_go) begin
        sweep_wait_m <= 1'b0;
      end
    end

    logic wake_here_m;

    assign wake_here_m = g_level[k].u_cell.wake_valid && g_level[k].u_cell.c2.valid
        && g_level[k].u_cell.wake_chan == g_level[k].u_cell.c2.chan;

    always_comb begin
      behind_m = int'(sweep_wait_m || g_level[k].u_cell.u_admit.sweeping
          && g_level[k].u_cell.c2.chan >= g_level[k].u_cell.u_admit.sweep_chan);
      flight_m = int'(sweep_wait_m || g_level[k].u_cell.u_admit.sweeping
          && g_level[k].u_cell.wake_chan >= g_level[k].u_cell.u_admit.sweep_chan);
      for (int unsigned s = 0; s < SRC_LAT; s++) begin
        if (g_level[k].u_cell.pipe[s].valid && g_level[k].u_cell.pipe[s].retry) begin
          behind_m += int'(g_level[k].u_cell.pipe[s].chan == g_level[k].u_cell.c2.chan);
          flight_m += int'(g_level[k].u_cell.pipe[s].chan == g_level[k].u_cell.wake_chan);
        end
      end
    end

    // Owed count of the decided channel after its decision
    always_comb begin
      owed_after_m = owed_m[g_level[k].u_cell.c2.chan];
      if (g_level[k].u_cell.c2.valid && !stale_m) begin
        if (g_level[k].u_cell.fin_push) begin
          owed_after_m = '0;
        end else if (g_level[k].u_cell.c2.retry && g_level[k].u_cell.pop_valid) begin
          owed_after_m = owed_after_m - 16'd1;
        end else if (!g_level[k].u_cell.c2.retry && !g_level[k].u_cell.pop_valid) begin
          owed_after_m = owed_after_m + 16'd1;
        end
      end
    end

    // Leave no channel eligible without a retry. A channel is eligible while it owes more than
    // the retries in flight for it and both inputs show a head after the decision.
    a_requeue :
    assert property (@(posedge clk) disable iff (chk_off)
        g_level[k].u_cell.c2.valid && !stale_m && !g_level[k].u_cell.both_fin
        && (g_level[k].u_cell.defer || g_level[k].u_cell.c2.retry || wake_here_m)
        && g_level[k].u_cell.ready_a_now && g_level[k].u_cell.ready_b_now
        && int'(owed_after_m) > behind_m |=>
        queued_m[$past(
        g_level[k].u_cell.c2.chan
    )] || g_level[k].u_cell.pipe[0].valid && g_level[k].u_cell.pipe[0].chan == $past(
        g_level[k].u_cell.c2.chan
    ));

    // Send no retry to the compare for a channel that owes nothing, other than at the root
    // and for a channel whose inputs have both finished. The fill sweep visits every channel
    // once whatever its retries, so its items are left out.
    if (!ROOT) begin : g_no_stale
      logic [SRC_LAT:0] sweep_at;

      always_ff @(posedge clk) begin
        if (off) begin
          sweep_at <= '0;
        end else begin
          sweep_at <= {sweep_at[SRC_LAT-1:0], g_level[k].u_cell.u_admit.sweep_take};
        end
      end

      a_no_stale :
      assert property (@(posedge clk) disable iff (chk_off)
          g_level[k].u_cell.c2.valid && g_level[k].u_cell.c2.retry && !sweep_at[SRC_LAT] |->
          owed_m[g_level[k].u_cell.c2.chan] != '0 || fin_a_m && fin_b_m);
    end

    // Take a retry only for a channel marked queued, so no queue holds a stale copy
    a_retry_queued :
    assert property (@(posedge clk) disable iff (chk_off)
        g_level[k].u_cell.rq_take |-> queued_m[g_level[k].u_cell.rq_chan]);

    a_wake_queued :
    assert property (@(posedge clk) disable iff (chk_off)
        g_level[k].u_cell.wq_take |-> queued_m[g_level[k].u_cell.wq_chan]);

    a_wake :
    assert property (@(posedge clk) disable iff (chk_off)
        g_level[k].u_cell.wake_valid && !wake_here_m
        && int'(owed_m[g_level[k].u_cell.wake_chan]) > flight_m
        && (g_level[k].u_cell.wake_a_ok || exh_a_m[g_level[k].u_cell.wake_chan])
        && (g_level[k].u_cell.wake_b_ok || exh_b_m[g_level[k].u_cell.wake_chan])
        |=> queued_m[$past(
        g_level[k].u_cell.wake_chan
    )] || g_level[k].u_cell.pipe[0].valid && g_level[k].u_cell.pipe[0].chan == $past(
        g_level[k].u_cell.wake_chan
    ));

    // Serve in fixed time after the read
    a_serve_time :
    assert property (@(posedge clk) disable iff (chk_off) g_level[k].u_cell.serve |-> $past(
        g_level[k].u_cell.rd_valid, SRC_LAT + 1
    ));

    a_serve_push :
    assert property (@(posedge clk) disable iff (chk_off)
        g_level[k].u_cell.serve |=> g_level[k].u_cell.push_valid);

    // Defer no request below the boundary on a settled tree
    if (SHALLOW && !LEAF) begin : g_no_defer
      a_no_defer :
      assert property (@(posedge clk) disable iff (chk_off)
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
      logic eot_m[NIN];
      logic push_counts;

      assign fin_a_m = fin_m[in_a] && count_m[in_a] == '0;
      assign fin_b_m = fin_m[in_b] && count_m[in_b] == '0;
      assign pop_eot_m = eot_m[pop_in] && count_m[pop_in] == 4'd1;

      assign push_counts = !g_level[k].g_store.u_store.clearing;

      always_ff @(posedge clk) begin
        if (off) begin
          for (int unsigned i = 0; i < NIN; i++) begin
            count_m[i] <= '0;
            fin_m[i]   <= 1'b0;
            eot_m[i]   <= 1'b0;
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
          if (g_level[k].g_store.u_store.pop_valid) begin
            eot_m[pop_idx] <= eot_m[pop_idx] && count_m[pop_idx] != 4'd1;
          end
          if (g_level[k].g_store.u_store.push_store && push_counts
              && g_level[k].g_store.u_store.push_ent[0]) begin
            eot_m[push_idx] <= 1'b1;
          end
        end
      end

      // Store nothing behind a tile end, which the skipped requests rely on
      a_eot_last :
      assert property (@(posedge clk) disable iff (chk_off)
          g_level[k].g_store.u_store.push_store && push_counts |-> !eot_m[push_idx]
          || g_level[k].g_store.u_store.pop_valid && pop_idx == push_idx
          && count_m[pop_idx] == 4'd1);

      // Read back the live state of the decided channel
      a_store_live :
      assert property (@(posedge clk) disable iff (chk_off)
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
      assert property (@(posedge clk) disable iff (chk_off)
          g_level[k].g_store.u_store.push_store |->
          count_m[push_idx] < 4'(DEPTH)
          || g_level[k].g_store.u_store.pop_valid && pop_idx == push_idx);

      // Pop only a FIFO that holds entries
      a_no_underflow :
      assert property (@(posedge clk) disable iff (chk_off)
          g_level[k].g_store.u_store.pop_valid |->
          count_m[pop_idx] != '0);

      // Push nothing after a finished entry
      a_fin_tail :
      assert property (@(posedge clk) disable iff (chk_off)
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
      logic pop_a_m;
      logic pop_b_m;
      assign pop_a_m = g_level[k].u_cell.pop_valid && !pop_in[0];
      assign pop_b_m = g_level[k].u_cell.pop_valid && pop_in[0];
      assign can_go_a = count_m[defer_a] > 4'(pop_a_m)
          || fin_m[defer_a]
          || exh_a_m[g_level[k].u_cell.c2.chan]
          || pop_a_m && pop_eot_m
          || g_level[k].g_store.u_store.push_valid && push_idx == defer_a;
      assign can_go_b = count_m[defer_b] > 4'(pop_b_m)
          || fin_m[defer_b]
          || exh_b_m[g_level[k].u_cell.c2.chan]
          || pop_b_m && pop_eot_m
          || g_level[k].g_store.u_store.push_valid && push_idx == defer_b;

      a_requeue_ready :
      assert property (@(posedge clk) disable iff (chk_off)
          g_level[k].u_cell.requeue |->
          (can_go_a || !g_level[k].u_cell.need_a) && (can_go_b || !g_level[k].u_cell.need_b));

      // Tell apart a head that stays after the pop from one that goes with it
      a_store_more :
      assert property (@(posedge clk) disable iff (chk_off)
          g_level[k].u_cell.c2.valid |->
          g_level[k].g_store.u_store.q_a_more == (count_m[defer_a] > 4'd1)
          && g_level[k].g_store.u_store.q_b_more == (count_m[defer_b] > 4'd1));

      a_refill_visible :
      assert property (@(posedge clk) disable iff (chk_off)
          item_read |-> 4'(g_level[k].g_store.u_store.bank_count[0]) == item_count[0]
          && 4'(g_level[k].g_store.u_store.bank_count[1]) == item_count[1]);
    end else begin : g_leaf
      assign fin_a_m = leaf_last[in_a] && leaf_avail[in_a] == '0
          || 13'(in_a) >= g_level[k].g_leaf.u_src.num_runs;
      assign fin_b_m = leaf_last[in_b] && leaf_avail[in_b] == '0
          || 13'(in_b) >= g_level[k].g_leaf.u_src.num_runs;
      assign pop_eot_m = leaf_eot[pop_in] && leaf_avail[pop_in] == 4'd1;

      // Pop only visible keys, at the run's read position
      a_leaf_underflow :
      assert property (@(posedge clk) disable iff (chk_off)
          g_level[k].g_leaf.u_src.pop_valid |->
          leaf_avail[g_level[k].g_leaf.u_src.pop_idx] != '0);

      a_leaf_position :
      assert property (@(posedge clk) disable iff (chk_off)
          g_level[k].g_leaf.u_src.pop_valid |->
          g_level[k].g_leaf.u_src.pop_pos == leaf_pos[g_level[k].g_leaf.u_src.pop_idx]);

      // Read the live state for the channel that enters the decision next
      a_leaf_live_chan :
      assert property (@(posedge clk) disable iff (!rst_n)
          g_level[k].g_leaf.u_src.u_table.live_read_chan == g_level[k].g_leaf.u_src.q_next_chan);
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
    .out_pos   (push_ent[1][ibs_pkg::ENT_POS_LSB+:ibs_pkg::ENT_POS_W]),
    .out_fin   (out.fin),
    .out_bad   (out.bad),
    .evt       (evt)
);
