// Staging testbench drivers and checks

  // Clear the bench view of every run
  task automatic clear_model();
    for (int unsigned r = 0; r < RUNS; r++) begin
      for (int unsigned h = 0; h < 2; h++) avail_seen[r][h] = 0;
      chunks_left[r] = 0;
    end
    seeds_expected.delete();
    seeds_seen.delete();
    refills.delete();
    drop_queue.delete();
    drops_sent = 0;
    errs_seen.delete();
    line_data.delete();
    line_bad.delete();
    line_soft.delete();
    list_addr.delete();
    list_slot.delete();
    free_q.delete();
    for (int unsigned l = 0; l < LINES; l++) free_q.push_back(l);
  endtask

  task automatic idle_bus();
    beat_bus.valid = 0;
    beat_bus.seed = 0;
    beat_bus.seed_slot = 0;
    beat_bus.seed_only = 0;
    beat_bus.line_valid = 0;
    beat_bus.line = '0;
    beat_bus.last_lane = '0;
    chunk_bus.valid = 0;
    keys.rd_next_chan = '0;
    keys.rd_en = 0;
    keys.pop_valid = 0;
    pay.req_valid = 0;
    pay.req_free = 0;
    alloc.take = 0;
    alloc.take_count = '0;
    refill_bus.drop_valid = 0;
    for (int unsigned i = 0; i < 4; i++) key_next.check[i] = 0;
  endtask

  // Apply a job configuration, run the end-of-job flush and start the job
  task automatic new_job(logic [1:0] size, int unsigned n, col_t c[4], int unsigned runs = RUNS,
                         logic [7:0] opcode = OP_MERGE);
    @(negedge clk);
    esz = size;
    num_cols = n;
    cols = c;
    job.cfg = '0;
    job.cfg.opcode = opcode;
    job.cfg.esz = size;
    job.cfg.num_cols = 3'(n);
    job.cfg.num_runs = 13'(runs);
    for (int unsigned i = 0; i < 4; i++) job.cfg.cols[i] = c[i];
    job.flush = 1;
    @(negedge clk);
    job.flush = 0;
    wait_idle();
    clear_model();
    job.start = 1;
    @(negedge clk);
    job.start = 0;
    // The forecast tree sweeps again at the start. First chunks come a read latency later.
    wait_idle();
  endtask

  task automatic wait_idle();
    int unsigned n = 0;
    @(negedge clk);
    while (!job.stg_idle) begin
      @(negedge clk);
      n++;
    end
    $display("staging idle after %0d cycles", n);
  endtask

  // Random valid key columns for an entry size
  function automatic int unsigned pick_cols(logic [1:0] size, output col_t c[4]);
    int unsigned entry;
    entry = 16 << size;
    for (int unsigned i = 0; i < 4; i++) c[i] = '0;
    c[0] = make_col($urandom_range(entry - 8), COL_F64, 8, 1'($urandom), 1, 1'($urandom),
                    $urandom_range(entry - 1), $urandom_range(7));
    c[1] = make_col($urandom_range(entry - 4), COL_SINT, 4, 1'($urandom));
    c[2] = make_col($urandom_range(entry - 2), COL_BYTES, 2);
    return 3;
  endfunction

  // Take n lines from the supply and check them against the bench's own free list
  task automatic take_lines(int unsigned n, output int unsigned lines[$]);
    int unsigned waited = 0;
    lines.delete();
    while (n > 0) begin
      int unsigned now;
      @(negedge clk);
      now = int'(alloc.count) < n ? int'(alloc.count) : n;
      if (now > 4) now = 4;
      if (now == 0) begin
        if (++waited > 10_000) begin
          error($sformatf("no free line offered, %0d expected free", free_q.size()));
          alloc.take = 0;
          return;
        end
        alloc.take = 0;
        continue;
      end
      for (int unsigned k = 0; k < now; k++) begin
        int unsigned expected;
        expected = free_q.size() != 0 ? free_q.pop_front() : LINES;
        lines_checked++;
        if (int'(alloc.line[k]) != expected) begin
          error($sformatf("line %0d offered, expected %0d", alloc.line[k], expected));
        end
        lines.push_back(int'(alloc.line[k]));
      end
      alloc.take = 1;
      alloc.take_count = 3'(now);
      n -= now;
    end
    @(negedge clk);
    alloc.take = 0;
  endtask

  // Build a chunk with random data and take a line for every beat that carries a merged entry
  task automatic make_chunk(int unsigned run, int unsigned index, int unsigned first,
                            int unsigned count, bit last, output chunk_t c);
    int unsigned lines[$];
    int unsigned need = 0;
    c.run = run;
    c.index = index;
    c.first = first;
    c.count = count;
    c.last = last;
    for (int unsigned b = 0; b < 4; b++) begin
      for (int unsigned i = 0; i < 16; i++) c.words[b][32*i+:32] = $urandom;
      c.has_line[b] = 0;
      c.line[b] = 0;
      c.last_lane[b] = 0;
    end
    for (int unsigned b = 0; b < beats_per_chunk(); b++) begin
      for (int unsigned l = 0; l < entries_per_word(); l++) begin
        int unsigned slot = b * entries_per_word() + l;
        if (slot >= first && slot < first + count) begin
          c.has_line[b] = 1;
          c.last_lane[b] = l;
        end
      end
      if (c.has_line[b]) need++;
    end
    if (need != 0) take_lines(need, lines);
    for (int unsigned b = 0; b < beats_per_chunk(); b++) begin
      if (c.has_line[b]) c.line[b] = lines.pop_front();
    end
  endtask

  // Normalized key of one slot of a chunk
  function automatic logic [131:0] slot_key(chunk_t c, int unsigned slot);
    entry_t e;
    int unsigned b = slot / entries_per_word();
    int unsigned l = slot % entries_per_word();
    for (int unsigned i = 0; i < 64; i++) e[i] = c.words[b][8*((entry_bytes()*l+i)%64)+:8];
    return normalize(e, cols, num_cols);
  endfunction

  // Payload tag staging must store with one slot's key
  function automatic logic [TAG_W-1:0] slot_tag(chunk_t c, int unsigned slot);
    ptag_t t;
    int unsigned b = slot / entries_per_word();
    int unsigned l = slot % entries_per_word();
    t.line = PTAG_LINE_W'(c.line[b]);
    t.pos = PTAG_POS_W'(l);
    t.last = l == c.last_lane[b];
    return t;
  endfunction

  // Record a chunk's payload, keys and tags once its beats are sent
  task automatic model_chunk(chunk_t c);
    int unsigned half = c.index % 2;
    for (int unsigned b = 0; b < beats_per_chunk(); b++) begin
      if (c.has_line[b]) line_data[c.line[b]] = c.words[b];
    end
    for (int unsigned s = c.first; s < c.first + c.count; s++) begin
      key_model[c.run][4*half+s] = slot_key(c, s);
      tag_model[c.run][4*half+s] = slot_tag(c, s);
    end
  endtask

  // Send one beat and wait until staging takes it
  task automatic send_beat(chunk_t c, int unsigned b, int seed_slot = -1, bit seed_only = 0);
    @(negedge clk);
    beat_bus.valid = 1;
    beat_bus.run = LEVELS'(c.run);
    beat_bus.half = 1'(c.index % 2);
    beat_bus.beat = 2'(b);
    beat_bus.data = c.words[b];
    beat_bus.line_valid = c.has_line[b] && !seed_only;
    beat_bus.line = PTAG_LINE_W'(c.line[b]);
    beat_bus.last_lane = 2'(c.last_lane[b]);
    beat_bus.seed = seed_slot >= 0 && b == seed_slot / entries_per_word();
    beat_bus.seed_slot = 2'(seed_slot);
    beat_bus.seed_only = seed_only;
    @(posedge clk);
    while (!beat_bus.ready) @(posedge clk);
    if (beat_bus.seed) seeds_expected.push_back({LEVELS'(c.run), slot_key(c, seed_slot)});
    @(negedge clk);
    beat_bus.valid = 0;
    beat_bus.seed = 0;
    beat_bus.seed_only = 0;
    beat_bus.line_valid = 0;
  endtask

  // Send the beats of several chunks with bursts interleaved, then their events
  task automatic load(chunk_t list[$], bit together = 0);
    int unsigned next_beat[$];
    int unsigned open[$];
    chunk_t held[$];
    foreach (list[i]) begin
      model_chunk(list[i]);
      next_beat.push_back(0);
      open.push_back(i);
    end
    while (open.size() != 0) begin
      int unsigned pick = $urandom_range(open.size() - 1);
      int unsigned id = open[pick];
      send_beat(list[id], next_beat[id]);
      next_beat[id]++;
      if (next_beat[id] == beats_per_chunk()) begin
        open.delete(pick);
        if (together) held.push_back(list[id]);
        else chunk_queue.push_back(list[id]);
      end
      if ($urandom_range(3) == 0) @(negedge clk);
    end
    foreach (held[i]) chunk_queue.push_back(held[i]);
  endtask

  // Chunk events, one per cycle at most
  task automatic chunk_driver();
    forever begin
      @(negedge clk);
      chunk_bus.valid = 0;
      if (chunk_queue.size() != 0) begin
        chunk_t c = chunk_queue.pop_front();
        chunk_bus.valid = 1;
        chunk_bus.run = LEVELS'(c.run);
        chunk_bus.half = 1'(c.index % 2);
        chunk_bus.first = 2'(c.first);
        chunk_bus.count = 3'(c.count);
        chunk_bus.last = c.last;
        chunk_bus.number = (RUN_LEN_W - 2)'(c.index);
      end
    end
  endtask

  // Read two positions of one run as the leaf cell does, checking known keys and tags
  task automatic read_keys(int unsigned run, int unsigned p0, int unsigned p1, bit check1);
    int unsigned base = run % 2 == 0 ? 0 : 2;
    @(negedge clk);
    keys.rd_next_chan = (LEVELS - 1)'(run / 2);
    @(negedge clk);
    keys.rd_next_chan = (LEVELS - 1)'($urandom);
    keys.rd_en = 1;
    keys.rd_chan = (LEVELS - 1)'(run / 2);
    for (int unsigned i = 0; i < 4; i++) key_next.check[i] = 0;
    keys.rd_pos_a0 = 3'($urandom);
    keys.rd_pos_a1 = 3'($urandom);
    keys.rd_pos_b0 = 3'($urandom);
    keys.rd_pos_b1 = 3'($urandom);
    if (run % 2 == 0) begin
      keys.rd_pos_a0 = 3'(p0);
      keys.rd_pos_a1 = 3'(p1);
    end else begin
      keys.rd_pos_b0 = 3'(p0);
      keys.rd_pos_b1 = 3'(p1);
    end
    key_next.check[base] = 1;
    key_next.check[base+1] = check1;
    key_next.key[base] = key_model[run][p0];
    key_next.key[base+1] = key_model[run][p1];
    key_next.tag[base] = tag_model[run][p0];
    key_next.tag[base+1] = tag_model[run][p1];
    @(negedge clk);
    keys.rd_en = 0;
    for (int unsigned i = 0; i < 4; i++) key_next.check[i] = 0;
  endtask

  task automatic pop_key(int unsigned run, int unsigned pos);
    @(negedge clk);
    keys.pop_valid = 1;
    keys.pop_run = LEVELS'(run);
    keys.pop_pos = 3'(pos);
    @(negedge clk);
    keys.pop_valid = 0;
  endtask

  // Pop keys of a run that holds no chunk, to stand for entries read outside a chunk
  task automatic pop_spare(int unsigned n);
    for (int unsigned i = 0; i < n; i++) begin
      @(negedge clk);
      keys.pop_valid = 1;
      keys.pop_run = LEVELS'(RUNS - 1);
      keys.pop_pos = 3'(i % 8);
    end
    @(negedge clk);
    keys.pop_valid = 0;
  endtask

  // Drive one payload read in the current cycle
  function automatic void drive_read(chunk_t c, int unsigned slot, bit allow_free = 1);
    ptag_t t = slot_tag(c, slot);
    pay.req_valid = 1;
    pay.req_line = t.line;
    pay.req_pos = t.pos;
    pay.req_free = t.last && allow_free;
    pay.req_run = LEVELS'(c.run);
    pay.req_offset = RUN_LEN_W'(4 * c.index + slot);
  endfunction

  task automatic read_entry(chunk_t c, int unsigned slot, bit allow_free = 1);
    @(negedge clk);
    drive_read(c, slot, allow_free);
    @(negedge clk);
    pay.req_valid = 0;
  endtask

  // Wait for a chunk's keys and check their event fields
  task automatic wait_avail(chunk_t c);
    int unsigned half = c.index % 2;
    int unsigned n = 0;
    while (avail_seen[c.run][half] <= c.index / 2) begin
      @(negedge clk);
      if (++n > 10_000) begin
        error($sformatf("no avail for run %0d chunk %0d", c.run, c.index));
        return;
      end
    end
    if (avail_fields[c.run][half][0] != 3'(c.first) ||
        avail_fields[c.run][half][1] != 3'(c.count) ||
        avail_fields[c.run][half][2] != 3'(c.last) || avail_number[c.run][half] != c.index) begin
      error($sformatf("avail fields of run %0d chunk %0d", c.run, c.index));
    end
  endtask

  // Read and pop a chunk's keys, then read its payload in run order, returning its lines
  task automatic consume(chunk_t c, bit payload = 1, bit allow_free = 1);
    int unsigned half = c.index % 2;
    wait_avail(c);
    for (int unsigned s = c.first; s < c.first + c.count; s++) begin
      int unsigned pos = 4 * half + s;
      read_keys(c.run, pos, 4 * half + (s + 1) % 4, s + 1 < c.first + c.count);
      pop_key(c.run, pos);
    end
    if (!payload) return;
    repeat ($urandom_range(3, 8)) @(negedge clk);
    for (int unsigned s = c.first; s < c.first + c.count; s++) begin
      @(negedge clk);
      drive_read(c, s, allow_free);
    end
    @(negedge clk);
    pay.req_valid = 0;
  endtask

  // Wait until no refill request has been seen for a while
  task automatic settle(int unsigned quiet = 200);
    int unsigned seen = refills.size();
    int unsigned still = 0;
    while (still < quiet) begin
      @(negedge clk);
      if (refills.size() != seen || drop_queue.size() != 0) begin
        seen = refills.size();
        still = 0;
      end else begin
        still++;
      end
    end
  endtask

  // Requests per run: the second chunk at the first chunk's event, one more per freed chunk
  // that is not the run's last. The request raised by the last freed chunk but one fetches
  // nothing. It is picked and dropped, or taken off the tree when the last chunk is freed.
  task automatic check_refills(int unsigned runs[$], int unsigned chunks[$], string phase);
    int unsigned seen[int];
    int unsigned dry = 0;
    foreach (runs[i]) seen[runs[i]] = 0;
    foreach (refills[i]) begin
      refill_t r = refills[i];
      if (!seen.exists(r.run)) begin
        error($sformatf("%s: refill for run %0d, which has no chunk", phase, r.run));
        continue;
      end
      seen[r.run]++;
      dry += int'(r.dry);
    end
    foreach (runs[i]) begin
      int unsigned low = chunks[i] > 1 ? chunks[i] - 1 : 0;
      int unsigned high = chunks[i] > 1 ? chunks[i] : 0;
      if (seen[runs[i]] < low || seen[runs[i]] > high) begin
        error($sformatf("%s: run %0d of %0d chunks had %0d refills, expected %0d to %0d", phase,
                        runs[i], chunks[i], seen[runs[i]], low, high));
      end
    end
    $display("%s: %0d refills, %0d of them for dry runs, %0d dropped by the bench", phase,
             refills.size(), dry, drops_sent);
  endtask

  // Signal the tree's end and expect the line count result
  task automatic end_job(bit expect_lost, int unsigned expect_found, string phase);
    int unsigned mark = errs_seen.size();
    repeat (10) @(negedge clk);
    tree_end = 1;
    @(negedge clk);
    tree_end = 0;
    repeat (60) @(negedge clk);
    if (!expect_lost) begin
      if (errs_seen.size() != mark) begin
        error($sformatf("%s: error code %h after a drained job", phase, errs_seen[mark].code));
      end
    end else if (errs_seen.size() != mark + 1) begin
      error($sformatf("%s: %0d error reports, expected one LINE_LOST", phase,
                      errs_seen.size() - mark));
    end else if (errs_seen[mark].unit != UNIT_STAGING || errs_seen[mark].code != ERR_LINE_LOST
                 || errs_seen[mark].offset != expect_found) begin
      error($sformatf("%s: unit %0d code %h offset %0d, expected LINE_LOST with %0d lines",
                      phase, errs_seen[mark].unit, errs_seen[mark].code,
                      errs_seen[mark].offset, expect_found));
    end
  endtask
