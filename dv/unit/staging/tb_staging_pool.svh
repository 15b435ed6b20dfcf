// Staging testbench pool cases

  // Random runs and chunks, loading one chunk while the previous one is consumed
  task automatic traffic(logic [1:0] size, int unsigned nruns, string phase);
    col_t c[4];
    int unsigned n;
    int unsigned runs[$];
    int unsigned lengths[$];
    int unsigned firsts[$];
    int unsigned chunk_counts[$];
    int unsigned max_chunks = 0;
    chunk_t previous[$];

    n = pick_cols(size, c);
    new_job(size, n, c);
    $display("%s: %0d-byte entries, %0d runs", phase, 16 << size, nruns);

    for (int unsigned r = 0; r < RUNS; r++) runs.push_back(r);
    runs.shuffle();
    runs = runs[0:nruns-1];
    foreach (runs[i]) begin
      int unsigned first = i % 3 == 0 ? $urandom_range(3) : 0;
      int unsigned entries = i == 0 ? 0 : i == 1 ? 1 : i == 2 ? 5 : $urandom_range(1, 18);
      int unsigned chunks = entries == 0 ? 1 : (first + entries + 3) / 4;
      firsts.push_back(first);
      lengths.push_back(entries);
      chunk_counts.push_back(chunks);
      chunks_left[runs[i]] = chunks - 1;
      if (chunks > max_chunks) max_chunks = chunks;
    end

    for (int unsigned k = 0; k <= max_chunks; k++) begin
      chunk_t current[$];
      foreach (runs[i]) begin
        if (k < chunk_counts[i]) begin
          int unsigned total = firsts[i] + lengths[i];
          int unsigned chunk_first = k == 0 ? firsts[i] : 0;
          int unsigned chunk_end = 4 * k + 4 < total ? 4 : total - 4 * k;
          chunk_t ch;
          if (lengths[i] == 0) chunk_end = chunk_first;
          make_chunk(runs[i], k, chunk_first, chunk_end - chunk_first, k + 1 == chunk_counts[i],
                     ch);
          current.push_back(ch);
        end
      end
      fork
        load(current);
        begin
          foreach (previous[i]) consume(previous[i]);
        end
      join
      previous = current;
    end
    settle();
    check_refills(runs, chunk_counts, phase);
    end_job(0, LINES, phase);
  endtask

  // A key half is released by its last pop, before any of its payload is read, and the line
  // comes back only with the entry that carries the last flag
  task automatic release_case();
    col_t c[4];
    int unsigned n;
    chunk_t ch[3];
    chunk_t list[$];
    int unsigned run = 9;
    int unsigned runs[$];
    int unsigned counts[$];

    $display("key half released at its last pop");
    n = pick_cols(ESZ_32, c);
    new_job(ESZ_32, n, c);
    chunks_left[run] = 2;
    for (int unsigned k = 0; k < 3; k++) make_chunk(run, k, 0, 4, k == 2, ch[k]);
    list = '{ch[0], ch[1]};
    load(list);
    wait_avail(ch[1]);
    settle(40);
    if (refills.size() != 1) error($sformatf("%0d refills mark any pop, expected 1",
                                             refills.size()));
    consume(ch[0], 0);
    settle(40);
    if (refills.size() != 2 || refills[1].dry) begin
      error("no picked refill for half 0 at its last pop");
    end

    // Lines return with the last entry of each line only
    for (int unsigned s = 0; s < 4; s++) read_entry(ch[0], s);
    repeat (8) @(negedge clk);
    list = '{ch[2]};
    load(list);
    consume(ch[1]);
    consume(ch[2]);
    settle();
    runs = '{run};
    counts = '{3};
    check_refills(runs, counts, "release");
    end_job(0, LINES, "release");
  endtask

  // The line count check finds a line never returned
  task automatic lost_case();
    col_t c[4];
    int unsigned n;
    chunk_t ch;
    chunk_t list[$];

    $display("line lost at the end of a drained job");
    n = pick_cols(ESZ_16, c);
    new_job(ESZ_16, n, c, 1);
    make_chunk(0, 0, 0, 3, 1, ch);
    list = '{ch};
    load(list);
    consume(ch, 1, 0);
    end_job(1, LINES - 1, "lost line");
  endtask

  // Forecast pair of a run: the last key of its newest landed chunk, then the run
  function automatic logic [LEVELS+131:0] forecast(int unsigned run, int unsigned pos);
    return {key_model[run][pos], LEVELS'(run)};
  endfunction

  // The waiting run with the smallest forecast pair
  function automatic int unsigned first_forecast(int unsigned waiting[$], int unsigned pos[int]);
    int unsigned best = waiting[0];
    foreach (waiting[i]) begin
      if (forecast(waiting[i], pos[waiting[i]]) < forecast(best, pos[best])) best = waiting[i];
    end
    return best;
  endfunction

  // Admission: with every run's second chunk raised, only as many as the pool allows are picked,
  // and room given back picks the waiting request with the smallest forecast pair
  task automatic admission_case();
    col_t c[4];
    int unsigned n;
    int unsigned order[$];
    int unsigned admitted[$];
    int unsigned waiting[$];
    int unsigned pos[int];
    int unsigned a_count;
    int unsigned expect_out;
    int unsigned mark;
    int unsigned x;
    int unsigned y;
    int unsigned w;

    $display("admission, 64-byte entries, %0d runs", RUNS);
    n = pick_cols(ESZ_64, c);
    new_job(ESZ_64, n, c);
    for (int unsigned r = 0; r < RUNS; r++) begin
      order.push_back(r);
      chunks_left[r] = 10;
    end
    order.shuffle();

    // Bench count A: E plus one chunk of four lines per run, and four more per admission
    a_count = E_LINES + 4 * RUNS;
    expect_out = (LINES - a_count) / 4 < RUNS ? (LINES - a_count) / 4 : RUNS;
    begin
      chunk_t list[$];
      foreach (order[i]) begin
        chunk_t ch;
        make_chunk(order[i], 0, 0, 4, 0, ch);
        list.push_back(ch);
        pos[order[i]] = 3;
      end
      load(list);
    end
    while (chunk_queue.size() != 0) @(negedge clk);
    repeat (600) @(negedge clk);
    settle();
    // Requests are picked while they arrive, so only the count is fixed
    if (refills.size() != expect_out) begin
      error($sformatf("%0d second chunks picked, expected %0d", refills.size(), expect_out));
    end
    begin
      bit taken[int];
      foreach (refills[i]) begin
        if (taken.exists(refills[i].run) || refills[i].dry) begin
          error($sformatf("refill %0d: run %0d dry %b, expected a new run, picked",
                          i, refills[i].run, refills[i].dry));
        end
        taken[refills[i].run] = 1;
        admitted.push_back(refills[i].run);
      end
      foreach (order[i]) if (!taken.exists(order[i])) waiting.push_back(order[i]);
    end
    $display("A = %0d of %0d lines: %0d of %0d second chunks picked", a_count + 4 * expect_out,
             LINES, expect_out, RUNS);
    if (waiting.size() < 4) begin
      error("the pool holds every second chunk, so nothing waits");
      return;
    end

    // A run that frees a half while holding two chunks gives back L. Its new request joins with
    // the freed half's last key, because its next chunk is still in flight.
    // The pick can come before that request has joined, so either forecast is accepted.
    x = admitted[0];
    mark = refills.size();
    y = first_forecast(waiting, pos);
    for (int unsigned s = 0; s < 4; s++) pop_key(x, s);
    settle();
    waiting.push_back(x);
    w = first_forecast(waiting, pos);
    if (refills.size() == mark + 1 && refills[mark].run == y) w = y;
    if (refills.size() != mark + 1 || refills[mark].run != w || refills[mark].dry) begin
      error($sformatf("freeing a half of two did not pick run %0d, the first forecast", w));
    end
    foreach (waiting[i]) if (waiting[i] == w) waiting.delete(i);

    // A run holding one chunk that frees it keeps its waiting request in the tree, marked dry,
    // and that request is picked with A at its limit. The freed half's request joins the tree
    // once it is picked.
    y = waiting[0];
    if (y == x) y = waiting[1];
    mark = refills.size();
    for (int unsigned s = 0; s < 4; s++) pop_key(y, s);
    settle();
    if (refills.size() != mark + 1 || refills[mark].run != y || !refills[mark].dry) begin
      error($sformatf("run %0d: a run holding no line was not picked as a dry run", y));
    end

    // A dropped request gives back L, which picks the first forecast
    mark = refills.size();
    w = first_forecast(waiting, pos);
    @(negedge clk);
    drop_queue.push_back('{admitted[1], 1'b0});
    settle();
    if (refills.size() != mark + 1 || refills[mark].run != w || refills[mark].dry) begin
      error($sformatf("a drop did not pick run %0d, the first forecast", w));
    end
    foreach (waiting[i]) if (waiting[i] == w) waiting.delete(i);

    // A pop that empties a line of a run whose next chunk has arrived gives that line back at
    // once: four such pops over two runs make room for one more pick
    if (admitted.size() < 4 || waiting.size() < 2) begin
      error("too few runs admitted or waiting for the credit check");
      return;
    end
    for (int unsigned k = 2; k < 4; k++) begin
      chunk_t ch;
      chunk_t list[$];
      make_chunk(admitted[k], 1, 0, 4, 0, ch);
      list.push_back(ch);
      load(list);
    end
    repeat (20) @(negedge clk);
    mark = refills.size();
    pop_key(admitted[2], 0);
    pop_key(admitted[2], 1);
    pop_key(admitted[3], 0);
    settle();
    if (refills.size() != mark) error("three credited lines picked a chunk of four");
    w = first_forecast(waiting, pos);
    pop_key(admitted[3], 1);
    settle();
    if (refills.size() != mark + 1 || refills[mark].run != w) begin
      error($sformatf("four credited lines did not pick run %0d, the first forecast", w));
    end
    $display("admission: %0d refills in all", refills.size());
  endtask

  // Free list: fresh lines first, then returned ones in return order. A corrected list word is
  // counted, an uncorrectable one is not handed out and ends the job. Run formation is used
  // because it takes lines without admission.
  task automatic free_list_case();
    col_t c[4];
    int unsigned n;
    int unsigned lines[$];
    int unsigned ret[$];
    int unsigned got[$];
    int unsigned corr_before;
    int unsigned errs_before;
    chunk_t ch;

    $display("free list, %0d lines", LINES);
    n = pick_cols(ESZ_16, c);
    new_job(ESZ_16, n, c, RUNS, OP_RUNFORM);

    // Leave the last fresh lines in the supply, so that the list is not read yet
    take_lines(LINES - SUPPLY, lines);
    repeat (SUPPLY + 8) @(negedge clk);
    if (int'(alloc.count) != SUPPLY) error($sformatf("supply holds %0d lines", alloc.count));

    // Write eight lines and return them in a shuffled order
    ret = lines[0:7];
    ret.shuffle();
    foreach (ret[i]) begin
      ch.run = i;
      ch.index = 0;
      for (int unsigned k = 0; k < 16; k++) ch.words[0][32*k+:32] = $urandom;
      ch.has_line[0] = 1;
      ch.line[0] = ret[i];
      ch.last_lane[0] = 3;
      ch.first = 0;
      ch.count = 4;
      line_data[ret[i]] = ch.words[0];
      send_beat(ch, 0);
    end
    repeat (8) @(negedge clk);
    pop_spare(4 * ret.size());
    foreach (ret[i]) begin
      ch.run = i;
      ch.index = 0;
      ch.line[0] = ret[i];
      ch.last_lane[0] = 3;
      for (int unsigned s = 0; s < 4; s++) begin
        @(negedge clk);
        drive_read(ch, s);
      end
    end
    @(negedge clk);
    pay.req_valid = 0;
    repeat (8) @(negedge clk);

    // One correctable and one uncorrectable list word
    corr_before = free_corr_events;
    errs_before = errs_seen.size();
    dut.u_pool.u_list.g_model.mem[list_addr[ret[1]]][list_slot[ret[1]]*LIST_CW_W] ^= 1'b1;
    dut.u_pool.u_list.g_model.mem[list_addr[ret[4]]][list_slot[ret[4]]*LIST_CW_W+1] ^= 1'b1;
    dut.u_pool.u_list.g_model.mem[list_addr[ret[4]]][list_slot[ret[4]]*LIST_CW_W+LINE_W-1] ^= 1'b1;
    foreach (free_q[i]) begin
      if (free_q[i] == ret[4]) begin
        free_q.delete(i);
        break;
      end
    end
    take_lines(SUPPLY + 7, got);
    repeat (4) @(negedge clk);
    if (free_corr_events - corr_before != 1) begin
      error($sformatf("%0d corrected list words, expected 1", free_corr_events - corr_before));
    end
    if (errs_seen.size() - errs_before != 1) begin
      error($sformatf("%0d error reports, expected one FREE_ECC", errs_seen.size() - errs_before));
    end else if (errs_seen[errs_before].unit != UNIT_STAGING ||
                 errs_seen[errs_before].code != ERR_FREE_ECC ||
                 errs_seen[errs_before].run != 0 || errs_seen[errs_before].offset != 0) begin
      error($sformatf("error report unit %0d code %h run %0d offset %0d, expected FREE_ECC",
                      errs_seen[errs_before].unit, errs_seen[errs_before].code,
                      errs_seen[errs_before].run, errs_seen[errs_before].offset));
    end
    repeat (10) @(negedge clk);
    if (alloc.count != 0) error($sformatf("%0d lines offered past the list", alloc.count));
  endtask
