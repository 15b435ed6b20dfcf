// Output assembler unit test

module tb_out_asm;
  import ibs_pkg::*;

  localparam int unsigned LEVELS = 12;
  localparam int unsigned KEY_W = 132;
  localparam int unsigned RUNS = 2 ** LEVELS;
  localparam int unsigned LINES = 2 ** PTAG_LINE_W;
  localparam int unsigned WATCHDOG = 2000000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  ibs_job_if job ();
  ibs_run_load_if #(.RUN_W(LEVELS)) load ();
  ibs_tree_out_if #(
      .RUN_W(LEVELS),
      .KEY_W(KEY_W)
  ) tree ();
  ibs_payload_rd_if #(.RUN_W(LEVELS)) pay ();
  ibs_wr_stream_if line ();
  ibs_err_if err ();
  evt_t evt;

  ibs_out_asm #(
      .LEVELS(LEVELS),
      .KEY_W (KEY_W)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job),
      .load (load),
      .tree (tree),
      .pay  (pay),
      .line (line),
      .err  (err),
      .evt  (evt)
  );

  always #5 clk = ~clk;

  // Stop a hung test
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_out_asm: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // Test settings, set per job
  logic [1:0] esz;
  logic runform;
  int total;
  int tree_gap;
  int tree_lat = 8;
  int sink_stall;
  int bad_entry;
  int lost_entry;
  int damaged_entry;
  int key_ecc_entry;
  ptag_t key_ecc_tag;
  int unsigned data_seed;

  // Entries in output order, with the offsets and line returns the bench expects
  logic [LEVELS-1:0] entry_run[$];
  ptag_t entry_tag[$];
  logic [KEY_W-1:0] entry_key[$];
  logic [RUN_LEN_W-1:0] entry_offset[$];
  logic entry_eot[$];
  int tile_size;

  // Lines of the job: in use, and returned by a read with req_free
  bit line_used[LINES];
  bit line_freed[LINES];
  int lines_in_job;
  int lines_freed;

  // Payload byte of a staged line
  function automatic logic [7:0] line_byte(logic [PTAG_LINE_W-1:0] line_number, int b);
    int unsigned h;
    h = data_seed ^ (32'(line_number) * 32'h9E37_79B1) ^ (b * 32'hC2B2_AE35);
    h = h ^ (h >> 15);
    h = h * 32'h2C1B_3C6D;
    h = h ^ (h >> 12);
    return h[7:0];
  endfunction

  // Behavioural tree: entries appear tree_lat cycles after their grant
  int   grant_time[$];
  int   sent;
  logic feeding;

  always @(posedge clk) begin
    if (!rst_n || job.flush) begin
      tree.valid <= 1'b0;
      grant_time.delete();
    end else begin
      tree.valid <= 1'b0;
      tree.fin   <= 1'b0;
      tree.eot   <= 1'b0;
      tree.key   <= '0;
      tree.bad   <= 1'b0;
      if (tree.req) begin
        grant_time.push_back(cycle);
      end
      if (feeding && sent <= total && grant_time.size() > 0
          && grant_time[0] + tree_lat <= cycle && $urandom_range(
              99
          ) >= tree_gap) begin
        void'(grant_time.pop_front());
        tree.valid <= 1'b1;
        tree.bad   <= damaged_entry >= 0 && sent >= damaged_entry;
        if (sent == total) begin
          tree.fin <= 1'b1;
          tree.run <= '0;
          tree.tag <= '0;
        end else begin
          tree.run <= entry_run[sent];
          tree.tag <= entry_tag[sent];
          tree.key <= entry_key[sent];
          tree.eot <= entry_eot[sent];
        end

        // Give an uncorrectable key slot a wrong tag and key. The job engine's stop for the
        // tree's report reaches the assembler no later than the entry itself.
        if (sent == key_ecc_entry) begin
          tree.tag <= key_ecc_tag;
          tree.key <= ~entry_key[sent];
          job.stop <= 1'b1;
        end
        sent <= sent + 1;
      end
    end
  end

  // Behavioural staging: the requested line, PAYLOAD_RD_LAT cycles later
  logic [PAYLOAD_RD_LAT-2:0] req_valid_q;
  logic [PTAG_LINE_W-1:0] req_line_q[PAYLOAD_RD_LAT-1];
  int req_index_q[PAYLOAD_RD_LAT-1];
  int requested;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_q <= '0;
      pay.rsp_valid <= 1'b0;
      requested <= 0;
    end else begin
      req_valid_q <= {req_valid_q[PAYLOAD_RD_LAT-3:0], pay.req_valid};
      req_line_q[0] <= pay.req_line;
      req_index_q[0] <= requested;
      for (int i = 1; i < PAYLOAD_RD_LAT - 1; i++) begin
        req_line_q[i]  <= req_line_q[i-1];
        req_index_q[i] <= req_index_q[i-1];
      end
      pay.rsp_valid <= req_valid_q[PAYLOAD_RD_LAT-2];
      for (int b = 0; b < 64; b++) begin
        pay.rsp_data[8*b+:8] <= line_byte(req_line_q[PAYLOAD_RD_LAT-2], b);
      end
      pay.rsp_err <= 1'b0;
      if (req_valid_q[PAYLOAD_RD_LAT-2] && req_index_q[PAYLOAD_RD_LAT-2] == bad_entry) begin
        pay.rsp_err <= 1'b1;
      end
      if (pay.req_valid) begin
        check_request();
        requested <= requested + 1;
      end
    end
  end

  task automatic check_request();
    if (requested >= total) begin
      $display("ERROR payload request %0d beyond the %0d entries", requested, total);
      errors++;
      return;
    end
    if (pay.req_run != entry_run[requested] || pay.req_line != entry_tag[requested].line
        || pay.req_pos != entry_tag[requested].pos || pay.req_free != entry_tag[requested].last) begin
      $display("ERROR payload request %0d: run %0d line %0d pos %0d free %0b, expected %0d %0d %0d %0b",
               requested, pay.req_run, pay.req_line, pay.req_pos, pay.req_free,
               entry_run[requested], entry_tag[requested].line, entry_tag[requested].pos,
               entry_tag[requested].last);
      errors++;
    end
    if (pay.req_offset != entry_offset[requested]) begin
      $display("ERROR payload request %0d of run %0d: offset %0d, expected %0d", requested,
               pay.req_run, pay.req_offset, entry_offset[requested]);
      errors++;
    end
    if (!line_used[pay.req_line] || line_freed[pay.req_line]) begin
      $display("ERROR payload request %0d reads line %0d, which is %s", requested, pay.req_line,
               line_used[pay.req_line] ? "already returned" : "not in use");
      errors++;
    end
    if (pay.req_free && line_used[pay.req_line] && !line_freed[pay.req_line]) begin
      line_freed[pay.req_line] = 1'b1;
      lines_freed++;
    end
  endtask

  // Line sink with random stalls, checking every field
  int line_index;
  int checked;
  int eos_count;
  int first_pop;
  int first_count;
  int last_pop;

  always @(posedge clk) begin
    if (!rst_n) begin
      line.ready <= 1'b0;
    end else begin
      line.ready <= $urandom_range(99) >= sink_stall;
    end
  end

  always @(posedge clk) begin
    if (rst_n && line.valid && line.ready) begin
      if (line.eos) begin
        eos_count++;
        if (checked != total) begin
          $display("ERROR eos after %0d of %0d entries", checked, total);
          errors++;
        end
      end else begin
        check_line();
      end
      if (first_pop < 0) begin
        first_pop   = cycle;
        first_count = int'(line.count);
      end
      last_pop = cycle;
    end
  end

  task automatic check_line();
    int per_line;
    int bytes;
    int expected_count;
    logic expected_bad;
    logic [AXI_STRB_W-1:0] expected_strb;
    per_line = int'(entries_per_beat(esz));
    bytes = int'(entry_bytes(esz));
    expected_count = total - checked < per_line ? total - checked : per_line;
    expected_bad = 1'b0;
    expected_strb = '0;
    if (int'(line.count) != expected_count) begin
      $display("ERROR line %0d holds %0d entries, expected %0d", line_index, line.count,
               expected_count);
      errors++;
      expected_count = int'(line.count);
    end
    for (int e = 0; e < expected_count && checked + e < total; e++) begin
      int n;
      n = checked + e;
      for (int b = 0; b < bytes; b++) begin
        logic [7:0] want;
        want = line_byte(entry_tag[n].line, int'(entry_tag[n].pos) * bytes + b);
        expected_strb[e*bytes+b] = 1'b1;
        if (damaged_entry >= 0 && n >= damaged_entry) begin
          continue;
        end
        if (line.data[8*(e*bytes+b)+:8] !== want) begin
          $display("ERROR line %0d entry %0d byte %0d is %h, expected %h", line_index, e, b,
                   line.data[8*(e*bytes+b)+:8], want);
          errors++;
          break;
        end
      end
      if (line.runs[e] != MAX_RUN_W'(entry_run[n])) begin
        $display("ERROR line %0d entry %0d run %0d, expected %0d", line_index, e, line.runs[e],
                 entry_run[n]);
        errors++;
      end
      if (line.offsets[e] != entry_offset[n]) begin
        $display("ERROR line %0d entry %0d offset %0d, expected %0d", line_index, e,
                 line.offsets[e], entry_offset[n]);
        errors++;
      end
      if (e == expected_count - 1 && line.key != KEY_W_DEF'(entry_key[n])) begin
        $display("ERROR line %0d key %h, expected %h", line_index, line.key, entry_key[n]);
        errors++;
      end
      if (e == expected_count - 1 && line.eot != entry_eot[n]) begin
        $display("ERROR line %0d tile end %0b, expected %0b", line_index, line.eot, entry_eot[n]);
        errors++;
      end
      if (n == bad_entry || n == lost_entry || (damaged_entry >= 0 && n >= damaged_entry)) begin
        expected_bad = 1'b1;
      end
    end
    if (line.strb != expected_strb) begin
      $display("ERROR line %0d strobes %h, expected %h", line_index, line.strb, expected_strb);
      errors++;
    end
    if (line.bad != expected_bad) begin
      $display("ERROR line %0d bad %0b, expected %0b", line_index, line.bad, expected_bad);
      errors++;
    end
    checked += expected_count;
    if (line.last != (line_index % 4 == 3 || checked == total)) begin
      $display("ERROR line %0d last %0b", line_index, line.last);
      errors++;
    end
    line_index++;
  endtask

  // Count entries taken from the tree
  int taken;
  always @(posedge clk) begin
    if (rst_n && evt.out_entry) begin
      taken++;
    end
  end

  // Count-table faults: corrected words, and the fault reports
  localparam logic [RUN_LEN_W-1:0] FLIP_MASK = RUN_LEN_W'((1 << 3) | (1 << 17));

  int fixed_count;
  int err_count;
  err_t first_err;

  always @(posedge clk) begin
    if (rst_n && dut.count_fixed) begin
      fixed_count++;
    end
    if (rst_n && err.err.valid) begin
      if (err_count == 0) begin
        first_err = err.err;
      end
      err_count++;
    end
  end

  // Flip one or two count bits of a run's stored word before its first entry reads it
  task automatic flip_count(input logic [LEVELS-1:0] run, input int bits);
    dut.u_counts.g_model.mem[run][3] ^= 1'b1;
    if (bits > 1) begin
      dut.u_counts.g_model.mem[run][17] ^= 1'b1;
    end
    $display("flipped %0d of the count bits of run %0d", bits, run);
  endtask

  // Run loads: the seed of every run in a merge job, or ignored ones during run formation
  logic [RUN_LEN_W-1:0] seed_of[RUNS];
  logic [LEVELS-1:0] load_queue[$];
  int noise_loads;

  always @(posedge clk) begin
    if (!rst_n || job.flush) begin
      load.valid <= 1'b0;
      load.ready <= 1'b0;
    end else begin
      load.ready <= $urandom_range(3) != 0;
      if (load.valid && load.ready) begin
        load.valid <= 1'b0;
      end
      if ((!load.valid || load.ready) && load_queue.size() > 0 && $urandom_range(3) != 0) begin
        load.valid <= 1'b1;
        load.run   <= load_queue[0];
        load.first <= seed_of[load_queue[0]];
        void'(load_queue.pop_front());
      end else if ((!load.valid || load.ready) && noise_loads > 0 && $urandom_range(3) == 0) begin
        noise_loads <= noise_loads - 1;
        load.valid  <= 1'b1;
        load.run    <= LEVELS'($urandom);
        load.first  <= RUN_LEN_W'($urandom);
      end
    end
  end

  always_comb begin
    load.base = '0;
    load.length = '0;
    load.arrived = '0;
  end

  // Build the entries of a job. Runs come from a pool of run_pool runs (all runs when 0), and each
  // line's entries leave in a random order within a window of the given size. Offsets count
  // each run's entries in output order from its seed, or in run formation each leaf's entries
  // within the tile.
  task automatic build_entries(input int entries, input int run_pool, input int window,
                               input bit seeded);
    int per_line;
    int count_of[int];
    int leaf_count[string];
    int tile;
    int order[$];
    logic [LEVELS-1:0] pool[$];
    per_line = int'(entries_per_beat(esz));
    entry_run.delete();
    entry_tag.delete();
    entry_key.delete();
    entry_offset.delete();
    entry_eot.delete();
    foreach (line_used[l]) begin
      line_used[l]  = 1'b0;
      line_freed[l] = 1'b0;
    end
    lines_in_job = 0;
    lines_freed = 0;
    for (int r = 0; r < RUNS; r++) begin
      seed_of[r] = seeded ? RUN_LEN_W'($urandom_range(100000)) : '0;
    end
    for (int i = 0; i < (run_pool == 0 ? 64 : run_pool); i++) begin
      pool.push_back(LEVELS'($urandom));
    end

    // Lines in sequence, some of them short, each of one run
    while (entry_run.size() < entries) begin
      logic [PTAG_LINE_W-1:0] number;
      logic [LEVELS-1:0] run;
      int used;
      do begin
        number = PTAG_LINE_W'($urandom);
      end while (line_used[number]);
      line_used[number] = 1'b1;
      lines_in_job++;
      run = run_pool == 0 ? LEVELS'($urandom) : pool[$urandom_range(pool.size() - 1)];
      used = $urandom_range(3) == 0 ? 1 + $urandom_range(per_line - 1) : per_line;
      for (int p = 0; p < used && entry_run.size() < entries; p++) begin
        ptag_t tag;
        tag.line = number;
        tag.pos  = PTAG_POS_W'(per_line - used + p);
        tag.last = 1'b0;
        entry_run.push_back(run);
        entry_tag.push_back(tag);
        entry_key.push_back({4'($urandom), 64'({$urandom, $urandom}),
                             64'({$urandom, $urandom})});
      end
    end

    // Shuffle within windows
    for (int i = 0; i < entries; i++) begin
      order.push_back(i);
    end
    for (int i = 0; i + 1 < entries; i++) begin
      int j;
      int t;
      j = i + $urandom_range(window - 1);
      if (j < entries) begin
        t = order[i];
        order[i] = order[j];
        order[j] = t;
      end
    end
    begin
      logic [LEVELS-1:0] runs_in[$];
      ptag_t tags_in[$];
      runs_in = entry_run;
      tags_in = entry_tag;
      for (int i = 0; i < entries; i++) begin
        entry_run[i] = runs_in[order[i]];
        entry_tag[i] = tags_in[order[i]];
      end
    end

    // Tile ends, and in run formation up to four entries of a leaf per tile in its tree half
    for (int i = 0; i < entries; i++) begin
      entry_eot.push_back(tile_size > 0 && (i % tile_size == tile_size - 1 || i == entries - 1));
    end
    if (runform) begin
      int lane_base;
      lane_base = $urandom_range(2 ** (LEVELS - 1) - 1);
      for (int first = 0; first < entries; first += tile_size) begin
        int lanes[$];
        for (int k = 0; k < tile_size && first + k < entries; k++) begin
          lanes.push_back(k / 4);
        end
        lanes.shuffle();
        for (int k = 0; k < lanes.size(); k++) begin
          entry_run[first+k] = {1'((first / tile_size) % 2), (LEVELS - 1)'(lane_base + lanes[k])};
        end
      end
    end

    // The last read of every line returns it
    begin
      bit seen[int];
      for (int i = entries - 1; i >= 0; i--) begin
        entry_tag[i].last = !seen.exists(int'(entry_tag[i].line));
        seen[int'(entry_tag[i].line)] = 1'b1;
      end
    end

    // Offsets: each run counts from its seed, and a run-formation leaf from 0 in every tile
    tile = 0;
    for (int i = 0; i < entries; i++) begin
      string leaf;
      if (runform) begin
        leaf = $sformatf("%0d/%0d", entry_run[i], tile);
        if (!leaf_count.exists(leaf)) begin
          leaf_count[leaf] = 0;
        end
        entry_offset.push_back(RUN_LEN_W'(leaf_count[leaf]));
        leaf_count[leaf]++;
      end else begin
        if (!count_of.exists(int'(entry_run[i]))) begin
          count_of[int'(entry_run[i])] = int'(seed_of[entry_run[i]]);
        end
        entry_offset.push_back(RUN_LEN_W'(count_of[int'(entry_run[i])]));
        count_of[int'(entry_run[i])]++;
      end
      if (entry_eot[i]) begin
        tile++;
      end
    end
  endtask

  // Pick the run of the entry a third of the way in. After a double flip the run counts on
  // from the seed with both bits flipped, and the line of its first entry leaves bad.
  task automatic pick_flip(input int bits, output logic [LEVELS-1:0] run);
    logic [RUN_LEN_W-1:0] count;
    run = entry_run[total/3];
    count = seed_of[run] ^ FLIP_MASK;
    foreach (entry_run[i]) begin
      if (entry_run[i] == run) begin
        if (lost_entry < 0 && bits > 1) begin
          lost_entry = i;
        end
        if (bits > 1) begin
          entry_offset[i] = count;
          count++;
        end
      end
    end
  endtask

  // A single flip is corrected and seen once, a double flip is reported once with the run
  task automatic check_count_faults(input string name, input int bits, input logic [LEVELS-1:0] run);
    int want_fixed;
    int want_err;
    want_fixed = bits == 1 ? 1 : 0;
    want_err = bits > 1 ? 1 : 0;
    if (fixed_count != want_fixed || err_count != want_err) begin
      $display("ERROR job %s: %0d corrected count words and %0d fault reports, expected %0d and %0d",
               name, fixed_count, err_count, want_fixed, want_err);
      errors++;
    end
    if (err_count > 0 && (first_err.unit != UNIT_OUT || first_err.code != ERR_OFFSET_ECC
        || first_err.run != 32'(run) || first_err.offset != 32'hFFFF_FFFF)) begin
      $display("ERROR job %s: fault unit %0d code %h run %0d offset %h, expected %0d %h %0d ffffffff",
               name, first_err.unit, first_err.code, first_err.run, first_err.offset, UNIT_OUT,
               ERR_OFFSET_ECC, run);
      errors++;
    end
  endtask

  task automatic start_job(input logic [1:0] size, input logic rf);
    wait (job.out_idle);
    @(posedge clk);
    job.cfg <= '0;
    job.cfg.esz <= size;
    job.cfg.opcode <= rf ? OP_RUNFORM : OP_MERGE;
    job.start <= 1'b1;
    @(posedge clk);
    job.start <= 1'b0;
  endtask

  // Load every run of a merge job with its seed, as the job engine does before any entry
  task automatic load_runs();
    bit used[int];
    foreach (entry_run[i]) begin
      used[int'(entry_run[i])] = 1'b1;
    end
    foreach (used[r]) begin
      load_queue.push_back(LEVELS'(r));
    end
    while (load_queue.size() > 0 || load.valid) begin
      @(posedge clk);
    end
  endtask

  task automatic run_job(input logic [1:0] size, input int entries, input int gap, input int stall,
                         input int bad, input string name, input string measure,
                         input int run_pool = 0, input int window = 16, input bit seeded = 1'b0,
                         input bit rf = 1'b0, input int flip_bits = 0,
                         input int damaged = -1);
    int start_cycle;
    int want_reads;
    int want_freed;
    logic [LEVELS-1:0] flip_run;
    esz = size;
    runform = rf;
    total = entries;
    tree_gap = gap;
    sink_stall = stall;
    bad_entry = bad;
    damaged_entry = damaged;
    data_seed = $urandom;
    build_entries(entries, run_pool, window, seeded);
    lost_entry = -1;
    fixed_count = 0;
    err_count = 0;
    if (flip_bits > 0) begin
      pick_flip(flip_bits, flip_run);
    end
    line_index = 0;
    checked = 0;
    first_pop = -1;
    eos_count = 0;
    taken = 0;
    requested = 0;
    sent = 0;
    $display("job %s: %0d entries of %0d bytes, %0d lines, runs %s, %s, tree latency %0d, gaps %0d%%, sink stalls %0d%%",
             name, entries, entry_bytes(size), lines_in_job,
             run_pool == 0 ? "random" : $sformatf("from %0d", run_pool),
             rf ? "run formation" : seeded ? "seeded" : "fresh", tree_lat, gap, stall);

    start_job(size, rf);
    start_cycle = cycle;
    if (rf) begin
      noise_loads = 200;
    end else begin
      load_runs();
    end
    if (flip_bits > 0) begin
      repeat (3) @(posedge clk);
      flip_count(flip_run, flip_bits);
    end
    feeding <= 1'b1;
    while (eos_count == 0) begin
      @(posedge clk);
    end
    feeding <= 1'b0;
    noise_loads = 0;
    repeat (4) @(posedge clk);
    wait (job.out_idle);
    if (checked != total || eos_count != 1 || taken != total) begin
      $display("ERROR job %s: %0d entries checked, %0d eos, %0d taken", name, checked, eos_count,
               taken);
      errors++;
    end
    // Entries from a tree parity fault on read no line and return none
    want_reads = damaged < 0 ? total : damaged;
    want_freed = 0;
    for (int i = 0; i < want_reads; i++) begin
      want_freed += int'(entry_tag[i].last);
    end
    if (requested != want_reads || lines_freed != want_freed) begin
      $display("ERROR job %s: %0d payload reads and %0d of %0d lines returned, expected %0d and %0d",
               name, requested, lines_freed, lines_in_job, want_reads, want_freed);
      errors++;
    end
    check_count_faults(name, flip_bits, flip_run);
    if (measure != "") begin
      real rate;
      rate = real'(total - first_count) / real'(last_pop - first_pop);
      $display("MEASURE %s %0.4f entries/cycle (target >= 0.99)", measure, rate);
      if (rate < 0.99) begin
        $display("ERROR %s below target", measure);
        errors++;
      end
    end
    job.flush <= 1'b1;
    @(posedge clk);
    job.flush <= 1'b0;
    @(posedge clk);
    $display("job %s done after %0d cycles, %0d lines out", name, cycle - start_cycle, line_index);
  endtask

  // Stop in the middle and check the unit drains
  task automatic stop_job();
    int wait_cycles;
    esz = ESZ_64;
    runform = 1'b0;
    total = 3000;
    tree_gap = 0;
    sink_stall = 50;
    bad_entry = -1;
    lost_entry = -1;
    damaged_entry = -1;
    data_seed = $urandom;
    build_entries(total, 0, 8, 1'b0);
    line_index = 0;
    checked = 0;
    requested = 0;
    sent = 0;
    $display("job stop: stop after 200 cycles of a 3000-entry job");
    start_job(ESZ_64, 1'b0);
    load_runs();
    feeding <= 1'b1;
    repeat (200) @(posedge clk);
    job.stop <= 1'b1;
    wait_cycles = 0;
    while (!job.out_idle && wait_cycles < 2000) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (!job.out_idle) begin
      $display("ERROR out_idle not reached after stop");
      errors++;
    end
    feeding <= 1'b0;
    repeat (20) @(posedge clk);
    if (tree.req) begin
      $display("ERROR tree requests continue after stop");
      errors++;
    end
    job.stop  <= 1'b0;
    job.flush <= 1'b1;
    @(posedge clk);
    job.flush <= 1'b0;
    @(posedge clk);
    $display("job stop: idle %0d cycles after stop, %0d entries read", wait_cycles, requested);
  endtask

  // An uncorrectable key slot in entry k, whose tag names a later entry's line with its last flag
  task automatic key_ecc_job(input logic [1:0] size, input int entries, input int k);
    int want_freed;
    int later;
    esz = size;
    runform = 1'b0;
    total = entries;
    tree_gap = 10;
    sink_stall = 20;
    bad_entry = -1;
    lost_entry = -1;
    damaged_entry = -1;
    data_seed = $urandom;
    build_entries(entries, 0, 8, 1'b1);
    later = k + 1;
    while (later < entries - 1
           && !(entry_tag[later].last && entry_tag[later].line != entry_tag[k].line)) begin
      later++;
    end
    key_ecc_tag = entry_tag[later];
    line_index = 0;
    checked = 0;
    first_pop = -1;
    eos_count = 0;
    taken = 0;
    requested = 0;
    sent = 0;
    fixed_count = 0;
    err_count = 0;
    $display("job key_ecc%0d: %0d entries of %0d bytes, entry %0d carries the tag of entry %0d (line %0d)",
             entry_bytes(size), entries, entry_bytes(size), k, later, key_ecc_tag.line);
    start_job(size, 1'b0);
    load_runs();
    key_ecc_entry = k;
    feeding <= 1'b1;
    wait (job.stop);
    repeat (4) @(posedge clk);
    wait (job.out_idle);
    feeding <= 1'b0;
    repeat (20) @(posedge clk);

    // Nothing from the damaged entry on is read, returned or written
    want_freed = 0;
    for (int i = 0; i < k; i++) begin
      want_freed += int'(entry_tag[i].last);
    end
    if (taken != k || requested != k || lines_freed != want_freed) begin
      $display("ERROR job key_ecc: %0d taken, %0d payload reads, %0d lines returned, expected %0d, %0d and %0d",
               taken, requested, lines_freed, k, k, want_freed);
      errors++;
    end
    if (checked > k || eos_count != 0 || err_count != 0 || tree.req) begin
      $display("ERROR job key_ecc: %0d entries written, %0d eos, %0d faults, tree req %0b",
               checked, eos_count, err_count, tree.req);
      errors++;
    end
    key_ecc_entry = -1;
    job.stop  <= 1'b0;
    job.flush <= 1'b1;
    @(posedge clk);
    job.flush <= 1'b0;
    @(posedge clk);
    $display("job key_ecc%0d: %0d entries read and %0d written before the stop", entry_bytes(size),
             requested, checked);
  endtask

  initial begin
    void'($urandom(32'd11));
    job.start = 1'b0;
    job.stop = 1'b0;
    job.flush = 1'b0;
    job.cfg = '0;
    feeding = 1'b0;
    bad_entry = -1;
    lost_entry = -1;
    damaged_entry = -1;
    key_ecc_entry = -1;
    total = 0;
    tile_size = 0;
    noise_loads = 0;
    runform = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    $display("checking rate with a ready sink");
    run_job(ESZ_16, 8000, 0, 0, -1, "rate16", "out_rate_16b");
    run_job(ESZ_32, 8000, 0, 0, -1, "rate32", "out_rate_32b");
    run_job(ESZ_64, 8000, 0, 0, -1, "rate64", "out_rate_64b");

    $display("checking random entries under backpressure");
    for (int i = 0; i < 9; i++) begin
      tree_lat = 2 + $urandom_range(10);
      run_job(2'(i % 3), 500 + $urandom_range(400), $urandom_range(40), 10 + $urandom_range(60), -1,
              $sformatf("random%0d", i), "", i % 2 == 0 ? 0 : 1 + $urandom_range(6),
              1 + $urandom_range(20), i % 3 != 1);
    end

    tree_lat = 8;
    $display("checking back-to-back entries of one run, with and without seeds");
    run_job(ESZ_16, 600, 0, 0, -1, "one_run16", "", 1, 1, 1'b1);
    run_job(ESZ_64, 600, 0, 0, -1, "one_run64", "", 1, 1, 1'b0);
    run_job(ESZ_32, 1200, 0, 0, -1, "two_runs32", "", 2, 3, 1'b1);
    run_job(ESZ_16, 1200, 30, 40, -1, "three_runs16", "", 3, 6, 1'b1);

    $display("checking short final bursts");
    run_job(ESZ_16, 13, 20, 30, -1, "short16", "");
    run_job(ESZ_32, 7, 20, 30, -1, "short32", "");
    run_job(ESZ_64, 5, 20, 30, -1, "short64", "");
    run_job(ESZ_16, 1, 0, 0, -1, "single16", "");

    $display("checking a fin with no entries");
    run_job(ESZ_16, 0, 0, 0, -1, "empty", "");

    $display("checking an uncorrectable payload word");
    run_job(ESZ_16, 100, 10, 20, 37, "payerr16", "");
    run_job(ESZ_64, 100, 10, 20, 64, "payerr64", "");

    $display("checking entries from a tree parity fault on");
    run_job(ESZ_16, 300, 10, 20, -1, "damaged16", "", 0, 16, 1'b0, 1'b0, 0, 121);
    run_job(ESZ_64, 200, 0, 0, -1, "damaged64", "", 0, 16, 1'b1, 1'b0, 0, 50);

    $display("checking an uncorrectable key slot, stopped no later than its entry arrives");
    key_ecc_job(ESZ_16, 400, 157);
    key_ecc_job(ESZ_64, 200, 61);

    $display("checking single and double bit flips in the count table");
    run_job(ESZ_16, 400, 10, 20, -1, "count_fix16", "", 4, 4, 1'b1, 1'b0, 1);
    run_job(ESZ_64, 300, 0, 0, -1, "count_fix_one_run64", "", 1, 1, 1'b1, 1'b0, 1);
    run_job(ESZ_32, 400, 10, 20, -1, "count_lost32", "", 4, 4, 1'b1, 1'b0, 2);
    run_job(ESZ_16, 300, 0, 0, -1, "count_lost_one_run16", "", 1, 1, 1'b1, 1'b0, 2);

    $display("checking run-formation tile ends and leaf offsets, loads ignored");
    tile_size = 8;
    run_job(ESZ_16, 100, 10, 20, -1, "tiles16", "", 4, 8, 1'b0, 1'b1);
    tile_size = 6;
    run_job(ESZ_32, 61, 10, 20, -1, "tiles32", "", 3, 6, 1'b0, 1'b1);
    tile_size = 3;
    run_job(ESZ_64, 40, 10, 20, -1, "tiles64", "", 2, 3, 1'b0, 1'b1);
    tile_size = 16;
    run_job(ESZ_16, 400, 0, 0, -1, "tiles16_fast", "", 4, 16, 1'b0, 1'b1);
    tile_size = 0;

    stop_job();

    $display("checking a job after the stop");
    run_job(ESZ_32, 300, 10, 20, -1, "after_stop", "", 0, 16, 1'b1);

    if (errors == 0) begin
      $display("PASS tb_out_asm");
    end else begin
      $display("FAIL tb_out_asm: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
