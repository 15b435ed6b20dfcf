// Run former testbench

module tb_run_former #(
    parameter int unsigned LEVELS = 8
);
  import ibs_pkg::*;

  localparam int unsigned KEY_W = 132;
  localparam int unsigned GROUPS = 64;
  localparam int unsigned RUNS = 1 << LEVELS;
  localparam int unsigned HALF_LEAVES = RUNS / 2;
  localparam int unsigned TILE = 4 * HALF_LEAVES;
  localparam int unsigned GRP_W = LEVELS - 3;
  localparam int unsigned LOC_W = PTAG_LINE_W + PTAG_POS_W;
  localparam int unsigned CW_W = KEY_W + LOC_W + ibs_secded_pkg::chk_bits(KEY_W + LOC_W);
  localparam int unsigned STALL_LIMIT = 40000;
  localparam int unsigned IDLE_BOUND = 40;
  localparam int unsigned SWEEP_IDLE_BOUND = 4;
  localparam logic [AXI_ADDR_W-1:0] SRC = 48'h0000_1234_5000;

  typedef logic [KEY_W-1:0] key_t;
  typedef logic [TAG_W-1:0] tag_t;

  // Chunk on its way from memory
  typedef struct {
    int pos;
    int leaf;
    int length;
    longint due;
    bit retry;
    int flip;
    int flip_slot;
  } chunk_t;

  // Beat or chunk event due in a cycle
  typedef struct {
    bit is_chunk;
    int leaf;
    int beat;
    int length;
    key_t key[4];
    tag_t tag[4];
    int flip;
    int flip_slot;
    int pos;
    longint due;
  } event_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic was_reset = 1'b1;
  logic root_eot;
  evt_t evt;

  ibs_job_if job ();
  ibs_rf_if #(
      .RUN_W(LEVELS),
      .KEY_W(KEY_W)
  ) rf ();
  ibs_run_load_if #(.RUN_W(LEVELS)) load ();
  ibs_err_if err ();

  always #5 clk = !clk;

  ibs_run_former #(
      .LEVELS(LEVELS),
      .KEY_W (KEY_W),
      .GROUPS(GROUPS)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .job     (job),
      .rf      (rf),
      .load    (load),
      .root_eot(root_eot),
      .err     (err),
      .evt     (evt)
  );

  // Job under test
  int n_entries;
  int esz;
  int tiles_done;
  int ktiles;
  key_t in_key[];
  bit running;
  bit stopping;
  longint now = 0;
  longint last_progress;
  int errors = 0;

  // Memory and staging model settings
  int ready_pct;
  int delay_max;
  int root_delay_max;
  int retry_pct;
  int flip_chunk;
  int flip_bits;
  int flip_slot;
  bit flip_loc;

  // Memory and staging model state
  int next_pos;
  chunk_t pending[$];
  event_t beats[$];
  event_t chunk_events[$];
  int line_base;

  // Tree model state
  key_t slots[];
  tag_t slot_tags[];
  bit wrote[];
  int leaf_chunks[];
  bit leaf_done[];
  int placed[];
  int tiles_checked;
  int leaves_finished;
  int root_tiles;
  longint root_due;
  int corrections;
  int faults;
  int tags_checked;
  int lines_returned;
  err_t fault;

  // Sweep and stop state
  int empty_leaves[2];
  longint stop_at;
  longint idle_since;
  int empties_after_stop;
  int idle_bound;

  function automatic void fail(string text);
    errors++;
    if (errors < 20) $display("ERROR %0d: %s", now, text);
  endfunction

  function automatic int tile_entries(int k);
    int low = (tiles_done + k) * TILE;
    if (k < 0 || k >= ktiles) return 0;
    return n_entries - low < int'(TILE) ? n_entries - low : TILE;
  endfunction

  // Count the entries from the job's first tile to the end of the input
  function automatic int formed_entries();
    int left = n_entries - tiles_done * int'(TILE);
    return left > 0 ? left : 0;
  endfunction

  function automatic int beats_of(int size);
    return size == 0 ? 1 : size == 1 ? 2 : 4;
  endfunction

  // Staging line and position in the line of an input entry. Every beat has its own line, and the
  // odd stride keeps the lines of nearby beats apart.
  function automatic tag_t payload_tag(int pos);
    int per_line = 4 >> esz;
    tag_t tag;
    tag[TAG_W-1] = 1'b0;
    tag[LOC_W-1:PTAG_POS_W] = PTAG_LINE_W'(line_base + 37 * (pos / per_line));
    tag[PTAG_POS_W-1:0] = PTAG_POS_W'(pos % per_line);
    return tag;
  endfunction

  // Key of a given mode: wide random, small alphabet, or all equal
  function automatic key_t make_key(int mode);
    case (mode)
      0: return {$urandom, $urandom, $urandom, $urandom, $urandom};
      1: return key_t'($urandom_range(5)) << 100 | key_t'($urandom_range(1));
      default: return key_t'(7) << 64;
    endcase
  endfunction

  // Stable order of a group: input positions sorted on (key, position)
  function automatic void group_order(int low, int count, output int order[16]);
    bit used[16];
    for (int i = 0; i < 16; i++) used[i] = 0;
    for (int k = 0; k < count; k++) begin
      int best = -1;
      for (int i = 0; i < count; i++) begin
        if (!used[i] && (best < 0 || in_key[low+i] < in_key[low+best])) best = i;
      end
      used[best] = 1;
      order[k]   = best;
    end
  endfunction

  // Compare a finished tile with the stable sort of each group. Each key must carry its payload
  // tag, and the last key of the group's sorted order from each line returns that line.
  function automatic void check_tile(int k);
    int low = (tiles_done + k) * TILE;
    int count = tile_entries(k);
    int half = k % 2;
    int key_half = (k / 2) % 2;
    for (int g = 0; g * 16 < count; g++) begin
      int order[16];
      int in_group = count - 16 * g < 16 ? count - 16 * g : 16;
      group_order(low + 16 * g, in_group, order);
      for (int i = 0; i < in_group; i++) begin
        int   leaf = half * HALF_LEAVES + 4 * g + i / 4;
        key_t seen = slots[8*leaf+4*key_half+i%4];
        tag_t seen_tag = slot_tags[8*leaf+4*key_half+i%4];
        tag_t want_tag = payload_tag(low + 16 * g + order[i]);
        want_tag[TAG_W-1] = 1'b1;
        for (int j = i + 1; j < in_group; j++) begin
          tag_t other = payload_tag(low + 16 * g + order[j]);
          if (other[LOC_W-1:PTAG_POS_W] == want_tag[LOC_W-1:PTAG_POS_W]) want_tag[TAG_W-1] = 1'b0;
        end
        if (seen_tag != want_tag) begin
          fail($sformatf(
               "tile %0d group %0d rank %0d: tag line %0d pos %0d last %0b, expected %0d %0d %0b",
               k,
               g,
               i,
               seen_tag[LOC_W-1:PTAG_POS_W],
               seen_tag[PTAG_POS_W-1:0],
               seen_tag[TAG_W-1],
               want_tag[LOC_W-1:PTAG_POS_W],
               want_tag[PTAG_POS_W-1:0],
               want_tag[TAG_W-1]
               ));
        end
        tags_checked++;
        if (want_tag[TAG_W-1]) lines_returned++;
        if (seen != in_key[low+16*g+order[i]]) begin
          fail($sformatf(
               "tile %0d group %0d rank %0d: key %h, expected %h (position %0d)",
               k,
               g,
               i,
               seen,
               in_key[low+16*g+order[i]],
               order[i]
               ));
        end
      end
    end
  endfunction

  // Leaf chunk announced to the tree
  function automatic void take_avail();
    int leaf = int'(rf.avail_run);
    int half = leaf / HALF_LEAVES;
    int lane = leaf % HALF_LEAVES;
    int k;
    int expect_count;
    bit expect_last;
    if (leaf_done[leaf]) fail($sformatf("leaf %0d announced after its last chunk", leaf));
    if (rf.avail_count == 0) begin
      if (!rf.avail_last || rf.avail_eot) fail($sformatf("empty leaf %0d without last", leaf));
      if (tile_entries(half) > 4 * lane) fail($sformatf("leaf %0d is used but was finished", leaf));
      if (stop_at >= 0 && now > stop_at) empties_after_stop++;
      empty_leaves[half]++;
      leaf_done[leaf] = 1;
      leaves_finished++;
      return;
    end
    k = half + 2 * leaf_chunks[leaf];
    expect_count = tile_entries(k) - 4 * lane;
    if (expect_count > 4) expect_count = 4;
    expect_last = tile_entries(k + 2) <= 4 * lane;
    if (expect_count <= 0) begin
      fail($sformatf("leaf %0d announced for tile %0d that does not reach it", leaf, k));
      return;
    end
    if (!wrote[leaf]) fail($sformatf("leaf %0d announced without a key write", leaf));
    if (k >= 2 && root_tiles < k - 1) begin
      fail($sformatf("tile %0d announced before tile %0d left the root", k, k - 2));
    end
    if (int'(rf.avail_count) != expect_count || !rf.avail_eot || rf.avail_last != expect_last ||
        int'(rf.avail_first) != 4 * ((k / 2) % 2)) begin
      fail($sformatf(
           "leaf %0d tile %0d: count %0d first %0d last %0d eot %0d",
           leaf,
           k,
           rf.avail_count,
           rf.avail_first,
           rf.avail_last,
           rf.avail_eot
           ));
    end
    leaf_chunks[leaf]++;
    leaf_done[leaf] = rf.avail_last;
    leaves_finished += int'(rf.avail_last);
    placed[k] += expect_count;
    if (placed[k] == tile_entries(k)) begin
      check_tile(k);
      tiles_checked++;
    end
  endfunction

  // Start a job and clear the models
  task automatic start_job(int entries, int size, int done, int mode);
    n_entries = entries;
    esz = size;
    tiles_done = done;
    ktiles = (entries + TILE - 1) / TILE - done;
    in_key = new[entries];
    foreach (in_key[i]) in_key[i] = make_key(mode);
    line_base = $urandom_range(2 ** PTAG_LINE_W - 1);
    slots = new[8 * RUNS];
    slot_tags = new[8 * RUNS];
    wrote = new[RUNS];
    leaf_chunks = new[RUNS];
    leaf_done = new[RUNS];
    placed = new[ktiles + 2];
    foreach (placed[i]) placed[i] = 0;
    for (int r = 0; r < RUNS; r++) begin
      leaf_chunks[r] = 0;
      leaf_done[r] = 0;
      wrote[r] = 0;
    end
    next_pos = done * TILE;
    pending.delete();
    beats.delete();
    chunk_events.delete();
    tiles_checked = 0;
    leaves_finished = 0;
    tags_checked = 0;
    lines_returned = 0;
    root_tiles = 0;
    root_due = -1;
    corrections = 0;
    faults = 0;
    stopping = 0;
    empty_leaves = '{0, 0};
    stop_at = -1;
    idle_since = -1;
    empties_after_stop = 0;
    idle_bound = IDLE_BOUND;
    $display("job: %0d entries, entry size %0d, tiles done %0d, key mode %0d, %0d tiles to form",
             entries, 16 << size, done, mode, ktiles);

    job.cfg  <= '0;
    job.seed <= '0;
    @(posedge clk);
    job.cfg.opcode <= OP_RUNFORM;
    job.cfg.esz <= 2'(size);
    job.cfg.src_addr <= SRC;
    job.cfg.num_entries <= 40'(entries);
    job.seed.tiles_done <= 32'(done);
    job.start <= 1'b1;
    running = 1;
    last_progress = now;
    @(posedge clk);
    job.start <= 1'b0;
  endtask

  // Wait for the whole job, or for the former to go idle after a stop
  task automatic finish_job(bit expect_complete);
    while (running) begin
      @(posedge clk);
      if (now - last_progress > STALL_LIMIT) begin
        fail($sformatf(
             "no progress for %0d cycles, %0d of %0d tiles checked",
             STALL_LIMIT,
             tiles_checked,
             ktiles
             ));
        running = 0;
      end
      // End a job with no tile left once the sweep has finished every leaf
      if (expect_complete && tiles_checked == ktiles && root_tiles == ktiles &&
          (ktiles > 0 || leaves_finished == int'(RUNS))) begin
        running = 0;
      end
      // Trust rf_idle only from the fifth cycle of the stop on, as the job engine does, because
      // it still shows the cycles before the start
      if (stopping && pending.size() == 0 && beats.size() == 0 && chunk_events.size() == 0 &&
          stop_at >= 0 && now - stop_at > 4 && job.rf_idle) begin
        running = 0;
      end
    end
    if (expect_complete) begin
      for (int r = 0; r < RUNS; r++) begin
        if (!leaf_done[r]) fail($sformatf("leaf %0d never finished", r));
      end
      if (tags_checked != formed_entries()) begin
        fail($sformatf("%0d tags checked for %0d entries", tags_checked, formed_entries()));
      end
      $display("job: %0d keys with their payload tags checked, %0d line returns", tags_checked,
               lines_returned);
      check_sweep();
    end
    repeat (30) @(posedge clk);
    if (stopping) check_stop();
    if (expect_complete && (rf.avail_valid || load.valid)) fail("activity after the job");
    job.stop  <= 1'b0;
    job.flush <= 1'b1;
    @(posedge clk);
    job.flush <= 1'b0;
    repeat (3) @(posedge clk);
    if (!job.rf_idle) fail("not idle after flush");
  endtask

  task automatic run_job(int entries, int size, int done, int mode);
    start_job(entries, size, done, mode);
    finish_job(1);
  endtask

  // Stop a job in its sweep a number of cycles after its start and wait for the former to go idle
  task automatic stop_job(int entries, int size, int done, int mode, int delay);
    start_job(entries, size, done, mode);
    idle_bound = SWEEP_IDLE_BOUND;
    repeat (delay) @(posedge clk);
    job.stop <= 1'b1;
    stopping = 1;
    finish_job(0);
  endtask

  // Every leaf of a half past those that its first tile reaches must be announced empty
  function automatic void check_sweep();
    int expect_empty[2];
    for (int h = 0; h < 2; h++) begin
      int lanes = (tile_entries(h) + 3) / 4;
      expect_empty[h] = int'(HALF_LEAVES) - (lanes < int'(HALF_LEAVES) ? lanes : HALF_LEAVES);
      if (empty_leaves[h] != expect_empty[h]) begin
        fail($sformatf("%0d empty leaves in half %0d, expected %0d", empty_leaves[h], h,
                       expect_empty[h]));
      end
    end
    $display("job: %0d and %0d empty leaves in halves 0 and 1", empty_leaves[0], empty_leaves[1]);
  endfunction

  // The former must be idle within the bound of the stop and stay so, and the sweep must end
  // with at most the one announcement already in flight
  function automatic void check_stop();
    if (stop_at < 0 || idle_since < 0) begin
      fail("no stop seen or not idle after it");
      return;
    end
    if (idle_since - stop_at > longint'(idle_bound)) begin
      fail($sformatf("rf_idle %0d cycles after the stop, more than %0d", idle_since - stop_at,
                     idle_bound));
    end
    if (empties_after_stop > 1) begin
      fail($sformatf("%0d empty leaves announced after the stop", empties_after_stop));
    end
    $display("job: stopped in cycle %0d, rf_idle %0d cycles later, %0d empty leaves after the stop",
             stop_at, idle_since > stop_at ? idle_since - stop_at : 0, empties_after_stop);
  endfunction

  // Memory, staging and tree models
  always @(posedge clk) begin
    now <= now + 1;
    root_eot <= 1'b0;
    rf.key_valid <= 1'b0;
    rf.chunk_valid <= 1'b0;
    was_reset <= !rst_n;

    // Note the first cycle of the stop and the cycle from which rf_idle stays high
    if (job.stop && stop_at < 0) stop_at = now;
    if (!job.rf_idle) idle_since = -1;
    else if (idle_since < 0) idle_since = now;

    if (!rst_n) begin
      load.ready <= 1'b0;
      if (was_reset && (load.valid || rf.avail_valid || rf.wr_valid || err.err.valid)) begin
        fail("output active during reset");
      end
    end else begin
      // Take a chunk load and check it against the input order
      if (load.valid && load.ready) begin
        chunk_t chunk;
        automatic int expect_length = n_entries - next_pos < 4 ? n_entries - next_pos : 4;
        automatic int k = next_pos / TILE - tiles_done;
        automatic int lane = (next_pos % TILE) / 4;
        last_progress = now;
        if (load.base != SRC + AXI_ADDR_W'(next_pos) * AXI_ADDR_W'(16 << esz) ||
            int'(load.run) != (k % 2) * HALF_LEAVES + lane ||
            int'(load.length) != expect_length || load.first != '0 || load.arrived != '0) begin
          fail($sformatf(
               "load of run %0d base %h length %0d, expected position %0d",
               load.run,
               load.base,
               load.length,
               next_pos
               ));
        end
        if (next_pos >= n_entries) fail($sformatf("load at position %0d past the input", next_pos));
        if (k >= 2 && root_tiles < k - 1) fail($sformatf("tile %0d loaded too early", k));
        if (stopping) fail("load after stop");
        chunk.pos = next_pos;
        chunk.leaf = int'(load.run);
        chunk.length = expect_length;
        chunk.due = now + longint'($urandom_range(delay_max));
        chunk.retry = $urandom_range(99) < retry_pct;
        chunk.flip = next_pos / 4 == flip_chunk ? flip_bits : 0;
        chunk.flip_slot = flip_slot;
        pending.push_back(chunk);
        next_pos += expect_length;
      end
      load.ready <= $urandom_range(99) < ready_pct;

      // Turn due chunks into beats, with a discarded first attempt on a retry
      foreach (pending[i]) begin
        if (pending[i].due <= now) begin
          automatic chunk_t chunk = pending[i];
          for (int attempt = chunk.retry ? 0 : 1; attempt < 2; attempt++) begin
            for (int b = 0; b < beats_of(esz); b++) begin
              event_t beat;
              beat.is_chunk = 0;
              beat.leaf = chunk.leaf;
              beat.beat = b;
              for (int l = 0; l < 4; l++) begin
                automatic int slot = esz == 0 ? l : esz == 1 ? 2 * b + l : b;
                automatic
                bit
                real_slot = (esz == 0 || (esz == 1 && l < 2) || l == 0) &&
                    slot < chunk.length && attempt == 1;
                beat.key[l] = real_slot ? in_key[chunk.pos+slot] : make_key(0);
                beat.tag[l] = real_slot ? payload_tag(chunk.pos + slot) : tag_t'($urandom);
              end
              beats.push_back(beat);
            end
          end
          begin
            event_t done_chunk;
            done_chunk.is_chunk = 1;
            done_chunk.leaf = chunk.leaf;
            done_chunk.length = chunk.length;
            done_chunk.flip = chunk.flip;
            done_chunk.flip_slot = chunk.flip_slot;
            done_chunk.pos = chunk.pos;
            beats.push_back(done_chunk);
          end
          pending.delete(i);
          break;
        end
      end

      // One beat per cycle, chunk events once their beats are written
      if (beats.size() > 0 && !beats[0].is_chunk) begin
        automatic event_t beat = beats.pop_front();
        rf.key_valid <= 1'b1;
        rf.key_run   <= LEVELS'(beat.leaf);
        rf.key_beat  <= 2'(beat.beat);
        for (int l = 0; l < 4; l++) begin
          rf.key[l] <= beat.key[l];
          rf.key_tag[l] <= beat.tag[l];
        end
      end else if (beats.size() > 0) begin
        automatic event_t done_chunk = beats.pop_front();
        done_chunk.due = now + 1;
        chunk_events.push_back(done_chunk);
      end
      if (chunk_events.size() > 0 && chunk_events[0].due <= now) begin
        automatic event_t done_chunk = chunk_events.pop_front();
        if (done_chunk.flip > 0) flip_gab(done_chunk);
        rf.chunk_valid <= 1'b1;
        rf.chunk_run   <= LEVELS'(done_chunk.leaf);
        rf.chunk_count <= 3'(done_chunk.length);
      end

      // Tree side: key writes and leaf chunks
      if (rf.wr_valid) begin
        automatic int base = 8 * int'(rf.wr_run) + 4 * int'(rf.wr_half);
        for (int i = 0; i < 4; i++) begin
          slots[base+i] = rf.wr_key[i];
          slot_tags[base+i] = rf.wr_tag[i];
        end
        wrote[rf.wr_run] = 1;
      end
      if ((rf.avail_valid || rf.wr_valid) && !running) fail("leaf write outside a job");
      if (rf.avail_valid && running) begin
        last_progress = now;
        take_avail();
        if (rf.avail_count != 0) wrote[rf.avail_run] = 0;
      end

      // Root: each checked tile leaves after a random delay
      if (running && root_tiles < tiles_checked) begin
        if (root_due < 0) root_due = now + longint'($urandom_range(root_delay_max));
        if (now >= root_due) begin
          root_eot <= 1'b1;
          root_tiles++;
          root_due = -1;
        end
      end

      // Faults and corrections
      if (evt.ecc_key_corr) corrections++;
      if (err.err.valid) begin
        faults++;
        fault = err.err;
      end
    end
  end

  // Flip bits of one key or of its payload location in the group assembly buffer
  function automatic void flip_gab(event_t done_chunk);
    int k = done_chunk.pos / TILE - tiles_done;
    int lane = done_chunk.leaf % HALF_LEAVES;
    int slot = ((k << GRP_W) | (lane / 4)) % GROUPS;
    int addr = slot * 4 + lane % 4;
    logic [CW_W-1:0] mask = '0;
    mask[flip_loc ? KEY_W + 3 : 5] = 1'b1;
    if (done_chunk.flip > 1) mask[flip_loc ? KEY_W + 11 : 77] = 1'b1;
`ifdef IBS_ASAP7
    fail($sformatf("no buffer model to flip word %0d with mask %h", addr, mask));
`else
    case (done_chunk.flip_slot)
      0: dut.u_gab.g_bank[0].u_ram.g_model.mem[addr] ^= mask;
      1: dut.u_gab.g_bank[1].u_ram.g_model.mem[addr] ^= mask;
      2: dut.u_gab.g_bank[2].u_ram.g_model.mem[addr] ^= mask;
      default: dut.u_gab.g_bank[3].u_ram.g_model.mem[addr] ^= mask;
    endcase
`endif
  endfunction

  // Defaults for the memory and tree models
  task automatic set_models(int ready, int delay, int root_delay, int retry);
    ready_pct = ready;
    delay_max = delay;
    root_delay_max = root_delay;
    retry_pct = retry;
    flip_chunk = -1;
    flip_bits = 0;
    flip_slot = 0;
    flip_loc = 0;
  endtask

  // Close the job only once the reset is seen, because a leaf write of the cycle before is legal
  task automatic reset_block(int cycles);
    rst_n <= 1'b0;
    @(posedge clk);
    running = 0;
    repeat (cycles - 1) @(posedge clk);
    pending.delete();
    beats.delete();
    chunk_events.delete();
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Tests
  task automatic test_sizes();
    int sizes[10] = '{1, 15, 16, 17, TILE - 1, TILE, TILE + 1, 2 * TILE, 3 * TILE - 7, 5};
    $display("== sizes and entry sizes");
    set_models(100, 0, 0, 0);
    foreach (sizes[i]) run_job(sizes[i], i % 3, 0, i % 3);
  endtask

  task automatic test_disorder();
    $display("== out-of-order arrival, retries, back-pressure and a slow root");
    set_models(60, 600, 400, 10);
    run_job(6 * TILE + 9, 0, 0, 1);
    run_job(3 * TILE, 2, 0, 2);
    set_models(30, 2000, 3000, 20);
    run_job(2 * TILE + 333, 1, 0, 0);
  endtask

  task automatic test_rate();
    longint begin_time;
    $display("== steady state with an always-ready memory and root");
    set_models(100, 50, 0, 0);
    begin_time = now;
    run_job(8 * TILE, 0, 0, 0);
    $display("MEASURE rf_unit_rate %0.3f entries per cycle",
             real'(8 * TILE) / real'(now - begin_time));
  endtask

  task automatic test_resume();
    $display("== resume from a tile boundary");
    set_models(80, 300, 100, 0);
    run_job(5 * TILE + 3, 1, 2, 1);
    run_job(4 * TILE, 0, 3, 0);

    $display("== resume with every tile done, as after a failed run-table write");
    run_job(2 * TILE + 50, 1, 3, 1);
    run_job(3 * TILE, 2, 3, 0);
  endtask

  task automatic test_stop();
    $display("== stop in mid-tile, then a clean job");
    set_models(80, 300, 100, 0);
    start_job(4 * TILE, 0, 0, 1);
    repeat (3 * TILE / 2) @(posedge clk);
    job.stop <= 1'b1;
    stopping = 1;
    finish_job(0);
    run_job(TILE + 40, 0, 0, 1);
  endtask

  // The stops come in each half of the sweep, before it starts, and in a resumed job
  task automatic test_sweep_stop();
    $display("== stops during the sweep of unreached leaves, each followed by a job of its own");
    set_models(100, 300, 100, 0);
    stop_job(5, 0, 0, 0, 40);
    run_job(5, 0, 0, 0);
    stop_job(62, 1, 0, 1, HALF_LEAVES + HALF_LEAVES / 2);
    run_job(TILE + 40, 1, 0, 1);
    stop_job(16, 2, 0, 2, 0);
    run_job(62, 2, 0, 2);
    stop_job(2 * TILE + 50, 1, 2, 0, 60);
    run_job(2 * TILE + 50, 1, 2, 0);
  endtask

  task automatic test_reset();
    $display("== reset in mid-tile, then a clean job");
    set_models(80, 300, 100, 0);
    start_job(3 * TILE, 1, 0, 0);
    repeat (TILE + 77) @(posedge clk);
    reset_block(5);
    run_job(2 * TILE + 5, 1, 0, 0);
  endtask

  task automatic test_ecc();
    $display("== corrected and uncorrectable words in the group assembly buffer");
    set_models(100, 100, 50, 0);
    flip_chunk = TILE / 4 + 9;
    flip_bits  = 1;
    flip_slot  = 2;
    run_job(2 * TILE, 0, 0, 1);
    if (corrections == 0) fail("corrected word not reported");
    if (faults != 0) fail("corrected word reported as a fault");

    set_models(100, 100, 50, 0);
    flip_chunk = TILE / 4 + 9;
    flip_bits  = 2;
    flip_slot  = 1;
    start_job(2 * TILE, 2, 0, 1);
    while (faults == 0 && now - last_progress < STALL_LIMIT) @(posedge clk);
    job.stop <= 1'b1;
    stopping = 1;
    finish_job(0);
    if (faults != 1 || fault.unit != UNIT_RUNFORM || fault.code != ERR_RF_ECC ||
        fault.run != 32'd1 || fault.offset != 32'((4 * 9 + 1) % TILE)) begin
      fail($sformatf(
           "fault count %0d unit %0d code %h run %0d offset %0d",
           faults,
           fault.unit,
           fault.code,
           fault.run,
           fault.offset
           ));
    end
    if (leaf_chunks[HALF_LEAVES+8] != 0) fail("group with an uncorrectable key was placed");

    // A word beyond the last entry is never checked
    set_models(100, 100, 50, 0);
    flip_chunk = 2;
    flip_bits  = 2;
    flip_slot  = 3;
    run_job(11, 2, 0, 0);
    if (faults != 0) fail("fault reported for a slot beyond the input");

    $display("== corrected and uncorrectable payload locations in the group assembly buffer");
    set_models(100, 100, 50, 0);
    flip_chunk = TILE / 4 + 13;
    flip_bits  = 1;
    flip_slot  = 0;
    flip_loc   = 1;
    run_job(2 * TILE, 1, 0, 1);
    if (corrections == 0) fail("corrected location not reported");
    if (faults != 0) fail("corrected location reported as a fault");

    set_models(100, 100, 50, 0);
    flip_chunk = 2 * TILE / 4 + 22;
    flip_bits  = 2;
    flip_slot  = 3;
    flip_loc   = 1;
    start_job(3 * TILE + 100, 0, 1, 0);
    while (faults == 0 && now - last_progress < STALL_LIMIT) @(posedge clk);
    job.stop <= 1'b1;
    stopping = 1;
    finish_job(0);
    if (faults != 1 || fault.unit != UNIT_RUNFORM || fault.code != ERR_RF_ECC ||
        fault.run != 32'd2 || fault.offset != 32'(4 * 22 + 3)) begin
      fail($sformatf(
           "location fault count %0d unit %0d code %h run %0d offset %0d",
           faults,
           fault.unit,
           fault.code,
           fault.run,
           fault.offset
           ));
    end
  endtask

  initial begin
    int seed;
    string name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", name)) name = "all";
    void'($urandom(seed));
    job.start = 1'b0;
    job.stop  = 1'b0;
    job.flush = 1'b0;
    job.cfg   = '0;
    job.seed  = '0;
    root_eot  = 1'b0;
    set_models(100, 0, 0, 0);
    $display("run former: LEVELS %0d, tile %0d entries, seed %0d, test %s", LEVELS, TILE, seed,
             name);
    reset_block(4);

    if (name == "all" || name == "sizes") test_sizes();
    if (name == "all" || name == "disorder") test_disorder();
    if (name == "all" || name == "rate") test_rate();
    if (name == "all" || name == "resume") test_resume();
    if (name == "all" || name == "stop") test_stop();
    if (name == "all" || name == "sweep_stop") test_sweep_stop();
    if (name == "all" || name == "reset") test_reset();
    if (name == "all" || name == "ecc") test_ecc();

    $display("run former: %0d errors", errors);
    if (errors != 0) $fatal(1, "FAIL tb_run_former");
    $display("PASS tb_run_former");
    $finish;
  end

endmodule
