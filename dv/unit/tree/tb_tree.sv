// Merge tree testbench

module tb_tree #(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned DEEP_LEVELS = 7,
    parameter int unsigned KEY_W = 132
);
  import ibs_pkg::*;
  import tb_tree_pkg::*;

  localparam int unsigned RUNS = 1 << LEVELS;
  localparam int unsigned HALF_LEAVES = RUNS / 2;
  localparam int unsigned TILE_ENTRIES = 4 * HALF_LEAVES;
  localparam int unsigned CW_W = KEY_W + ibs_pkg::TAG_W + ibs_secded_pkg::chk_bits(KEY_W + ibs_pkg::TAG_W);
  localparam int unsigned IDLE_LIMIT = 8 * RUNS + 2000;
  localparam int unsigned STOP_LIMIT = 5000;

  // Leaf source, whose table read data are the documented fault hooks
  `define TB_LEAF u_dut.g_level[LEVELS].g_leaf.u_src

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic active = 1'b0;
  logic quiet = 1'b0;
  evt_t evt;
  evt_t tree_events;
  err_t errs_seen[$];
  longint max_cycles = 20_000_000;
  int progress_limit = 40_000;
  int root_credits = 16;
  int table_events;
  int parity_events;
  ibs_pkg::err_code_e flip_code = ibs_pkg::ERR_TREE_TABLE;
  int flip_run;
  int flip_offset;
  int ram_flip_port = -1;
  int ram_flip_skip;
  logic [63:0] flip_word;

  ibs_job_if job ();
  ibs_keyslot_if #(
      .RUN_W(LEVELS),
      .KEY_W(KEY_W)
  ) keys ();
  ibs_tree_out_if #(
      .RUN_W(LEVELS),
      .KEY_W(KEY_W)
  ) out ();
  ibs_pop_if #(
      .RUN_W(LEVELS),
      .KEY_W(KEY_W)
  ) pop ();
  ibs_err_if err ();

  ibs_tree #(
      .LEVELS(LEVELS),
      .DEEP_LEVELS(DEEP_LEVELS),
      .KEY_W(KEY_W)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job),
      .keys (keys),
      .out  (out),
      .pop  (pop),
      .err  (err),
      .evt  (evt)
  );

  tb_tree_leaves #(
      .LEVELS(LEVELS),
      .KEY_W (KEY_W)
  ) u_leaves (
      .clk  (clk),
      .rst_n(rst_n),
      .start (job.start),
      .active(active),
      .stop  (job.stop),
      .keys  (keys),
      .pop   (pop)
  );

  tb_tree_root #(
      .LEVELS(LEVELS),
      .KEY_W (KEY_W)
  ) u_root (
      .clk   (clk),
      .rst_n (rst_n),
      .start (job.start),
      .active(active),
      .stop  (job.stop),
      .out   (out)
  );

  always #1 clk = ~clk;

  // Count events and watch for activity that no job allows
  initial begin
    tree_events = '0;
    tree_events.tree_defer = 1'b1;
    tree_events.pred_hold = 1'b1;
    tree_events.tree_parity = 1'b1;
    tree_events.tree_table = 1'b1;
    tree_events.ecc_key_corr = 1'b1;
    tree_events.ecc_key_uncorr = 1'b1;
  end

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (evt.pred_hold) hold_count++;
      if (evt.tree_defer) defer_count++;
      if (evt.ecc_key_corr) corr_count++;
      if (evt.ecc_key_uncorr) uncorr_count++;
      if (evt.tree_table) table_events++;
      if (evt.tree_parity) parity_events++;
      if ((evt & ~tree_events) != '0)
        error($sformatf("tree drives event bits %h of other units", evt & ~tree_events));
      if (err.err.valid) errs_seen.push_back(err.err);
      if (quiet && (out.valid || keys.pop_valid || pop.valid)) begin
        error("tree output or pop while idle after stop or flush");
      end
      if (cycle > max_cycles) begin
        $display("FAIL tb_tree: cycle limit %0d reached", max_cycles);
        $finish;
      end
    end
  end

  function automatic void set_leaves(int delay, int starve, int starve_len, int first_delay);
    delay_max = delay;
    starve_pct = starve;
    starve_max = starve_len;
    first_delay_max = first_delay;
  endfunction

  function automatic void set_root(int pct, int cap, int pause_rate, int pause_len);
    req_pct = pct;
    credit_cap = cap;
    pause_permille = pause_rate;
    pause_max = pause_len;
  endfunction

  // Random sorted runs, some short, some starting mid-chunk as after a resume
  function automatic void make_merge_job(int runs, key_mode_e mode, int short_pct, int min_len,
                                         int max_len, int offset_pct);
    clear_job();
    runs_used = runs;
    for (int r = 0; r < runs; r++) begin
      key_t keys[$];
      int length;
      int slot0 = 0;
      if ($urandom_range(99) < short_pct) length = $urandom_range(4);
      else length = $urandom_range(max_len, min_len);
      if ($urandom_range(99) < offset_pct) slot0 = $urandom_range(3);
      repeat (length) keys.push_back(random_key(mode));
      sort_keys(keys);
      add_run(r, keys, slot0);
    end
  endfunction

  // Leaves below channel 0 of the given cell hold every small key
  function automatic void make_deep_job(int level, int winner_len, int loser_len);
    int width = 1 << (LEVELS - level + 1);
    clear_job();
    runs_used = RUNS;
    for (int r = 0; r < RUNS; r++) begin
      key_t keys[$];
      int length = (r < width) ? winner_len : loser_len;
      repeat (length) begin
        key_t key = random_key(KEYS_FULL);
        key[KEY_W-1] = (r >= width);
        keys.push_back(key);
      end
      sort_keys(keys);
      add_run(r, keys, 0);
    end
  endfunction

  // Run formation: groups of 16 sorted, four keys per leaf, tiles alternate halves
  function automatic void make_local_job(int total, key_mode_e mode);
    key_t all[$];
    int tiles = (total + TILE_ENTRIES - 1) / TILE_ENTRIES;
    repeat (total) all.push_back(random_key(mode));
    for (int group = 0; group < total; group += 16) begin
      key_t keys[$];
      for (int i = group; i < group + 16 && i < total; i++) keys.push_back(all[i]);
      sort_keys(keys);
      foreach (keys[i]) all[group+i] = keys[i];
    end

    clear_job();
    local_mode = 1;
    runs_used  = RUNS;
    tile_total = tiles;
    for (int leaf = 0; leaf < RUNS; leaf++) begin
      int half = leaf / HALF_LEAVES;
      int lane = leaf % HALF_LEAVES;
      int final_tile = (tiles - 1 - half >= 0) ? half + 2 * ((tiles - 1 - half) / 2) : -1;
      key_t none[$];
      begin_run(leaf);
      if (final_tile < 0) add_chunk(leaf, none, 0, 1, 0, half);
      for (int tile = half; tile <= final_tile; tile += 2) begin
        key_t keys[$];
        int low = tile * TILE_ENTRIES + 4 * lane;
        for (int i = low; i < low + 4 && i < total; i++) keys.push_back(all[i]);
        if (keys.size() == 0) begin
          add_chunk(leaf, none, 0, 1, 0, tile);
          break;
        end
        add_chunk(leaf, keys, 0, tile == final_tile, 1, tile);
      end
    end
  endfunction

  // Flip one bit in about pct percent of keys
  function automatic int add_single_flips(int pct);
    int count = 0;
    foreach (entries[i]) begin
      if ($urandom_range(99) < pct) begin
        entries[i].flip_a = 8'($urandom_range(CW_W - 1));
        count++;
      end
    end
    return count;
  endfunction

  // Flip two bits of a key that arrives by refill, halfway through the root stream
  function automatic int add_double_flip();
    entry_t chosen;
    int candidates[$];
    int index;
    int bit_a = $urandom_range(CW_W - 1);
    int bit_b = (bit_a + 1 + $urandom_range(CW_W - 2)) % CW_W;
    tb_tree_ref::build_expected();
    foreach (expected[i]) if (expected[i].index >= 8) candidates.push_back(i);
    if (candidates.size() == 0) candidates.push_back(expected.size() / 2);
    chosen = expected[candidates[candidates.size()/2]];
    index = run_base[chosen.run] + int'(chosen.index);
    entries[index].flip_a = 8'(bit_a);
    entries[index].flip_b = 8'(bit_b);
    error_offset = int'(chosen.offset);
    return int'(chosen.run);
  endfunction

  task automatic wait_idle(string when, int limit);
    int waited = 0;
    while (!job.tree_idle) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        error($sformatf("tree_idle still low %0d cycles %s", limit, when));
        return;
      end
    end
  endtask

  task automatic reset_tree();
    rst_n <= 1'b0;
    job.start <= 1'b0;
    job.stop <= 1'b0;
    job.flush <= 1'b0;
    job.cfg <= '0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    wait_idle("after reset", IDLE_LIMIT);
    quiet = 1'b1;
  endtask

  function automatic void show_stuck();
    int shown = 0;
    $display("state: %0d of %0d entries out, fin %0d, tree_idle %0d", out_count, expected.size(),
             fin_seen, job.tree_idle);
    for (int r = 0; r < runs_used && shown < 8; r++) begin
      if (popped[r] < run_len[r]) begin
        $display("  run %0d: %0d of %0d popped, %0d announced, %0d out", r, popped[r], run_len[r],
                 announced[r], consumed[r]);
        shown++;
      end
    end
  endfunction

  // Run one job to its fin entry, or stop it after a number of cycles or entries
  task automatic run_job(string name, int stop_cycles = -1, int stop_entries = -1,
                         int error_run = -1, bit by_reset = 0);
    longint started;
    bit stopping = 0;
    longint stop_cycle = 0;
    bit complete;
    int flips = total_flips(0);
    int doubles = total_flips(1);

    tb_tree_ref::build_expected();
    if (tb_tree_ref::self_check() != 0) error("reference list is not a sorted permutation");
    $display("job %s: %0d runs, %0d entries, %0d tiles, %0d single and %0d double flips", name,
             runs_used, expected.size(), tile_total, flips, doubles);
    clear_progress();
    errs_seen.delete();
    table_events = 0;
    parity_events = 0;

    wait_idle("before start", IDLE_LIMIT);
    job.cfg <= '0;
    job.cfg.opcode <= local_mode ? OP_RUNFORM : OP_MERGE;
    job.cfg.num_runs <= 13'(runs_used);
    @(posedge clk);
    job.start <= 1'b1;
    active <= 1'b1;
    quiet = 1'b0;
    @(posedge clk);
    job.start <= 1'b0;
    started = cycle;

    while (!fin_seen) begin
      @(posedge clk);
      if (!stopping && ((stop_cycles >= 0 && cycle - started >= stop_cycles) ||
                        (stop_entries >= 0 && out_count >= stop_entries))) begin
        stopping   = 1;
        stop_cycle = cycle;
        if (by_reset) begin
          $display("  reset after %0d cycles and %0d entries", cycle - started, out_count);
          rst_n  <= 1'b0;
          active <= 1'b0;
          repeat (4) @(posedge clk);
          rst_n <= 1'b1;
          @(posedge clk);
          wait_idle("after reset", IDLE_LIMIT);
          quiet = 1'b1;
          repeat (64) @(posedge clk);
          return;
        end
        $display("  stop after %0d cycles and %0d entries", cycle - started, out_count);
        job.stop <= 1'b1;
      end
      if (errs_seen.size() > 0 && !stopping) begin
        $display("  error report after %0d entries: unit %0d code %h run %0d", out_count,
                 errs_seen[0].unit, errs_seen[0].code, errs_seen[0].run);
        stopping = 1;
        stop_cycle = cycle;
        check_outputs = 0;
        job.stop <= 1'b1;
      end
      if (stopping && cycle - stop_cycle > 2 && job.tree_idle) break;
      if (stopping && cycle - stop_cycle > STOP_LIMIT) begin
        error($sformatf("tree_idle still low %0d cycles after stop", STOP_LIMIT));
        break;
      end
      if (cycle - last_progress > progress_limit) begin
        error($sformatf("no pop or output for %0d cycles", progress_limit));
        show_stuck();
        break;
      end
      if ((cycle - started) % 50000 == 0) begin
        $display("  cycle %0d: %0d of %0d entries out", cycle - started, out_count,
                 expected.size());
      end
    end
    complete = fin_seen && !stopping;

    // Nothing may follow the fin entry or an idle tree
    if (stopping && job.tree_idle) quiet = 1'b1;
    repeat (64) @(posedge clk);

    if (complete) begin
      $display("  fin after %0d cycles, %0d deferrals, %0d predictor holds, %0d corrections",
               fin_cycle - started, defer_count, hold_count, corr_count);
      if (out_count != expected.size())
        error($sformatf("%0d of %0d entries out", out_count, expected.size()));
      for (int r = 0; r < RUNS; r++) begin
        if (popped[r] != run_len[r] || reported[r] != run_len[r] || consumed[r] != run_len[r]) begin
          error($sformatf(
                "run %0d: %0d entries, %0d popped, %0d reported, %0d out",
                r,
                run_len[r],
                popped[r],
                reported[r],
                consumed[r]
                ));
        end
      end
      if (flips == 0 && corr_count != 0)
        error($sformatf("%0d corrections without a flipped key", corr_count));
      if (corr_count < flips)
        error($sformatf("%0d corrections for %0d flipped keys", corr_count, flips));
    end
    if (error_run >= 0 && error_table) begin
      // A table fault can be seen again by a later read of the same word
      if (errs_seen.size() == 0) begin
        error("no error report for a flipped table bit");
      end else if (errs_seen[0].unit != UNIT_TREE || errs_seen[0].code != flip_code ||
                   errs_seen[0].run != 32'(flip_run) || errs_seen[0].offset != 32'(flip_offset)) begin
        error($sformatf(
              "error report unit %0d code %h run %0d offset %0d, expected %0d %h %0d %0d",
              errs_seen[0].unit,
              errs_seen[0].code,
              errs_seen[0].run,
              errs_seen[0].offset,
              UNIT_TREE,
              flip_code,
              flip_run,
              flip_offset
              ));
      end
      if (flip_code == ERR_TREE_TABLE && table_events == 0)
        error("no tree_table event for a flipped table bit");
      if (flip_code == ERR_TREE_PARITY && parity_events == 0)
        error("no tree_parity event for a flipped tag bit");
    end else if (error_run >= 0) begin
      if (errs_seen.size() != 1) begin
        error($sformatf("%0d error reports for one double-bit key error", errs_seen.size()));
      end else if (errs_seen[0].unit != UNIT_TREE || errs_seen[0].code != ERR_KEY_ECC ||
                   errs_seen[0].run != 32'(error_run) ||
                   errs_seen[0].offset != 32'(error_offset)) begin
        error($sformatf(
              "error report unit %0d code %h run %0d offset %0d, expected %0d %h %0d %0d",
              errs_seen[0].unit,
              errs_seen[0].code,
              errs_seen[0].run,
              errs_seen[0].offset,
              UNIT_TREE,
              ERR_KEY_ECC,
              error_run,
              error_offset
              ));
      end
      if (uncorr_count == 0) error("no ecc_key_uncorr event for a double-bit key error");
    end else begin
      foreach (errs_seen[i]) begin
        error($sformatf(
              "unexpected error report unit %0d code %h run %0d",
              errs_seen[i].unit,
              errs_seen[i].code,
              errs_seen[i].run
              ));
      end
      if (uncorr_count != 0)
        error($sformatf("%0d ecc_key_uncorr events without a double flip", uncorr_count));
    end

    // End the job
    job.flush <= 1'b1;
    job.stop <= 1'b0;
    active <= 1'b0;
    @(posedge clk);
    job.flush <= 1'b0;
    quiet = 1'b1;
    @(posedge clk);
    wait_idle("after flush", IDLE_LIMIT);
  endtask

  // Rate of root entries between two output indices
  function automatic real window_rate(int first, int last);
    if (last <= first || last >= out_cycle.size()) return 0.0;
    return real'(last - first) / real'(out_cycle[last] - out_cycle[first]);
  endfunction

  function automatic real window_holds(int first, int last);
    if (last <= first || last >= out_cycle.size()) return 1.0;
    return real'(hold_at_out[last] - hold_at_out[first]) / real'(out_cycle[last] - out_cycle[first]);
  endfunction

  // Count leaf table hazards, which the random jobs must reach
  localparam int unsigned HAZARD_AGE = 3;

  int hazard_same_run;
  int hazard_after[HAZARD_AGE];
  int write_chan[HAZARD_AGE];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int age = 0; age < HAZARD_AGE; age++) write_chan[age] = -1;
    end else begin
      if (`TB_LEAF.pop_valid && `TB_LEAF.u_table.avail_valid
          && `TB_LEAF.pop_idx == `TB_LEAF.u_table.avail_run)
        hazard_same_run++;
      if (`TB_LEAF.u_table.rd_valid) begin
        for (int age = 0; age < HAZARD_AGE; age++) begin
          if (write_chan[age] == int'(`TB_LEAF.u_table.rd_chan)) hazard_after[age]++;
        end
      end
      for (int age = HAZARD_AGE - 1; age > 0; age--) write_chan[age] = write_chan[age-1];
      write_chan[0] = -1;
      if (`TB_LEAF.u_table.pop_we && !`TB_LEAF.u_table.clearing)
        write_chan[0] = int'(`TB_LEAF.u_table.pop_waddr);
      else if (`TB_LEAF.u_table.arrive_we && !`TB_LEAF.u_table.clearing)
        write_chan[0] = int'(`TB_LEAF.u_table.arrive_waddr);
    end
  end

  // Count the same hazards on the register-file tables of the store and cell above the leaf
  localparam int unsigned STORE_LEVEL = LEVELS - 1;
  localparam bit TABLES_IN_RAM = LEVELS >= 10;

  int store_pop_push;
  int store_after[HAZARD_AGE+1];
  int cell_after[HAZARD_AGE+1];

  if (TABLES_IN_RAM) begin : g_ram_hazards
    `define TB_STORE u_dut.g_level[STORE_LEVEL].g_store.u_store
    `define TB_CELL u_dut.g_level[STORE_LEVEL].u_cell

    // Age 0 is a write in the cycle of the read, which only the bypass can deliver
    int store_write[HAZARD_AGE+1];
    int cell_write [HAZARD_AGE+1];

    always @(posedge clk) begin
      if (!rst_n) begin
        for (int age = 0; age <= HAZARD_AGE; age++) begin
          store_write[age] = -1;
          cell_write[age]  = -1;
        end
      end else begin
        if (`TB_STORE.pop_valid && `TB_STORE.push_valid && !`TB_STORE.clearing
            && `TB_STORE.pop_idx[STORE_LEVEL-1:1] == `TB_STORE.push_idx[STORE_LEVEL-1:1])
          store_pop_push++;
        for (int age = HAZARD_AGE; age > 0; age--) begin
          store_write[age] = store_write[age-1];
          cell_write[age]  = cell_write[age-1];
        end
        store_write[0] = -1;
        cell_write[0]  = -1;
        if (`TB_STORE.pop_valid) store_write[0] = int'(`TB_STORE.pop_idx[STORE_LEVEL-1:1]);
        else if (`TB_STORE.push_valid) store_write[0] = int'(`TB_STORE.push_idx[STORE_LEVEL-1:1]);
        if (`TB_CELL.c2.valid) cell_write[0] = int'(`TB_CELL.c2.chan);
        for (int age = 0; age <= HAZARD_AGE; age++) begin
          if (`TB_STORE.rd_valid && store_write[age] == int'(`TB_STORE.rd_chan)) store_after[age]++;
          if (`TB_CELL.c1.valid && cell_write[age] == int'(`TB_CELL.c1.chan)) cell_after[age]++;
        end
      end
    end
  end

  task automatic test_random(int jobs);
    key_mode_e modes[3] = '{KEYS_UINT64, KEYS_NARROW, KEYS_FULL};
    for (int j = 0; j < jobs; j++) begin
      int runs = (j % 3 == 1) ? $urandom_range(RUNS, 1) : RUNS;
      int max_len = (LEVELS <= 3) ? 40 : (LEVELS <= 8 ? 24 : 12);
      set_leaves(12, 4, 1500, 300);
      set_root(85, 16, 2, 40);
      make_merge_job(runs, modes[j%3], 35, 5, max_len, 15);
      run_job($sformatf("random %0d", j));
    end

    // Age 0 holds the write of the cycle before the read
    $display("leaf hazards: %0d pops with an arrival on the same run, item reads 1 to 3 cycles"
             , hazard_same_run);
    $display("  after a write to their word: %0d %0d %0d", hazard_after[0], hazard_after[1],
             hazard_after[2]);
    if (hazard_same_run == 0) error("no pop and arrival on one run in the same cycle");
    for (int age = 0; age < HAZARD_AGE; age++) begin
      if (hazard_after[age] == 0)
        error($sformatf("no item read %0d cycles after a write", age + 1));
    end

    if (TABLES_IN_RAM) begin
      $display("cell %0d table hazards: %0d pops with a push on the same channel", STORE_LEVEL,
               store_pop_push);
      $display("  store reads 0 to 3 cycles after a write: %0d %0d %0d %0d", store_after[0],
               store_after[1], store_after[2], store_after[3]);
      $display("  decision reads 0 to 3 cycles after a write: %0d %0d %0d %0d", cell_after[0],
               cell_after[1], cell_after[2], cell_after[3]);
      if (store_pop_push == 0) error("no pop and push on one store channel in the same cycle");
      for (int age = 0; age <= HAZARD_AGE; age++) begin
        if (store_after[age] == 0) error($sformatf("no store read %0d cycles after a write", age));
        if (cell_after[age] == 0)
          error($sformatf("no decision read %0d cycles after a write", age));
      end
    end
  endtask

  task automatic test_equal(int jobs);
    for (int j = 0; j < jobs; j++) begin
      if (j % 2 == 0) set_leaves(8, 5, 1200, 200);
      else set_leaves(0, 0, 0, 0);
      set_root(100, 16, 0, 0);
      make_merge_job(RUNS, KEYS_EQUAL, 30, 0, 12, 10);
      run_job($sformatf("equal keys %0d", j));
    end
  endtask

  // Rate bound r(k) of the specification, with its predictor window
  function automatic real deep_bound(int level);
    int  window = (LEVELS > DEEP_LEVELS + 1) ? 9 : 5;
    real bound = 2.0 * real'(1 << (DEEP_LEVELS + 1 - level)) / real'(window + 1);
    return bound > 1.0 ? 1.0 : bound;
  endfunction

  // Read the depth-8 rate of every deep cell from the cycle model's file
  real deep_model[int];

  task automatic read_deep_model();
    string path;
    int    fd;
    int    level;
    real   rate;
    if (!$value$plusargs("deep_model=%s", path)) begin
      error("no +deep_model file for the deep-channel rate check");
      return;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      error($sformatf("cannot open deep-channel model figures %s", path));
      return;
    end
    while ($fscanf(fd, "%d %f\n", level, rate) == 2) deep_model[level] = rate;
    $fclose(fd);
    $display("  model figures read from %s for %0d cells", path, deep_model.num());
  endtask

  task automatic test_deep(int from, bit check_rate);
    if (check_rate) read_deep_model();
    for (int level = from; level <= int'(DEEP_LEVELS) && level <= int'(LEVELS); level++) begin
      int  width = 1 << (LEVELS - level + 1);
      int  announce = RUNS + width;
      int  winner_len = 3 * announce / width;
      int  winners;
      int  first;
      int  last;
      real rate;
      real bound;
      if (winner_len < 8) winner_len = 8;
      winners = width * winner_len;
      set_leaves(0, 0, 0, 0);
      set_root(100, root_credits, 0, 0);
      make_deep_job(level, winner_len, 1);
      run_job($sformatf("cell %0d channel 0 wins with %0d leaves", level, width));

      // Skip the initial announcements of one chunk per cycle
      first = winners / 4;
      while (first < out_cycle.size() && out_cycle[first] < out_cycle[0] + announce) first++;
      last = winners * 19 / 20;
      if (first >= last) error($sformatf("cell %0d has no measurement window", level));
      rate = window_rate(first, last);
      if (!check_rate) begin
        $display("MEASURE deep_rate_cell%0d %.4f entries/cycle (r(k) %.3f)", level, rate,
                 deep_bound(level));
      end else if (!deep_model.exists(level)) begin
        error($sformatf("no model figure for cell %0d", level));
      end else begin
        bound = deep_model[level] - 0.01;
        $display(
            "MEASURE deep_rate_cell%0d %.4f entries/cycle (target %.4f, model %.4f, r(k) %.3f)",
            level, rate, bound, deep_model[level], deep_bound(level));
        if (rate < bound)
          error($sformatf("cell %0d run of requests to channel 0 sustains %.4f", level, rate));
      end
    end
  endtask

  task automatic test_backpressure(int jobs);
    for (int j = 0; j < jobs; j++) begin
      int cap = (j == 0) ? 1 : $urandom_range(16, 2);
      set_leaves(6, 3, 600, 100);
      set_root($urandom_range(80, 20), cap, 20, 300);
      make_merge_job(RUNS, (j % 2) ? KEYS_NARROW : KEYS_UINT64, 30, 5, 20, 10);
      run_job($sformatf("backpressure %0d with %0d credits", j, cap));
    end
  endtask

  task automatic test_ecc();
    int flips;
    int bad_run;
    set_leaves(6, 2, 400, 100);
    set_root(90, 16, 0, 0);
    make_merge_job(RUNS, KEYS_UINT64, 20, 5, 16, 10);
    flips = add_single_flips(4);
    if (flips == 0) entries[entries.size()/2].flip_a = 8'(CW_W - 1);
    run_job("single-bit flips");

    make_merge_job(RUNS, KEYS_FULL, 20, 5, 16, 10);
    bad_run = add_double_flip();
    run_job("double-bit flip", -1, -1, bad_run);

    make_merge_job(RUNS, KEYS_NARROW, 20, 5, 16, 10);
    run_job("clean job after the error");
  endtask

  // Flip bit 0 of one leaf table read for one cycle. The paths below are the
  // documented hooks; bit 0 of a run table word belongs to the even run.
  `define TB_FLIP(path) \
    begin \
      flip_word = 64'(path) ^ 64'd1; \
      force path = flip_word[$bits(path)-1:0]; \
      @(posedge clk); \
      release path; \
    end

  // Flip one data bit of one register-file table read, below its parity bit
  `define TB_FLIP_DATA(path, bit_index) \
    begin \
      flip_word = 64'(path) ^ (64'd1 << ((bit_index) % ($bits(path) - 1))); \
      force path = flip_word[$bits(path)-1:0]; \
      @(posedge clk); \
      release path; \
    end

  if (TABLES_IN_RAM) begin : g_ram_flip
    `define TB_LEAF_CELL u_dut.g_level[LEVELS].u_cell

    // Flip a read of a nonzero channel, so that the record's channel field is checked
    task automatic flip_ram_table(int port, int skip);
      int seen = 0;
      forever begin
        @(negedge clk);
        if (ram_flip_port < 0) return;
        if (!active) continue;
        if (port == 5 && !(`TB_STORE.rd_valid && `TB_STORE.rd_chan != 0)) continue;
        if (port == 6 && !(`TB_CELL.c2.valid && `TB_CELL.c2.chan != 0)) continue;
        if (port == 7 && !(`TB_LEAF_CELL.c2.valid && `TB_LEAF_CELL.c2.chan != 0)) continue;
        if (port == 8 && !(`TB_LEAF_CELL.wake_valid && `TB_LEAF_CELL.wake_chan != 0)) continue;
        if (port == 9 && !(`TB_CELL.c2.valid && `TB_CELL.c2.chan != 0)) continue;
        if (seen++ < skip) continue;
        flip_offset = (port == 7 || port == 8) ? LEVELS : STORE_LEVEL;
        case (port)
          5: begin
            flip_run = int'(`TB_STORE.rd_chan);
            @(negedge clk);
            `TB_FLIP_DATA(`TB_STORE.g_ram.u_pop.g_copy[0].u_ram.rdata, 1)
          end
          6: begin
            flip_run = int'(`TB_CELL.c2.chan);
            `TB_FLIP_DATA(`TB_STORE.g_ram.u_push.g_copy[1].u_ram.rdata, 2)
          end
          7: begin
            flip_run = int'(`TB_LEAF_CELL.c2.chan);
            `TB_FLIP_DATA(`TB_LEAF_CELL.u_table.g_ram.u_cell.g_copy[0].u_ram.rdata, 5)
          end
          8: begin
            flip_run = int'(`TB_LEAF_CELL.wake_chan);
            `TB_FLIP_DATA(`TB_LEAF_CELL.u_table.g_ram.u_woken.g_copy[1].u_ram.rdata, 0)
          end
          default: begin
            flip_run = int'(`TB_CELL.c2.chan);
            `TB_FLIP_DATA(`TB_CELL.u_table.g_ram.u_taken.g_copy[0].u_ram.rdata, 0)
          end
        endcase
        return;
      end
    endtask

    // Serve flip requests from the common flip task
    initial begin
      forever begin
        wait (ram_flip_port >= 0);
        flip_ram_table(ram_flip_port, ram_flip_skip);
        ram_flip_port = -1;
      end
    end
  end

  task automatic flip_table(int port, int skip);
    int seen = 0;
    int chan;
    if (port >= 5) begin
      ram_flip_skip = skip;
      ram_flip_port = port;
      wait (ram_flip_port < 0);
      return;
    end
    flip_offset = LEVELS;
    forever begin
      @(negedge clk);
      if (!active) continue;
      case (port)
        0, 1: begin
          if (!keys.rd_en) continue;
          chan = int'(keys.rd_chan);
        end
        2, 3: begin
          if (!keys.avail_valid) continue;
          chan = int'(keys.avail_run) / 2;
        end
        default: begin
          if (!pop.valid) continue;
          chan = -1;
        end
      endcase
      if (seen++ < skip) continue;
      case (port)
        0: begin
          flip_run = 2 * chan;
          `TB_FLIP(`TB_LEAF.u_table.g_copy[0].u_arrive.rdata)
        end
        1: begin
          // The live read of this item returns three cycles later
          repeat (2) @(negedge clk);
          flip_run = 2 * chan;
          @(negedge clk);
          `TB_FLIP(`TB_LEAF.u_table.g_copy[1].u_pop.rdata)
        end
        2: begin
          // The leaf registers the arrival, and its read returns a cycle later
          repeat (2) @(negedge clk);
          flip_run = 2 * chan;
          `TB_FLIP(`TB_LEAF.u_table.g_copy[2].u_arrive.rdata)
        end
        3: begin
          repeat (2) @(negedge clk);
          flip_run = 2 * chan;
          `TB_FLIP(`TB_LEAF.u_table.g_copy[2].u_pop.rdata)
        end
        default: begin
          flip_run = int'(pop.run);
          `TB_FLIP(`TB_LEAF.u_chunk.rdata)
        end
      endcase
      return;
    end
  endtask

  // Flip a payload tag bit of an entry stored in a store bank of the given level, in the
  // cycle after the bank writes it. The cell pops it later and reports its run and position.
  `define TB_TAG_BANK u_dut.g_level[TAG_LEVEL].g_store.u_store.g_side[0].g_bank[1].u_ram
  localparam int unsigned TAG_LEVEL = LEVELS > 3 ? 3 : 2;
  localparam int unsigned ENT_W = KEY_W + LEVELS + ibs_pkg::ENT_FIXED_W;

  task automatic flip_stored_tag(int skip);
    int seen = 0;
    int addr;
    logic [ENT_W-1:0] word;
    forever begin
      @(negedge clk);
      if (!active || !`TB_TAG_BANK.we) continue;
      if (seen++ < skip) continue;
      addr = int'(`TB_TAG_BANK.waddr);
      @(negedge clk);
      word = `TB_TAG_BANK.g_model.mem[addr];
      flip_run = int'(word[ibs_pkg::ENT_RUN_LSB+:LEVELS]);
      flip_offset = int'(word[ibs_pkg::ENT_POS_LSB+:ibs_pkg::ENT_POS_W]);
      word[ibs_pkg::ENT_TAG_LSB+7] = !word[ibs_pkg::ENT_TAG_LSB+7];
      `TB_TAG_BANK.g_model.mem[addr] = word;
      return;
    end
  endtask

  task automatic test_tag_flip();
    set_root(90, 16, 0, 0);
    set_leaves(4, 2, 300, 50);
    make_merge_job(RUNS, KEYS_UINT64, 10, 8, 16, 10);
    flip_run = -1;
    flip_code = ERR_TREE_PARITY;
    fork
      flip_stored_tag(20);
    join_none
    $display("flip a payload tag bit of an entry stored in cell %0d", TAG_LEVEL);
    error_table = 1;
    run_job("stored tag flip", -1, -1, RUNS);
    error_table = 0;
    flip_code = ERR_TREE_TABLE;
    disable fork;
    if (flip_run < 0) error("no stored entry to flip");
    make_merge_job(RUNS, KEYS_NARROW, 25, 5, 12, 10);
    run_job("clean job after the tag flip");
  endtask

  task automatic test_table();
    string names[10] = '{
        "item arrival",
        "live pop",
        "arrival arrival",
        "arrival pop",
        "chunk",
        "store item pop",
        "store live push",
        "leaf cell decision",
        "leaf cell wake",
        "cell dequeue"
    };
    set_root(90, 16, 0, 0);
    for (int port = 0; port < (TABLES_IN_RAM ? 10 : 5); port++) begin
      set_leaves(4, 2, 300, 50);
      make_merge_job(RUNS, KEYS_UINT64, 10, 8, 16, 10);
      flip_run = -1;
      fork
        flip_table(port, 200 + 37 * port);
      join_none
      $display("flip a bit in the %s table read", names[port]);
      error_table = 1;
      run_job($sformatf("table flip %0d", port), -1, -1, RUNS);
      error_table = 0;
      disable fork;
      ram_flip_port = -1;
      if (flip_run < 0) error("no table read to flip");
      make_merge_job(RUNS, KEYS_NARROW, 25, 5, 12, 10);
      run_job($sformatf("clean job after table flip %0d", port));
    end
  endtask

  task automatic test_abort();
    int stop_points [5] = '{3, -1, -1, (LEVELS <= 3) ? 60 : 2000, -1};
    int stop_entries[5] = '{-1, -1, -1, -1, -1};
    set_root(90, 16, 0, 0);
    for (int j = 0; j < 5; j++) begin
      set_leaves(8, 4, 800, 200);
      make_merge_job(RUNS, KEYS_UINT64, 25, 5, 20, 10);
      tb_tree_ref::build_expected();
      if (j == 1) stop_entries[j] = expected.size() / 3;
      if (j == 2) stop_entries[j] = expected.size() - 5;
      if (j == 4) stop_entries[j] = expected.size() / 2;
      if (j < 4) run_job($sformatf("abort %0d", j), stop_points[j], stop_entries[j]);
      else run_job("reset in mid-traffic", -1, stop_entries[j], -1, 1);

      make_merge_job(RUNS, KEYS_NARROW, 25, 5, 12, 10);
      run_job($sformatf("clean job after abort %0d", j));
    end
  endtask

  task automatic test_rate(int length);
    int  first;
    int  last;
    real rate;
    real holds;
    set_leaves(0, 0, 0, 0);
    set_root(100, root_credits, 0, 0);
    make_merge_job(RUNS, KEYS_UINT64, 0, length, length, 0);
    run_job("rate");
    first = expected.size() / 10;
    last  = expected.size() * 9 / 10;
    rate  = window_rate(first, last);
    holds = window_holds(first, last);
    $display("  window of %0d entries from entry %0d", last - first, first);
    $display("MEASURE tree_rate %.4f entries/cycle (target 0.99)", rate);
    $display("MEASURE pred_hold_rate %.5f holds/cycle (target < 0.005)", holds);
    if (rate < 0.99) error($sformatf("merge rate %.4f below 0.99", rate));
    if (holds >= 0.005) error($sformatf("predictor hold rate %.5f not below 0.005", holds));
  endtask

  // Run formation with leaves that are always ready, rate per tile and over tiles 1 to 6
  task automatic test_local_rate();
    real rate;
    set_leaves(0, 0, 0, 0);
    set_root(100, root_credits, 0, 0);
    make_local_job(8 * TILE_ENTRIES, KEYS_UINT64);
    run_job("local rate");
    for (int tile = 1; tile < 8; tile++) begin
      $display("  tile %0d: %.4f entries/cycle", tile, window_rate(tile * TILE_ENTRIES,
                                                                   (tile + 1) * TILE_ENTRIES - 1));
    end
    rate = window_rate(TILE_ENTRIES, 7 * TILE_ENTRIES - 1);
    $display("MEASURE tree_local_rate %.4f entries/cycle (target 0.99)", rate);
    if (rate < 0.99) error($sformatf("local-mode merge rate %.4f below 0.99", rate));
  endtask

  task automatic test_local();
    int sizes[5] = '{TILE_ENTRIES, 2 * TILE_ENTRIES, 3 * TILE_ENTRIES - 7, 6 * TILE_ENTRIES + 9, 5};
    key_mode_e modes[3] = '{KEYS_UINT64, KEYS_NARROW, KEYS_FULL};
    for (int j = 0; j < 5; j++) begin
      set_leaves(3, 2, 300, 20);
      set_root(90, 16, 2, 30);
      make_local_job(sizes[j], modes[j%3]);
      run_job($sformatf("run formation %0d", j));
    end
  endtask

  initial begin
    string test;
    int seed;
    int jobs;
    int length;
    int from;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 3;
    if (!$value$plusargs("length=%d", length)) length = 40;
    if (!$value$plusargs("from=%d", from)) from = 1;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("credits=%d", root_credits));
    void'($urandom(seed));
    key_w  = KEY_W;
    errors = 0;
    cycle  = 0;
    set_leaves(0, 0, 0, 0);
    set_root(0, 1, 0, 0);
    clear_job();
    clear_progress();
    $display("tree test %s, LEVELS %0d, DEEP_LEVELS %0d, KEY_W %0d, seed %0d", test, LEVELS,
             DEEP_LEVELS, KEY_W, seed);

    reset_tree();
    case (test)
      "random": test_random(jobs);
      "equal": test_equal(jobs);
      "deep": test_deep(from, 0);
      "deep_rate": test_deep(from, 1);
      "backpressure": test_backpressure(jobs);
      "ecc": test_ecc();
      "abort": test_abort();
      "table": begin
        test_table();
        test_tag_flip();
      end
      "rate": test_rate(length);
      "local": test_local();
      "local_rate": test_local_rate();
      default: error($sformatf("unknown test %s", test));
    endcase

    if (errors == 0) $display("PASS tb_tree %s LEVELS %0d", test, LEVELS);
    else $display("FAIL tb_tree %s LEVELS %0d: %0d errors", test, LEVELS, errors);
    $finish;
  end

endmodule
