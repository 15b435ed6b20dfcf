// Forecast tree testbench

module tb_forecast #(
    parameter int unsigned LEVELS = 8
);
  import ibs_pkg::*;

  localparam int unsigned KEY_W = KEY_W_DEF;
  localparam int unsigned RUNS = 2 ** LEVELS;
  localparam int unsigned GROUP_LEVELS = LEVELS > 4 ? LEVELS - 4 : 0;
  localparam int unsigned WATCHDOG = 2_000_000;
  localparam int unsigned MOVE_LAT = 3;
  localparam int unsigned PICK_LAT = 3;
  // Longest time from a change to the minimum seeing it, with margin
  localparam int unsigned QUIET = 2 * GROUP_LEVELS + 24;
  localparam real RATE_FLOOR = 0.25;
  localparam int unsigned RATE_FLOOR_GROUPS = 8;

  typedef logic [KEY_W-1:0] key_t;
  typedef enum int {
    KEYS_EQUAL,
    KEYS_FEW,
    KEYS_SPREAD
  } key_mode_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  logic busy;
  logic raise_valid = 1'b0;
  logic [LEVELS-1:0] raise_run = '0;
  key_t raise_key = '0;
  logic move_valid = 1'b0;
  logic [LEVELS-1:0] move_run = '0;
  logic dry_valid = 1'b0;
  logic [LEVELS-1:0] dry_run = '0;
  logic pick_enable = 1'b0;
  logic pick_room = 1'b1;
  logic pick_valid;
  logic [LEVELS-1:0] pick_run;
  logic pick_dry;
  logic err_valid;
  logic [7:0] err_code;
  logic [LEVELS-1:0] err_run;

  ibs_staging_forecast #(
      .LEVELS(LEVELS),
      .KEY_W (KEY_W)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .busy          (busy),
      .raise_valid   (raise_valid),
      .raise_run     (raise_run),
      .raise_key     (raise_key),
      .move_valid    (move_valid),
      .move_run      (move_run),
      .dry_valid     (dry_valid),
      .dry_run       (dry_run),
      .pick_credit   (pick_enable),
      .pick_room     (pick_room),
      .pick_valid    (pick_valid),
      .pick_run      (pick_run),
      .pick_dry      (pick_dry),
      .err_valid     (err_valid),
      .err_code      (err_code),
      .err_run       (err_run)
  );

  always #5 clk = ~clk;

  // Register the test-stage outcome of take-off moves and dry marks, which have no port of
  // their own, so that it lines up with the picks
  logic move_hit_valid;
  logic [LEVELS-1:0] move_hit_run;
  logic dry_hit_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      move_hit_valid <= 1'b0;
      dry_hit_valid  <= 1'b0;
    end else begin
      move_hit_valid <= u_dut.u_core.move_take;
      dry_hit_valid  <= u_dut.u_core.dry_take;
    end
  end

  always_ff @(posedge clk) begin
    move_hit_run <= u_dut.u_core.w1_move_run;
  end

  int unsigned edges = 0;
  int unsigned errors = 0;
  bit expect_errors = 1'b0;

  // Reference model of the waiting runs
  bit waiting_model[RUNS];
  bit dry_model[RUNS];
  key_t key_model[RUNS];
  int unsigned waiting_count = 0;
  int unsigned raised_total = 0;
  int unsigned picked_total = 0;
  int unsigned moved_total = 0;
  int unsigned dry_total = 0;
  int unsigned dry_picked_total = 0;
  int unsigned dry_order[$];
  bit check_dry_order = 1'b0;
  bit room_pipe[8];
  int unsigned order_checked = 0;
  int unsigned last_move_edge[RUNS];

  // Moves and order expectations in flight, by sampling edge
  bit move_seen[8];
  bit move_seen_dry[8];
  int unsigned move_seen_run[8];
  bit order_due[8];
  bit order_any[8];
  int unsigned order_run[8];

  // Activity for the quiet rule
  int unsigned last_change_edge = 0;
  int unsigned last_enable_edge = 0;

  // Error reports
  bit err_seen = 1'b0;
  logic [7:0] err_seen_code;
  int unsigned err_seen_run;

  function automatic void error(string what);
    $display("ERROR edge %0d: %s", edges, what);
    errors++;
  endfunction

  function automatic bit pair_below(key_t key_a, int unsigned run_a, key_t key_b,
                                    int unsigned run_b);
    return key_a < key_b || (key_a == key_b && run_a < run_b);
  endfunction

  function automatic bit model_min(output int unsigned run);
    bit any = 1'b0;
    run = 0;
    for (int unsigned r = 0; r < RUNS; r++) begin
      if (waiting_model[r] && (!any || pair_below(key_model[r], r, key_model[run], run))) begin
        any = 1'b1;
        run = r;
      end
    end
    return any;
  endfunction

  function automatic void model_clear();
    for (int unsigned r = 0; r < RUNS; r++) begin
      waiting_model[r]  = 1'b0;
      dry_model[r]      = 1'b0;
      last_move_edge[r] = 0;
    end
    for (int unsigned k = 0; k < 8; k++) begin
      move_seen[k] = 1'b0;
      order_due[k] = 1'b0;
      room_pipe[k] = 1'b1;
    end
    dry_order.delete();
    waiting_count = 0;
  endfunction

  // Check outputs and keep the model, once per clock edge
  always @(posedge clk) begin
    int unsigned slot;
    int unsigned expected;
    edges++;
    if (edges > WATCHDOG) begin
      $display("FAIL tb_forecast: watchdog after %0d edges", edges);
      $fatal(1, "tb_forecast hung");
    end

    if (rst_n && !flush) begin
      // Picks of the previous edge
      if (pick_valid) begin
        if (!waiting_model[pick_run]) begin
          error($sformatf("run %0d picked while not waiting", pick_run));
        end else begin
          waiting_model[pick_run] = 1'b0;
          waiting_count--;
        end
        if (pick_dry != dry_model[pick_run]) begin
          error($sformatf("pick of run %0d flagged dry %0d, model %0d", pick_run, pick_dry,
                          dry_model[pick_run]));
        end
        if (!room_pipe[(edges-PICK_LAT)%8] && !dry_model[pick_run]) begin
          error($sformatf("run %0d picked without room and not dry", pick_run));
        end
        if (check_dry_order) begin
          if (dry_order.size() == 0 || dry_order[0] != pick_run) begin
            error($sformatf("fallback picked run %0d, oldest dry run is %0d", pick_run,
                            dry_order.size() == 0 ? -1 : int'(dry_order[0])));
          end
        end
        for (int k = 0; k < dry_order.size(); k++) begin
          if (dry_order[k] == pick_run) begin
            dry_order.delete(k);
            break;
          end
        end
        dry_picked_total += dry_model[pick_run];
        dry_model[pick_run] = 1'b0;
        picked_total++;
        last_change_edge = edges;
      end

      // Move and dry mark hits of the previous edge
      slot = (edges - MOVE_LAT) % 8;
      if (dry_hit_valid) begin
        if (!move_seen[slot] || !move_seen_dry[slot] || move_seen_run[slot] != move_hit_run) begin
          error($sformatf("dry hit for run %0d without its mark", move_hit_run));
        end else if (!waiting_model[move_hit_run]) begin
          error($sformatf("dry hit for run %0d, which was not waiting", move_hit_run));
        end else begin
          dry_model[move_hit_run] = 1'b1;
          dry_order.push_back(move_hit_run);
        end
        dry_total++;
        last_change_edge = edges;
      end else if (move_seen[slot] && move_seen_dry[slot] && waiting_model[move_seen_run[slot]]) begin
        error($sformatf("dry mark of waiting run %0d missed", move_seen_run[slot]));
      end
      if (move_seen[slot] && move_seen_dry[slot]) begin
        move_seen[slot] = 1'b0;
      end
      if (move_hit_valid) begin
        if (!move_seen[slot] || move_seen_run[slot] != move_hit_run) begin
          error($sformatf(
                "hit for run %0d without its move %0d edges before", move_hit_run, MOVE_LAT));
        end else if (!waiting_model[move_hit_run]) begin
          error($sformatf("hit for run %0d, which was not waiting", move_hit_run));
        end else begin
          waiting_model[move_hit_run] = 1'b0;
          dry_model[move_hit_run] = 1'b0;
          waiting_count--;
        end
        moved_total++;
        last_change_edge = edges;
      end else if (move_seen[slot] && waiting_model[move_seen_run[slot]]) begin
        error($sformatf("move of waiting run %0d gave no hit", move_seen_run[slot]));
      end
      move_seen[slot] = 1'b0;

      // Order of a pick enabled with no replay in flight
      slot = (edges - PICK_LAT) % 8;
      if (order_due[slot]) begin
        if (!order_any[slot] && pick_valid) begin
          error($sformatf("run %0d picked with nothing waiting", pick_run));
        end else if (order_any[slot] && !pick_valid) begin
          error($sformatf("no pick while run %0d waited in quiet", order_run[slot]));
        end else if (order_any[slot] && pick_run != order_run[slot]) begin
          error($sformatf(
                "picked run %0d, smallest waiting pair is run %0d", pick_run, order_run[slot]));
        end
        order_checked++;
      end
      order_due[slot] = 1'b0;

      // Errors
      if (err_valid) begin
        if (!expect_errors) begin
          error($sformatf("error code 0x%02x run %0d", err_code, err_run));
        end

        // Report only the first error after a flush
        if (err_seen) begin
          error($sformatf("second error report, code 0x%02x run %0d", err_code, err_run));
        end
        err_seen = 1'b1;
        err_seen_code = err_code;
        err_seen_run = err_run;
      end
    end

    // Inputs taken at this edge
    if (!rst_n || flush) begin
      model_clear();
    end else begin
      if (raise_valid) begin
        if (busy) error("raise while busy");
        if (waiting_model[raise_run]) error($sformatf("bench raised waiting run %0d", raise_run));
        waiting_model[raise_run] = 1'b1;
        key_model[raise_run] = raise_key;
        waiting_count++;
        raised_total++;
        last_change_edge = edges;
      end
      slot = edges % 8;
      move_seen[slot] = move_valid || dry_valid;
      move_seen_dry[slot] = dry_valid;
      move_seen_run[slot] = dry_valid ? dry_run : move_run;
      if (move_valid || dry_valid) begin
        last_move_edge[move_seen_run[slot]] = edges;
        last_change_edge = edges;
      end
      room_pipe[slot] = pick_room;
      order_due[slot] = 1'b0;
      if (pick_enable) begin
        if (!busy && !move_valid && !dry_valid && pick_room && !expect_errors &&
            edges - last_change_edge > QUIET &&
            edges - last_enable_edge > QUIET) begin
          order_due[slot] = 1'b1;
          order_any[slot] = model_min(expected);
          order_run[slot] = expected;
        end
        last_enable_edge = edges;
      end
    end
  end

  // Stimulus helpers, all driven at the falling edge
  function automatic key_t make_key(key_mode_e mode);
    key_t key;
    case (mode)
      KEYS_EQUAL: key = {4'h5, {(KEY_W - 4) {1'b0}}} | key_t'(64'h1234);
      KEYS_FEW:   key = key_t'($urandom_range(3)) << (KEY_W - 8);
      default: begin
        for (int k = 0; k < KEY_W; k += 32) key[k+:32] = $urandom;
      end
    endcase
    return key;
  endfunction

  task automatic idle_inputs();
    raise_valid = 1'b0;
    move_valid  = 1'b0;
    dry_valid   = 1'b0;
    pick_enable = 1'b0;
    pick_room   = 1'b1;
    flush       = 1'b0;
  endtask

  task automatic wait_not_busy();
    @(negedge clk);
    while (busy) @(negedge clk);
  endtask

  task automatic do_flush();
    @(negedge clk);
    idle_inputs();
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    wait_not_busy();
  endtask

  task automatic wait_quiet();
    @(negedge clk);
    idle_inputs();
    repeat (QUIET + 4) @(negedge clk);
  endtask

  // A run that may be raised now: not waiting and no move of it in flight
  function automatic bit can_raise(int unsigned run);
    if (waiting_model[run]) return 1'b0;
    return !waiting_model[run] && (last_move_edge[run] == 0 || edges - last_move_edge[run] > 4);
  endfunction

  function automatic int unsigned some_waiting();
    int unsigned run = $urandom_range(RUNS - 1);
    for (int unsigned k = 0; k < RUNS; k++) begin
      if (waiting_model[(run+k)%RUNS]) return (run + k) % RUNS;
    end
    return run;
  endfunction

  // Random raises, moves, dry marks and picks. The rates are in percent per cycle, and half of
  // the moves are dry marks. Room is withheld in a quarter of the cycles.
  task automatic traffic(string name, key_mode_e mode, int unsigned cycles, int unsigned raise_pct,
                         int unsigned move_pct, int unsigned pick_pct);
    $display("%s: %0d cycles, raise %0d%%, move %0d%%, pick %0d%%", name, cycles, raise_pct,
             move_pct, pick_pct);
    for (int unsigned c = 0; c < cycles; c++) begin
      @(negedge clk);
      random_inputs(mode, raise_pct, move_pct);
      pick_enable = $urandom_range(99) < pick_pct;
      pick_room = $urandom_range(3) != 0;
    end
    @(negedge clk);
    idle_inputs();
  endtask

  task automatic random_inputs(key_mode_e mode, int unsigned raise_pct, int unsigned move_pct);
    int unsigned run = $urandom_range(RUNS - 1);
    idle_inputs();
    if ($urandom_range(99) < raise_pct && can_raise(run)) begin
      raise_valid = 1'b1;
      raise_run   = LEVELS'(run);
      raise_key   = make_key(mode);
    end
    if ($urandom_range(99) < move_pct) begin
      move_run = LEVELS'($urandom_range(1) ? some_waiting() : $urandom_range(RUNS - 1));
      if (!(raise_valid && move_run == raise_run)) begin
        if ($urandom_range(1)) begin
          dry_valid = 1'b1;
          dry_run   = move_run;
        end else begin
          move_valid = 1'b1;
        end
      end
    end
  endtask

  // Short bursts, each followed by a quiet pick whose order is checked
  task automatic order_case(string name, key_mode_e mode, int unsigned rounds);
    int unsigned checked_before = order_checked;
    for (int unsigned k = 0; k < rounds; k++) begin
      repeat ($urandom_range(
          12
      )) begin
        @(negedge clk);
        random_inputs(mode, 70, 15);
      end
      wait_quiet();
      pick_enable = 1'b1;
      @(negedge clk);
      pick_enable = 1'b0;
    end
    $display("%s: %0d quiet picks checked for order", name, order_checked - checked_before);
  endtask

  // Pick everything that is left and check that nothing was lost
  task automatic drain(string name);
    int unsigned guard = 0;
    @(negedge clk);
    idle_inputs();
    pick_enable = 1'b1;
    while (waiting_count != 0 && guard < 100 * RUNS + 1000) begin
      @(negedge clk);
      guard++;
    end
    pick_enable = 1'b0;
    repeat (QUIET) @(negedge clk);
    if (waiting_count != 0) begin
      error($sformatf("%s: %0d runs still waiting after the drain", name, waiting_count));
    end
    $display("%s: drained, %0d raised, %0d picked (%0d dry), %0d moved, %0d marked dry so far",
             name, raised_total, picked_total, dry_picked_total, moved_total, dry_total);
  endtask

  // With no room, the dry runs are picked in the order they were marked while a run that is not
  // dry holds the root of every group, and nothing else is picked
  task automatic fallback_case(int unsigned marks);
    int unsigned runs[$];
    int unsigned guard = 0;
    int unsigned dry_before;
    $display("fallback: %0d dry runs behind a minimum that is not dry", marks);
    do_flush();
    for (int unsigned r = 0; r < 16 && r < RUNS; r++) begin
      raise_one(r, '0);
    end
    for (int unsigned r = 16; r < RUNS; r++) begin
      if ($urandom_range(1)) begin
        raise_one(r, make_key(KEYS_SPREAD) | (key_t'(1) << (KEY_W - 1)));
        runs.push_back(r);
      end
    end
    runs.shuffle();
    for (int unsigned k = 0; k < marks && k < runs.size(); k++) begin
      @(negedge clk);
      idle_inputs();
      dry_valid = 1'b1;
      dry_run   = LEVELS'(runs[k]);
    end
    wait_quiet();
    dry_before = dry_picked_total;
    check_dry_order = 1'b1;
    pick_enable = 1'b1;
    pick_room = 1'b0;
    while (dry_order.size() != 0 && guard < 4 * RUNS + 1000) begin
      @(negedge clk);
      guard++;
    end
    repeat (QUIET) @(negedge clk);
    check_dry_order = 1'b0;
    idle_inputs();
    if (dry_order.size() != 0) begin
      error($sformatf("fallback: %0d dry runs left unpicked", dry_order.size()));
    end
    $display("fallback: %0d dry runs picked in mark order", dry_picked_total - dry_before);
    drain("fallback");
  endtask

  // A dry minimum is picked without room, in forecast order
  task automatic dry_order_case(int unsigned rounds);
    int unsigned expected;
    int unsigned checked = 0;
    for (int unsigned k = 0; k < rounds; k++) begin
      do_flush();
      for (int unsigned i = 0; i < 8; i++) begin
        int unsigned run = $urandom_range(RUNS - 1);
        if (!waiting_model[run]) raise_one(run, make_key(KEYS_SPREAD));
      end
      wait_quiet();
      if (!model_min(expected)) continue;
      @(negedge clk);
      dry_valid = 1'b1;
      dry_run   = LEVELS'(expected);
      wait_quiet();
      pick_enable = 1'b1;
      pick_room = 1'b0;
      @(negedge clk);
      idle_inputs();
      repeat (QUIET) @(negedge clk);
      if (waiting_model[expected]) begin
        error($sformatf("dry minimum run %0d not picked without room", expected));
      end
      checked++;
    end
    $display("dry minimum: %0d picks without room checked", checked);
    drain("dry minimum");
  endtask

  task automatic raise_one(int unsigned run, key_t key);
    @(negedge clk);
    idle_inputs();
    raise_valid = 1'b1;
    raise_run   = LEVELS'(run);
    raise_key   = key;
    @(negedge clk);
    raise_valid = 1'b0;
  endtask

  // One waiting run, its move placed `offset` cycles after the pick (negative: before)
  task automatic move_near_pick(int offset);
    int unsigned run = $urandom_range(RUNS - 1);
    int unsigned picks_before = picked_total;
    int unsigned moves_before = moved_total;
    do_flush();
    raise_one(run, make_key(KEYS_SPREAD));
    wait_quiet();
    for (int t = -1; t <= 1; t++) begin
      @(negedge clk);
      pick_enable = t == 0;
      move_valid = t == offset;
      move_run = LEVELS'(run);
    end
    @(negedge clk);
    idle_inputs();
    repeat (QUIET) @(negedge clk);
    if (offset <= 0) begin
      if (moved_total != moves_before + 1 || picked_total != picks_before) begin
        error($sformatf(
              "move %0d cycles from the pick of run %0d: %0d moves, %0d picks",
              offset,
              run,
              moved_total - moves_before,
              picked_total - picks_before
              ));
      end
    end else if (moved_total != moves_before || picked_total != picks_before + 1) begin
      error($sformatf(
            "move %0d cycle after the pick of run %0d: %0d moves, %0d picks",
            offset,
            run,
            moved_total - moves_before,
            picked_total - picks_before
            ));
    end
    $display("move %0d cycle(s) from the pick of run %0d: %0d hit, %0d picked", offset, run,
             moved_total - moves_before, picked_total - picks_before);
  endtask

  // Pick rate with every request in the first `groups` groups, taken between the first pick and
  // the pick that leaves half of the requests. With `check` set, the rate must reach its floor
  // and the shortest time between two picks of one group is reported.
  task automatic rate_case(int unsigned groups, bit check);
    int unsigned per_group = RUNS / 16 < 64 ? RUNS / 16 : 64;
    int unsigned target = per_group * groups / 2;
    int unsigned first_edge = 0;
    int unsigned last_edge = 0;
    int unsigned guard = 0;
    int unsigned start_picks;
    int unsigned group_edge[16];
    int unsigned group_gap = 0;
    real rate;
    do_flush();
    for (int unsigned i = 0; i < per_group; i++) begin
      for (int unsigned g = 0; g < groups; g++) begin
        raise_one(16 * i + g, make_key(KEYS_SPREAD));
      end
    end
    wait_quiet();
    pick_enable = 1'b1;
    start_picks = picked_total;
    while (picked_total - start_picks < target && guard < 100000) begin
      @(negedge clk);
      guard++;
      if (picked_total - start_picks == 1 && first_edge == 0) first_edge = edges;
      last_edge = edges;

      // Gap between picks of one group
      if (pick_valid) begin
        if (group_edge[pick_run%16] != 0 &&
            (group_gap == 0 || edges - group_edge[pick_run%16] < group_gap)) begin
          group_gap = edges - group_edge[pick_run%16];
        end
        group_edge[pick_run%16] = edges;
      end
    end
    rate = real'(target - 1) / real'(last_edge - first_edge);
    if (groups >= RATE_FLOOR_GROUPS) begin
      $display("MEASURE forecast_pick_rate_l%0d_g%0d %0.3f picks_per_cycle (target %0.2f)", LEVELS,
               groups, rate, RATE_FLOOR);
    end else begin
      $display("MEASURE forecast_pick_rate_l%0d_g%0d %0.3f picks_per_cycle (no target)", LEVELS,
               groups, rate);
    end
    if (check) begin
      $display("MEASURE forecast_group_gap_l%0d_g%0d %0d cycles (shortest between picks of one group)",
               LEVELS, groups, group_gap);
      if (groups >= RATE_FLOOR_GROUPS && rate < RATE_FLOOR) begin
        error($sformatf(
              "pick rate %0.3f with %0d groups is below %0.2f", rate, groups, RATE_FLOOR));
      end
    end
    drain($sformatf("rate over %0d groups", groups));
  endtask

  // Flip key bit `bit_index` of a slot word or a level-1 node word in the RAM models
  task automatic flip_slot(int unsigned run, int unsigned bit_index);
    int unsigned address = (run >> 5) * 16 + run % 16;
    if (run & 16) begin
      u_dut.u_core.u_slots.g_bank[1].u_ram.g_model.mem[address][bit_index] ^= 1'b1;
    end else begin
      u_dut.u_core.u_slots.g_bank[0].u_ram.g_model.mem[address][bit_index] ^= 1'b1;
    end
  endtask

  task automatic flip_node(int unsigned run, int unsigned bit_index);
    int unsigned address = (run >> 5) * 16 + run % 16;
    u_dut.u_core.g_pair.g_level[1].u_level.g_ram.u_ram.g_model.mem[address][LEVELS+bit_index] ^= 1'b1;
  endtask

  task automatic expect_report(string name, logic [7:0] code, int unsigned run);
    repeat (QUIET) @(negedge clk);
    if (!err_seen) begin
      error($sformatf("%s: no error report", name));
    end else if (err_seen_code != code || err_seen_run != run) begin
      error($sformatf(
            "%s: code 0x%02x run %0d, expected 0x%02x run %0d",
            name,
            err_seen_code,
            err_seen_run,
            code,
            run
            ));
    end else begin
      $display("%s: code 0x%02x run %0d", name, err_seen_code, err_seen_run);
    end
  endtask

  // Pick over the bad word, which must not be reported a second time
  task automatic read_again();
    pick_enable = 1'b1;
    repeat (4) @(negedge clk);
    pick_enable = 1'b0;
    repeat (QUIET) @(negedge clk);
  endtask

  task automatic start_fault_case(int unsigned run);
    do_flush();
    err_seen = 1'b0;
    raise_one(run, make_key(KEYS_SPREAD));
    wait_quiet();
    if (err_seen) error("error report before the fault was planted");
    expect_errors = 1'b1;
  endtask

  // Faults planted in the RAM models and the waiting bits
  task automatic fault_cases();
    int unsigned run;
    for (int k = 0; k < 4; k++) begin
      run = $urandom_range(RUNS - 1);
      start_fault_case(run);
      flip_slot(run, $urandom_range(KEY_W - 1));
      raise_one(run ^ 16, make_key(KEYS_SPREAD));
      expect_report($sformatf("slot word of run %0d", run), ERR_FCST_PARITY, run);
      read_again();

      run = $urandom_range(RUNS - 1);
      start_fault_case(run);
      flip_node(run, $urandom_range(KEY_W - 1));
      raise_one(run ^ 32, make_key(KEYS_SPREAD));
      expect_report($sformatf("level-1 node word of run %0d", run), ERR_FCST_PARITY, run);
      read_again();

      run = $urandom_range(RUNS - 1);
      start_fault_case(run);
      u_dut.u_core.u_take.waiting[run] = 1'b0;
      @(negedge clk);
      pick_enable = 1'b1;
      @(negedge clk);
      pick_enable = 1'b0;
      expect_report($sformatf("waiting bit of run %0d", run), ERR_FCST_PICK, run);
      expect_errors = 1'b0;
    end
    do_flush();
    traffic("spread keys after the faults", KEYS_SPREAD, 2000, 50, 30, 50);
    drain("after the faults");
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int unsigned r = 0; r < RUNS; r++) key_model[r] = '0;
    model_clear();
    $display("tb_forecast: LEVELS %0d, seed %0d", LEVELS, seed);
    idle_inputs();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    $display("waiting for the reset sweep");
    wait_not_busy();

    if ($test$plusargs("faults")) begin
      fault_cases();
      finish_test();
    end

    // Pick rate against its floor
    if ($test$plusargs("rate")) begin
      rate_case(4, 1'b1);
      rate_case(8, 1'b1);
      rate_case(16, 1'b1);
      finish_test();
    end

    // Order of quiet picks
    order_case("spread keys", KEYS_SPREAD, 100);
    drain("spread keys, quiet picks");
    do_flush();
    order_case("equal keys", KEYS_EQUAL, 100);
    drain("equal keys, quiet picks");
    do_flush();
    order_case("few keys", KEYS_FEW, 100);
    drain("few keys, quiet picks");

    // Busy traffic with every key mix
    do_flush();
    traffic("spread keys, busy", KEYS_SPREAD, 20000, 40, 20, 60);
    drain("spread keys");
    do_flush();
    traffic("equal keys, busy", KEYS_EQUAL, 20000, 40, 30, 60);
    drain("equal keys");
    do_flush();
    traffic("few keys, busy", KEYS_FEW, 20000, 60, 30, 40);
    drain("few keys");
    traffic("few keys, full raise rate", KEYS_FEW, 5000, 100, 50, 50);
    traffic("spread keys, moves only", KEYS_SPREAD, 3000, 50, 80, 0);
    drain("mixed");

    // A flush in the middle of traffic
    traffic("spread keys before a flush", KEYS_SPREAD, 2000, 50, 30, 50);
    do_flush();
    traffic("spread keys after a flush", KEYS_SPREAD, 2000, 50, 30, 50);
    drain("after flush");

    // Move and pick of one run close together
    move_near_pick(0);
    move_near_pick(-1);
    move_near_pick(1);

    // Dry runs without room
    dry_order_case(20);
    fallback_case(RUNS / 4);
    fallback_case(RUNS - 1);

    // Pick rate by the number of groups in use
    rate_case(1, 1'b0);
    rate_case(4, 1'b0);
    rate_case(8, 1'b0);
    rate_case(16, 1'b0);

    $display("%0d raised, %0d picked, %0d dry picks, %0d moved, %0d picks checked for order",
             raised_total, picked_total, dry_picked_total, moved_total, order_checked);
    if (dry_picked_total == 0) error("no dry run was picked");
    if (order_checked < 20) error("too few picks checked for order");
    finish_test();
  end

  task automatic finish_test();
    if (errors == 0) begin
      $display("PASS tb_forecast LEVELS %0d", LEVELS);
    end else begin
      $display("FAIL tb_forecast LEVELS %0d: %0d errors", LEVELS, errors);
      $fatal(1, "tb_forecast failed");
    end
    $finish;
  endtask

endmodule
