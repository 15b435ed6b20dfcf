// Staging forecast tree

module ibs_staging_forecast #(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned KEY_W  = ibs_pkg::KEY_W_DEF
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              flush,
    output logic              busy,
    input  logic              raise_valid,
    input  logic [LEVELS-1:0] raise_run,
    input  logic [ KEY_W-1:0] raise_key,
    input  logic              move_valid,
    input  logic [LEVELS-1:0] move_run,
    input  logic              dry_valid,
    input  logic [LEVELS-1:0] dry_run,
    input  logic              pick_credit,
    input  logic              pick_room,
    output logic              pick_valid,
    output logic [LEVELS-1:0] pick_run,
    output logic              pick_dry,
    output logic              err_valid,
    output logic [       7:0] err_code,
    output logic [LEVELS-1:0] err_run
);
  import ibs_pkg::*;

  localparam int unsigned RUNS = 2 ** LEVELS;
  localparam int unsigned GROUPS = 16;
  localparam int unsigned GROUP_LEVELS = LEVELS > 4 ? LEVELS - 4 : 0;
  localparam int unsigned PAIR_W = KEY_W + LEVELS;
  localparam int unsigned NODE_W = PAIR_W + 2;
  localparam int unsigned SLOT_W = KEY_W + 1;
  localparam int unsigned VALID_BIT = PAIR_W;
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

  function automatic row_t row_of(logic [RUNS-1:0] bits, run_t run);
    return bits[(32'(run)>>COL_W)*COLS+:COLS];
  endfunction

  function automatic logic [SLOT_ADDR_W-1:0] slot_addr(run_t run);
    if (GROUP_LEVELS > 0) begin
      return SLOT_ADDR_W'({run >> 5, 4'(run)});
    end
    return SLOT_ADDR_W'(run);
  endfunction

  logic kill;
  logic sweeping;
  logic [SLOT_ADDR_W-1:0] sweep_addr;
  logic [RUNS-1:0] waiting;
  logic [RUNS-1:0] dry;
  logic [RUNS-1:0] queued;
  logic [GROUPS-1:0][HOLD_W-1:0] hold;
  logic [GROUPS-1:0] held;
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

  logic min_valid;
  run_t min_run;
  logic min_dry;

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

  // Read the waiting, dry and queued rows of the pick and the move
  row_t w1_pick_row;
  row_t w1_pick_dry_row;
  logic w1_move_valid;
  logic w1_move_dry;
  run_t w1_move_run;
  row_t w1_move_row;
  row_t w1_move_queued_row;

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      w1_pick_valid <= 1'b0;
      w1_move_valid <= 1'b0;
    end else begin
      w1_pick_valid <= pick_q_valid;
      w1_move_valid <= move_q_valid;
    end
  end

  always_ff @(posedge clk) begin
    w1_pick_queue      <= pick_q_queue;
    w1_pick_run        <= pick_q_run;
    w1_pick_row        <= row_of(waiting, pick_q_run);
    w1_pick_dry_row    <= row_of(dry, pick_q_run);
    w1_move_dry        <= move_q_dry;
    w1_move_run        <= move_q_run;
    w1_move_row        <= row_of(waiting, move_q_run);
    w1_move_queued_row <= row_of(queued, move_q_run);
  end

  // Keep the bit writes of the previous cycle, which the registered rows miss
  logic last_set_valid;
  run_t last_set_run;
  logic last_pick_clear;
  run_t last_pick_run;
  logic last_move_clear;
  run_t last_move_run;
  logic last_dry_set;
  logic last_queue_set;
  logic last_queue_clear;
  run_t last_queue_run;

  function automatic logic forward(logic bit_in, run_t run, logic use_set);
    logic value = bit_in;
    if (use_set && last_set_valid && last_set_run == run) value = 1'b1;
    if (last_pick_clear && last_pick_run == run) value = 1'b0;
    if (last_move_clear && last_move_run == run) value = 1'b0;
    return value;
  endfunction

  function automatic logic forward_dry(logic bit_in, run_t run);
    logic value = bit_in;
    if (last_dry_set && last_move_run == run) value = 1'b1;
    if (last_pick_clear && last_pick_run == run) value = 1'b0;
    if (last_move_clear && last_move_run == run) value = 1'b0;
    return value;
  endfunction

  function automatic logic forward_queued(logic bit_in, run_t run);
    logic value = bit_in;
    if (last_queue_clear && last_queue_run == run) value = 1'b0;
    if (last_queue_set && last_move_run == run) value = 1'b1;
    return value;
  endfunction

  // Test and clear the waiting bits. A take-off move wins over a pick of its run, a pick over a
  // dry mark, and a queue head is served only while its run is still waiting and dry.
  logic pick_bit;
  logic pick_dry_bit;
  logic move_bit;
  logic queued_bit;
  logic same_run;
  logic pick_take;
  logic pick_drop;
  logic pick_fault;
  logic move_take;
  logic move_miss;
  logic dry_take;
  logic queue_push;
  logic queue_refill;

  assign pick_bit = forward(w1_pick_row[w1_pick_run[COL_W-1:0]], w1_pick_run, 1'b1);
  assign pick_dry_bit = forward_dry(w1_pick_dry_row[w1_pick_run[COL_W-1:0]], w1_pick_run);
  assign move_bit = forward(w1_move_row[w1_move_run[COL_W-1:0]], w1_move_run, 1'b1);
  assign queued_bit = forward_queued(w1_move_queued_row[w1_move_run[COL_W-1:0]], w1_move_run);
  assign same_run = w1_move_valid && w1_pick_valid && w1_move_run == w1_pick_run;
  assign move_take = w1_move_valid && !w1_move_dry && move_bit;
  assign move_miss = w1_move_valid && !w1_move_dry && !move_bit;
  assign pick_take = w1_pick_valid && pick_bit && !(same_run && !w1_move_dry) &&
      (!w1_pick_queue || pick_dry_bit);
  assign pick_drop = w1_pick_valid && !pick_take;
  assign pick_fault = w1_pick_valid && !w1_pick_queue && !pick_bit && !(same_run && !w1_move_dry);
  assign dry_take = w1_move_valid && w1_move_dry && move_bit && !(same_run && pick_take);
  assign queue_refill = same_run && w1_pick_queue;
  assign queue_push = dry_take && (!queued_bit || queue_refill);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      waiting <= '0;
      dry <= '0;
      queued <= '0;
    end else begin
      if (raise_q_valid) begin
        waiting[raise_q_run] <= 1'b1;
      end
      if (dry_take) begin
        dry[w1_move_run] <= 1'b1;
      end
      if (pick_take) begin
        waiting[w1_pick_run] <= 1'b0;
        dry[w1_pick_run] <= 1'b0;
      end
      if (move_take) begin
        waiting[w1_move_run] <= 1'b0;
        dry[w1_move_run] <= 1'b0;
      end
      if (w1_pick_valid && w1_pick_queue) begin
        queued[w1_pick_run] <= 1'b0;
      end
      if (queue_push) begin
        queued[w1_move_run] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      last_set_valid   <= 1'b0;
      last_pick_clear  <= 1'b0;
      last_move_clear  <= 1'b0;
      last_dry_set     <= 1'b0;
      last_queue_set   <= 1'b0;
      last_queue_clear <= 1'b0;
    end else begin
      last_set_valid   <= raise_q_valid;
      last_pick_clear  <= pick_take;
      last_move_clear  <= move_take;
      last_dry_set     <= dry_take;
      last_queue_set   <= queue_push;
      last_queue_clear <= w1_pick_valid && w1_pick_queue;
    end
  end

  always_ff @(posedge clk) begin
    last_set_run   <= raise_q_run;
    last_pick_run  <= w1_pick_run;
    last_move_run  <= w1_move_run;
    last_queue_run <= w1_pick_run;
  end

  // Register the pick
  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      pick_valid <= 1'b0;
    end else begin
      pick_valid <= pick_take;
    end
  end

  always_ff @(posedge clk) begin
    pick_run <= w1_pick_run;
    pick_dry <= pick_dry_bit;
  end

  // Queue dry runs in the order they ran dry, one entry per run, so the queue never overflows
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_full;
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off PINCONNECTEMPTY */
  ibs_ram_fifo #(
      .WIDTH(LEVELS),
      .DEPTH(RUNS)
  ) u_dry_queue (
      .clk    (clk),
      .rst_n  (queue_rst_n),
      .push   (queue_push),
      .wdata  (w1_move_run),
      .pop    (queue_pop),
      .rdata  (queue_head),
      .full   (queue_full),
      .empty  (queue_empty),
      .drained()
  );
  /* verilator lint_on PINCONNECTEMPTY */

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

  logic entry_q_valid;
  run_t entry_q_run;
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

  // Read the waiting row of the slot pair
  logic e_valid;
  run_t e_run;
  logic e_release;
  row_t e_row;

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
    e_row     <= row_of(waiting, entry_q_run);
  end

  // Write slot words on a raise and read them for the replay
  logic [SLOT_W-1:0] raise_word;

  assign raise_word = {^raise_key, raise_key};

  logic root_write;
  run_t root_run;
  logic root_release;
  logic [NODE_W-1:0] root_word;
  logic slot_err;
  run_t slot_err_run;
  logic [GROUP_LEVELS:0] level_err;
  run_t level_err_run[GROUP_LEVELS+1];

  assign level_err[0] = 1'b0;
  assign level_err_run[0] = '0;

  if (GROUP_LEVELS > 0) begin : g_pair
    logic [1:0][SLOT_W-1:0] slot_rdata;
    logic [1:0] slot_valid;
    logic [1:0][NODE_W-1:0] slot_node;
    logic [1:0] slot_bad;
    run_t slot_run[2];
    logic [GROUP_LEVELS:1] lv_valid;
    run_t lv_run[GROUP_LEVELS+1];
    logic [GROUP_LEVELS:1] lv_release;
    logic [NODE_W-1:0] lv_own[GROUP_LEVELS+1];
    // The root level has no node RAM, so its sibling output stays unused
    /* verilator lint_off UNUSEDSIGNAL */
    logic [NODE_W-1:0] lv_sibling[GROUP_LEVELS+1];
    /* verilator lint_on UNUSEDSIGNAL */

    for (genvar b = 0; b < 2; b++) begin : g_bank
      logic bank_we;
      logic bank_re;
      logic [SLOT_ADDR_W-1:0] bank_waddr;
      logic [SLOT_W-1:0] bank_wdata;
      logic [SLOT_ADDR_W-1:0] bank_raddr;

      // Every bank registers its own ports, so that no flop drives the pins of both banks. The
      // keep attribute stops synthesis from merging the copies.
      (* keep *)
      always_ff @(posedge clk) begin
        if (!rst_n || kill) begin
          bank_we <= 1'b0;
          bank_re <= 1'b0;
        end else begin
          bank_we <= raise_take && raise_run[4] == 1'(b);
          bank_re <= entry_valid;
        end
      end

      (* keep *)
      always_ff @(posedge clk) begin
        bank_waddr <= slot_addr(raise_run);
        bank_wdata <= raise_word;
        bank_raddr <= slot_addr(entry_run);
      end

      ibs_ram_1r1w #(
          .WIDTH(SLOT_W),
          .DEPTH(SLOT_DEPTH)
      ) u_ram (
          .clk  (clk),
          .we   (bank_we),
          .waddr(bank_waddr),
          .wdata(bank_wdata),
          .re   (bank_re),
          .raddr(bank_raddr),
          .rdata(slot_rdata[b])
      );

      // A raise that sets its waiting bit in the read cycle is not forwarded, because its key is
      // not in the read word yet. Its own replay reads next and covers it.
      assign slot_run[b] = (e_run & ~run_t'(16)) | run_t'(b * 16);
      assign slot_valid[b] = forward(e_row[slot_run[b][COL_W-1:0]], slot_run[b], 1'b0);
      assign slot_node[b] = {
        ^{slot_valid[b], slot_rdata[b][KEY_W-1:0], slot_run[b]},
        slot_valid[b],
        slot_rdata[b][KEY_W-1:0],
        slot_run[b]
      };
      assign slot_bad[b] = e_valid && slot_valid[b] && ^slot_rdata[b];
    end

    always_ff @(posedge clk) begin
      if (!rst_n || kill) begin
        slot_err <= 1'b0;
      end else begin
        slot_err <= |slot_bad;
      end
    end

    always_ff @(posedge clk) begin
      slot_err_run <= slot_bad[0] ? slot_run[0] : slot_run[1];
    end

    // Replay one level per two stages up to the group root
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
    logic [SLOT_W-1:0] slot_rdata;
    logic slot_valid;
    logic slot_bad;

    logic bank_we;
    logic bank_re;
    logic [SLOT_ADDR_W-1:0] bank_waddr;
    logic [SLOT_W-1:0] bank_wdata;
    logic [SLOT_ADDR_W-1:0] bank_raddr;

    always_ff @(posedge clk) begin
      if (!rst_n || kill) begin
        bank_we <= 1'b0;
        bank_re <= 1'b0;
      end else begin
        bank_we <= raise_take;
        bank_re <= entry_valid;
      end
    end

    always_ff @(posedge clk) begin
      bank_waddr <= slot_addr(raise_run);
      bank_wdata <= raise_word;
      bank_raddr <= slot_addr(entry_run);
    end

    ibs_ram_1r1w #(
        .WIDTH(SLOT_W),
        .DEPTH(SLOT_DEPTH)
    ) u_ram (
        .clk  (clk),
        .we   (bank_we),
        .waddr(bank_waddr),
        .wdata(bank_wdata),
        .re   (bank_re),
        .raddr(bank_raddr),
        .rdata(slot_rdata)
    );

    assign slot_valid = forward(e_row[e_run[COL_W-1:0]], e_run, 1'b0);
    assign slot_bad   = e_valid && slot_valid && ^slot_rdata;

    always_ff @(posedge clk) begin
      if (!rst_n || kill) begin
        slot_err <= 1'b0;
      end else begin
        slot_err <= slot_bad;
      end
    end

    always_ff @(posedge clk) begin
      slot_err_run <= e_run;
    end

    assign root_write = e_valid;
    assign root_run = e_run;
    assign root_release = e_release;
    assign root_word = {1'b0, slot_valid, slot_rdata[KEY_W-1:0], e_run};
  end

  // Hold the group roots
  logic [GROUPS-1:0] root_valid;
  logic [GROUPS-1:0][PAIR_W-1:0] root_pair;
  logic [GROUPS-1:0] second_dry;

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

  ibs_staging_forecast_min #(
      .LEVELS(LEVELS),
      .KEY_W (KEY_W)
  ) u_min (
      .clk       (clk),
      .rst_n     (rst_n),
      .kill      (kill),
      .root_valid(root_valid),
      .root_pair (root_pair),
      .held      (held),
      .second_dry(second_dry),
      .min_valid (min_valid),
      .min_run   (min_run),
      .min_dry   (min_dry)
  );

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
