// Forecast tree ahead of the group-root minimum

module ibs_staging_forecast_core #(
    parameter  int unsigned LEVELS = 12,
    parameter  int unsigned KEY_W  = ibs_pkg::KEY_W_DEF,
    localparam int unsigned GROUPS = 16,
    localparam int unsigned PAIR_W = KEY_W + LEVELS
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          flush,
    output logic                          busy,
    input  logic                          raise_valid,
    input  logic [LEVELS-1:0]             raise_run,
    input  logic [ KEY_W-1:0]             raise_key,
    input  logic                          move_valid,
    input  logic [LEVELS-1:0]             move_run,
    input  logic                          dry_valid,
    input  logic [LEVELS-1:0]             dry_run,
    input  logic                          pick_credit,
    input  logic                          pick_room,
    output logic                          pick_valid,
    output logic [LEVELS-1:0]             pick_run,
    output logic                          pick_dry,
    output logic                          err_valid,
    output logic [       7:0]             err_code,
    output logic [LEVELS-1:0]             err_run,
    output logic [GROUPS-1:0]             root_valid,
    output logic [GROUPS-1:0][PAIR_W-1:0] root_pair,
    output logic [GROUPS-1:0]             held,
    output logic [GROUPS-1:0]             second_dry,
    input  logic                          min_valid,
    input  logic [LEVELS-1:0]             min_run,
    input  logic                          min_dry
);
  import ibs_pkg::*;

  localparam int unsigned RUNS = 2 ** LEVELS;
  localparam int unsigned GROUP_LEVELS = LEVELS > 4 ? LEVELS - 4 : 0;
  localparam int unsigned NODE_W = PAIR_W + 2;
  localparam int unsigned VALID_BIT = PAIR_W;
  localparam int unsigned BANKS = GROUP_LEVELS > 0 ? 2 : 1;
  localparam int unsigned SLOT_DEPTH = GROUP_LEVELS > 0 ? 16 * 2 ** (GROUP_LEVELS - 1) : 16;
  localparam int unsigned SLOT_ADDR_W = $clog2(SLOT_DEPTH);
  // Only node RAMs need the sweep, and the first of them is the largest
  localparam int unsigned SWEEP_LAST = GROUP_LEVELS > 1 ? SLOT_DEPTH - 1 : 0;
  localparam int unsigned COL_W = LEVELS < 6 ? LEVELS : 6;
  localparam int unsigned COLS = 2 ** COL_W;
  localparam int unsigned HOLD_W = LEVELS + 2;
  localparam int unsigned PICK_QUEUE = 16;
  localparam int unsigned MOVE_QUEUE = RUNS;
  localparam int unsigned DRY_GROUP_RUNS = RUNS >= 32 ? RUNS / 16 : 2;
  localparam int unsigned DRY_INDEX_W = $clog2(DRY_GROUP_RUNS);
  localparam int unsigned DRY_LOW_W = DRY_INDEX_W / 2 > 0 ? DRY_INDEX_W / 2 : 1;
  localparam int unsigned DRY_ROW_BITS = 2 ** DRY_LOW_W;
  localparam int unsigned DRY_ROWS = (DRY_GROUP_RUNS + DRY_ROW_BITS - 1) / DRY_ROW_BITS;

  typedef logic [LEVELS-1:0] run_t;
  typedef logic [COLS-1:0] row_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [3:0] group_of(run_t run);
    return 4'(run);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic kill;
  logic sweeping;
  logic [SLOT_ADDR_W-1:0] sweep_addr;
  logic [GROUPS-1:0][HOLD_W-1:0] hold;
  logic queue_rst_n;

  assign kill = flush;
  assign busy = sweeping;

  // Sweep the node RAMs after reset and flush
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      sweeping   <= 1'b1;
      sweep_addr <= '0;
    end else if (sweeping) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (sweep_addr == SLOT_ADDR_W'(SWEEP_LAST)) begin
        sweeping <= 1'b0;
      end
    end
  end

  // Register the raise, move and dry inputs
  logic raise_take;
  logic raise_q_valid;
  run_t raise_q_run;
  logic move_q_valid;
  logic move_q_dry;
  run_t move_q_run;

  assign raise_take = raise_valid && !flush;

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      raise_q_valid <= 1'b0;
      move_q_valid  <= 1'b0;
    end else begin
      raise_q_valid <= raise_take;
      move_q_valid  <= move_valid || dry_valid;
    end
  end

  always_ff @(posedge clk) begin
    raise_q_run <= raise_run;
    move_q_dry  <= dry_valid;
    move_q_run  <= dry_valid ? dry_run : move_run;
  end

  // Issue a pick, the minimum while admission has room or its run is dry, else the dry queue head.
  // The dry bit can be a few cycles old. A bit not yet set only sends the minimum through
  // admission, and a run whose bit was cleared by a pick has its group passed over.
  //
  // A queue head can be stale, so its group is passed over only once the test stage takes it.
  // Until then no other pick of that group issues, which keeps one clear per group in flight.
  logic tree_issue;
  logic queue_issue;
  logic pick_issue;
  run_t issue_run;
  logic queue_pop;
  logic queue_empty;
  run_t queue_head;
  logic pick_q_valid;
  logic pick_q_queue;
  run_t pick_q_run;
  logic w1_pick_valid;
  logic w1_pick_queue;
  run_t w1_pick_run;

  function automatic logic queue_near(run_t run);
    return (pick_q_valid && pick_q_queue && group_of(pick_q_run) == group_of(run)) ||
        (w1_pick_valid && w1_pick_queue && group_of(w1_pick_run) == group_of(run));
  endfunction

  assign tree_issue = pick_credit && !sweeping && !flush && min_valid &&
      !held[group_of(min_run)] && !queue_near(min_run) && (pick_room || min_dry);
  assign queue_issue = pick_credit && !sweeping && !flush && !tree_issue && !queue_empty &&
      !held[group_of(queue_head)] && !queue_near(queue_head);
  assign pick_issue = tree_issue || queue_issue;
  assign issue_run = tree_issue ? min_run : queue_head;
  assign queue_pop = queue_issue;

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      pick_q_valid <= 1'b0;
    end else begin
      pick_q_valid <= pick_issue;
    end
  end

  always_ff @(posedge clk) begin
    pick_q_run   <= issue_run;
    pick_q_queue <= queue_issue;
  end

  // Test and clear the waiting bits of picks and moves. Only the bound checker and the benches
  // read these signals here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RUNS-1:0] waiting;
  logic [RUNS-1:0] queued;
  logic dry_take;
  logic queue_push;
  logic queue_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RUNS-1:0] dry;
  logic pick_take;
  logic pick_drop;
  logic pick_fault;
  logic move_take;
  logic move_miss;
  run_t w1_move_run;
  row_t e_row;
  logic last_pick_clear;
  run_t last_pick_run;
  logic last_move_clear;
  run_t last_move_run;
  logic entry_q_valid;
  run_t entry_q_run;

  ibs_staging_forecast_take #(
      .LEVELS(LEVELS)
  ) u_take (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .raise_valid    (raise_q_valid),
      .raise_run      (raise_q_run),
      .pick_in_valid  (pick_q_valid),
      .pick_in_queue  (pick_q_queue),
      .pick_in_run    (pick_q_run),
      .move_in_valid  (move_q_valid),
      .move_in_dry    (move_q_dry),
      .move_in_run    (move_q_run),
      .queue_pop      (queue_pop),
      .replay_run     (entry_q_run),
      .replay_row     (e_row),
      .waiting        (waiting),
      .dry            (dry),
      .queued         (queued),
      .w1_pick_valid  (w1_pick_valid),
      .w1_pick_queue  (w1_pick_queue),
      .w1_pick_run    (w1_pick_run),
      .w1_move_run    (w1_move_run),
      .pick_take      (pick_take),
      .pick_drop      (pick_drop),
      .pick_fault     (pick_fault),
      .move_take      (move_take),
      .move_miss      (move_miss),
      .dry_take       (dry_take),
      .queue_push     (queue_push),
      .queue_full     (queue_full),
      .queue_empty    (queue_empty),
      .queue_head     (queue_head),
      .last_pick_clear(last_pick_clear),
      .last_pick_run  (last_pick_run),
      .last_move_clear(last_move_clear),
      .last_move_run  (last_move_run),
      .pick_valid     (pick_valid),
      .pick_run       (pick_run),
      .pick_dry       (pick_dry)
  );

  // Queue the clears for the replay
  logic pick_pop;
  logic pick_empty;
  run_t pick_head;
  logic move_pop;
  logic move_empty;
  run_t move_head;

  // Queue levels for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic pick_full;
  logic [$clog2(PICK_QUEUE+1)-1:0] pick_count;
  logic move_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign queue_rst_n = rst_n && !flush;

  ibs_fifo #(
      .WIDTH(LEVELS),
      .DEPTH(PICK_QUEUE)
  ) u_pick_queue (
      .clk  (clk),
      .rst_n(queue_rst_n),
      .push (pick_take),
      .wdata(w1_pick_run),
      .pop  (pick_pop),
      .rdata(pick_head),
      .full (pick_full),
      .empty(pick_empty),
      .count(pick_count)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  ibs_ram_fifo #(
      .WIDTH(LEVELS),
      .DEPTH(MOVE_QUEUE)
  ) u_move_queue (
      .clk    (clk),
      .rst_n  (queue_rst_n),
      .push   (move_take),
      .wdata  (w1_move_run),
      .pop    (move_pop),
      .rdata  (move_head),
      .full   (move_full),
      .empty  (move_empty),
      .drained()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Enter a replay, a raise first, then picked and moved runs
  logic entry_valid;
  run_t entry_run;
  logic entry_release;

  assign pick_pop = !flush && !raise_q_valid && !pick_empty;
  assign move_pop = !flush && !raise_q_valid && pick_empty && !move_empty;
  assign entry_valid = !flush && (raise_q_valid || !pick_empty || !move_empty);
  assign entry_run = raise_q_valid ? raise_q_run : (!pick_empty ? pick_head : move_head);
  assign entry_release = !raise_q_valid;

  logic entry_q_release;

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      entry_q_valid <= 1'b0;
    end else begin
      entry_q_valid <= entry_valid;
    end
  end

  always_ff @(posedge clk) begin
    entry_q_run     <= entry_run;
    entry_q_release <= entry_release;
  end

  // Read the slot pair
  logic e_valid;
  run_t e_run;
  logic e_release;

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      e_valid <= 1'b0;
    end else begin
      e_valid <= entry_q_valid;
    end
  end

  always_ff @(posedge clk) begin
    e_run     <= entry_q_run;
    e_release <= entry_q_release;
  end

  logic [BANKS-1:0][NODE_W-1:0] slot_node;
  logic slot_err;
  run_t slot_err_run;

  ibs_staging_forecast_slots #(
      .LEVELS(LEVELS),
      .KEY_W (KEY_W),
      .BANKS (BANKS)
  ) u_slots (
      .clk            (clk),
      .rst_n          (rst_n),
      .kill           (kill),
      .raise_take     (raise_take),
      .raise_run      (raise_run),
      .raise_key      (raise_key),
      .entry_valid    (entry_valid),
      .entry_run      (entry_run),
      .e_valid        (e_valid),
      .e_run          (e_run),
      .e_row          (e_row),
      .last_pick_clear(last_pick_clear),
      .last_pick_run  (last_pick_run),
      .last_move_clear(last_move_clear),
      .last_move_run  (last_move_run),
      .slot_node      (slot_node),
      .slot_err       (slot_err),
      .slot_err_run   (slot_err_run)
  );

  // Replay one level per two stages up to the group root
  logic root_write;
  run_t root_run;
  logic root_release;
  logic [NODE_W-1:0] root_word;
  logic [GROUP_LEVELS:0] level_err;
  run_t level_err_run[GROUP_LEVELS+1];

  assign level_err[0] = 1'b0;
  assign level_err_run[0] = '0;

  if (GROUP_LEVELS > 0) begin : g_pair
    logic [GROUP_LEVELS:1] lv_valid;
    run_t lv_run[GROUP_LEVELS+1];
    logic [GROUP_LEVELS:1] lv_release;
    logic [NODE_W-1:0] lv_own[GROUP_LEVELS+1];
    // The root level has no node RAM, so its sibling output stays unused
    /* verilator lint_off UNUSEDSIGNAL */
    logic [NODE_W-1:0] lv_sibling[GROUP_LEVELS+1];
    /* verilator lint_on UNUSEDSIGNAL */

    for (genvar j = 1; j <= GROUP_LEVELS; j++) begin : g_level
      logic in_valid;
      run_t in_run;
      logic in_release;
      logic [NODE_W-1:0] in_own;
      logic [NODE_W-1:0] in_sibling;

      if (j == 1) begin : g_first
        assign in_valid = e_valid;
        assign in_run = e_run;
        assign in_release = e_release;
        assign in_own = slot_node[e_run[4]];
        assign in_sibling = slot_node[!e_run[4]];
      end else begin : g_upper
        assign in_valid = lv_valid[j-1];
        assign in_run = lv_run[j-1];
        assign in_release = lv_release[j-1];
        assign in_own = lv_own[j-1];
        assign in_sibling = lv_sibling[j-1];
      end

      ibs_staging_forecast_level #(
          .LEVELS      (LEVELS),
          .KEY_W       (KEY_W),
          .GROUP_LEVELS(GROUP_LEVELS),
          .LEVEL       (j),
          .CHECK_IN    (j > 1)
      ) u_level (
          .clk        (clk),
          .rst_n      (rst_n),
          .kill       (kill),
          .sweep      (sweeping),
          .sweep_addr (sweep_addr[$clog2(16*2**(GROUP_LEVELS-j))-1:0]),
          .in_valid   (in_valid),
          .in_run     (in_run),
          .in_release (in_release),
          .in_own     (in_own),
          .in_sibling (in_sibling),
          .out_valid  (lv_valid[j]),
          .out_run    (lv_run[j]),
          .out_release(lv_release[j]),
          .out_own    (lv_own[j]),
          .out_sibling(lv_sibling[j]),
          .err_valid  (level_err[j]),
          .err_run    (level_err_run[j])
      );
    end

    assign lv_run[0] = '0;
    assign lv_own[0] = '0;
    assign lv_sibling[0] = '0;
    assign root_write = lv_valid[GROUP_LEVELS];
    assign root_run = lv_run[GROUP_LEVELS];
    assign root_release = lv_release[GROUP_LEVELS];
    assign root_word = lv_own[GROUP_LEVELS];
  end else begin : g_single
    assign root_write = e_valid;
    assign root_run = e_run;
    assign root_release = e_release;
    assign root_word = slot_node[0];
  end

  // Hold the group roots
  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      root_valid <= '0;
    end else if (root_write) begin
      root_valid[group_of(root_run)] <= root_word[VALID_BIT];
    end
  end

  always_ff @(posedge clk) begin
    if (root_write) begin
      root_pair[group_of(root_run)] <= root_word[PAIR_W-1:0];
    end
  end

  // Look up the dry bit of every group root in two stages, beside the minimum's compare. A group
  // holds only the runs of its own index mod 16, so each lookup covers RUNS / 16 bits.
  for (genvar g = 0; g < GROUPS; g++) begin : g_root_dry
    logic [DRY_ROWS*DRY_ROW_BITS-1:0] group_bits;
    logic [DRY_INDEX_W-1:0] index;
    logic [DRY_ROW_BITS-1:0] row_q;
    logic [DRY_LOW_W-1:0] low_q;

    always_comb begin
      group_bits = '0;
      for (int unsigned k = 0; k < DRY_ROWS * DRY_ROW_BITS; k++) begin
        if (16 * k + g < RUNS) begin
          group_bits[k] = dry[16*k+g];
        end
      end
    end

    assign index = DRY_INDEX_W'(32'(root_pair[g][LEVELS-1:0]) >> 4);

    always_ff @(posedge clk) begin
      row_q <= group_bits[32'(index>>DRY_LOW_W)*DRY_ROW_BITS+:DRY_ROW_BITS];
      low_q <= DRY_LOW_W'(index);
      second_dry[g] <= row_q[low_q];
    end
  end

  // A clear releases its group once the minimum has taken the new root
  logic [1:0] release_valid;
  logic [1:0][3:0] release_group;

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      release_valid <= '0;
    end else begin
      release_valid <= {release_valid[0], root_write && root_release};
    end
  end

  always_ff @(posedge clk) begin
    release_group <= {release_group[0], group_of(root_run)};
  end

  // Count the clears that pass each group over
  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      hold <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        hold[g] <= hold[g] + HOLD_W'(tree_issue && group_of(min_run) == 4'(g)) +
            HOLD_W'(pick_take && w1_pick_queue && group_of(w1_pick_run) == 4'(g)) +
            HOLD_W'(move_valid && group_of(move_run) == 4'(g)) -
            HOLD_W'(pick_drop && !w1_pick_queue && group_of(w1_pick_run) == 4'(g)) -
            HOLD_W'(move_miss && group_of(w1_move_run) == 4'(g)) -
            HOLD_W'(release_valid[1] && release_group[1] == 4'(g));
      end
    end
  end

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      held[g] = hold[g] != '0;
    end
  end

  // Report the first error until the next flush
  logic err_seen;
  logic parity_err;
  run_t parity_run;

  always_comb begin
    parity_err = slot_err;
    parity_run = slot_err_run;
    for (int j = GROUP_LEVELS; j >= 1; j--) begin
      if (level_err[j]) begin
        parity_err = 1'b1;
        parity_run = level_err_run[j];
      end
    end
    if (slot_err) begin
      parity_run = slot_err_run;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      err_seen  <= 1'b0;
      err_valid <= 1'b0;
    end else begin
      err_valid <= !err_seen && (parity_err || pick_fault);
      if (parity_err || pick_fault) begin
        err_seen <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    err_code <= parity_err ? ERR_FCST_PARITY : ERR_FCST_PICK;
    err_run  <= parity_err ? parity_run : w1_pick_run;
  end

endmodule
