// Staging testbench data path cases

  // Beat and chunk event in one cycle, key read in the cycle its avail arrives
  task automatic avail_boundary_case();
    col_t c[4];
    int unsigned n;
    chunk_t ch;

    $display("key read in the avail cycle");
    n = pick_cols(ESZ_16, c);
    new_job(ESZ_16, n, c);
    make_chunk(RUNS / 2, 0, 0, 4, 0, ch);
    model_chunk(ch);
    @(posedge clk);
    chunk_queue.push_back(ch);
    @(negedge clk);
    beat_bus.valid = 1;
    beat_bus.run = LEVELS'(ch.run);
    beat_bus.half = 0;
    beat_bus.beat = 0;
    beat_bus.data = ch.words[0];
    beat_bus.line_valid = 1;
    beat_bus.line = PTAG_LINE_W'(ch.line[0]);
    beat_bus.last_lane = 2'd3;
    #1;
    if (!beat_bus.ready || !chunk_bus.valid) error("beat and chunk event not in one cycle");
    @(negedge clk);
    beat_bus.valid = 0;
    beat_bus.line_valid = 0;
    repeat (KEYNORM_LAT) @(negedge clk);
    keys.rd_next_chan = (LEVELS - 1)'(ch.run / 2);
    @(negedge clk);
    if (!keys.avail_valid) error("avail not five cycles after the chunk event");
    keys.rd_en = 1;
    keys.rd_chan = (LEVELS - 1)'(ch.run / 2);
    keys.rd_pos_a0 = 3'd0;
    keys.rd_pos_a1 = 3'd3;
    key_next.check[0] = 1;
    key_next.check[1] = 1;
    key_next.key[0] = key_model[ch.run][0];
    key_next.key[1] = key_model[ch.run][3];
    key_next.tag[0] = tag_model[ch.run][0];
    key_next.tag[1] = tag_model[ch.run][3];
    @(negedge clk);
    keys.rd_en = 0;
    for (int unsigned i = 0; i < 4; i++) key_next.check[i] = 0;
    repeat (4) @(negedge clk);
  endtask

  // Flip bits through the payload bank array
  task automatic flip_payload(int unsigned line, int unsigned bit_index);
    int unsigned bank = line % 8;
    int unsigned addr = line / 8;
    case (bank)
      0: dut.u_pay.g_bank[0].u_bank.u_ram.g_model.mem[addr][bit_index] ^= 1'b1;
      1: dut.u_pay.g_bank[1].u_bank.u_ram.g_model.mem[addr][bit_index] ^= 1'b1;
      2: dut.u_pay.g_bank[2].u_bank.u_ram.g_model.mem[addr][bit_index] ^= 1'b1;
      3: dut.u_pay.g_bank[3].u_bank.u_ram.g_model.mem[addr][bit_index] ^= 1'b1;
      4: dut.u_pay.g_bank[4].u_bank.u_ram.g_model.mem[addr][bit_index] ^= 1'b1;
      5: dut.u_pay.g_bank[5].u_bank.u_ram.g_model.mem[addr][bit_index] ^= 1'b1;
      6: dut.u_pay.g_bank[6].u_bank.u_ram.g_model.mem[addr][bit_index] ^= 1'b1;
      default: dut.u_pay.g_bank[7].u_bank.u_ram.g_model.mem[addr][bit_index] ^= 1'b1;
    endcase
  endtask

  // Payload ECC: a single flip is corrected and counted, a double flip is reported by the entry
  // that holds the quarter, with the run and offset of its read
  task automatic pay_ecc_case(logic [1:0] size);
    col_t c[4];
    int unsigned n;
    int unsigned run = RUNS - 3;
    int unsigned target;
    int unsigned quarter;
    int unsigned line;
    int unsigned corr_before;
    int unsigned uncorr_before;
    int unsigned errs_before;
    int unsigned expect_corr;
    chunk_t ch;
    chunk_t list[$];

    $display("payload ECC, %0d-byte entries", 16 << size);
    n = pick_cols(size, c);
    new_job(size, n, c);
    make_chunk(run, 3, 0, 4, 1, ch);
    avail_seen[run][1] = 1;
    list = '{ch};
    load(list);
    consume(ch, 0);
    repeat (20) @(negedge clk);
    if (!dut.u_pay.wr_idle) error("payload writes still queued");

    // Double flip in the target entry's first quarter, single flip in quarter 0 of its line
    target = size == ESZ_16 ? 3 : size == ESZ_32 ? 1 : 2;
    line = ch.line[target/entries_per_word()];
    quarter = size == ESZ_16 ? target : size == ESZ_32 ? 2 : 1;
    flip_payload(line, PAY_QW_W * quarter + 5);
    flip_payload(line, PAY_QW_W * quarter + 90);
    flip_payload(line, 7);
    line_bad[line] = 4'b0001 << quarter;
    line_soft[line] = 4'b0001;
    corr_before = pay_corr_events;
    uncorr_before = pay_uncorr_events;
    errs_before = errs_seen.size();

    // Entries that share the quarter with the single flip see it corrected
    expect_corr = 0;
    for (int unsigned s = 0; s < 4; s++) begin
      if (ch.line[s/entries_per_word()] == line && s != target &&
          |(entry_quarters(s % entries_per_word()) & 4'b0001)) expect_corr++;
    end
    for (int unsigned s = 0; s < 4; s++) read_entry(ch, s);
    repeat (10) @(negedge clk);

    if (pay_corr_events - corr_before != expect_corr) begin
      error($sformatf("%0d corrected reads, expected %0d", pay_corr_events - corr_before,
                      expect_corr));
    end
    if (pay_uncorr_events - uncorr_before != 1) begin
      error($sformatf("%0d uncorrectable reads, expected 1", pay_uncorr_events - uncorr_before));
    end
    if (errs_seen.size() - errs_before != 1) begin
      error($sformatf("%0d error reports, expected 1", errs_seen.size() - errs_before));
    end else if (errs_seen[errs_before].unit != UNIT_STAGING ||
                 errs_seen[errs_before].code != ERR_PAY_ECC ||
                 errs_seen[errs_before].run != run ||
                 errs_seen[errs_before].offset != 3 * 4 + target) begin
      error($sformatf("error report unit %0d code %h run %0d offset %0d, expected run %0d offset %0d",
                      errs_seen[errs_before].unit, errs_seen[errs_before].code,
                      errs_seen[errs_before].run, errs_seen[errs_before].offset, run,
                      3 * 4 + target));
    end
    line_bad.delete();
    line_soft.delete();
  endtask

  // Seed keys of resumed runs, in a first chunk and in a burst read only for its seed
  task automatic seed_case(logic [1:0] size);
    col_t c[4];
    int unsigned n;
    chunk_t resumed[$];
    chunk_t held[$];
    int unsigned stalled;

    $display("resume seeds, %0d-byte entries", 16 << size);
    n = pick_cols(size, c);
    new_job(size, n, c);

    // Seed in the slot before the run's first entry. Beats before it carry no line.
    for (int unsigned r = 0; r < 12; r++) begin
      chunk_t ch;
      int unsigned first = 1 + $urandom_range(2);
      make_chunk(3 * r + 1, 2 + $urandom_range(40), first, 4 - first, r % 3 == 0, ch);
      avail_seen[ch.run][ch.index%2] = ch.index / 2;
      model_chunk(ch);
      for (int unsigned b = 0; b < beats_per_chunk(); b++) send_beat(ch, b, first - 1);
      chunk_queue.push_back(ch);
      resumed.push_back(ch);
    end
    foreach (resumed[i]) consume(resumed[i]);

    // Seed-only bursts write neither payload nor keys over the chunk already in the half
    for (int unsigned r = 0; r < 6; r++) begin
      chunk_t ch;
      chunk_t seed_burst;
      make_chunk(3 * r + 2, 2 * $urandom_range(20), 0, 4, 0, ch);
      avail_seen[ch.run][ch.index%2] = ch.index / 2;
      model_chunk(ch);
      for (int unsigned b = 0; b < beats_per_chunk(); b++) send_beat(ch, b);
      seed_burst = ch;
      for (int unsigned b = 0; b < 4; b++) begin
        for (int unsigned i = 0; i < 16; i++) seed_burst.words[b][32*i+:32] = $urandom;
        seed_burst.has_line[b] = 0;
      end
      for (int unsigned b = 0; b < beats_per_chunk(); b++) send_beat(seed_burst, b, 3, 1);
      chunk_queue.push_back(ch);
      held.push_back(ch);
    end
    foreach (held[i]) consume(held[i]);

    // A seed beat waits while the checker cannot take its key
    seed_hold = 1;
    @(negedge clk);
    begin
      chunk_t ch;
      make_chunk(200 % RUNS, 5, 3, 1, 1, ch);
      avail_seen[ch.run][ch.index%2] = ch.index / 2;
      model_chunk(ch);
      fork
        for (int unsigned b = 0; b < beats_per_chunk(); b++) send_beat(ch, b, 2);
        begin
          stalled = 0;
          repeat (20) begin
            @(posedge clk);
            if (beat_bus.valid && beat_bus.seed && !beat_bus.ready) stalled++;
          end
          seed_hold = 0;
        end
      join
      chunk_queue.push_back(ch);
      consume(ch);
    end
    if (stalled < 10) error($sformatf("seed beat stalled %0d of 20 cycles with ready low", stalled));
    repeat (KEYNORM_LAT + 4) @(negedge clk);

    if (seeds_seen.size() != seeds_expected.size()) begin
      error($sformatf("%0d seeds seen, expected %0d", seeds_seen.size(), seeds_expected.size()));
    end else begin
      foreach (seeds_seen[i]) begin
        if (seeds_seen[i] !== seeds_expected[i]) begin
          error($sformatf("seed %0d is run %0d key %h, expected run %0d key %h", i,
                          seeds_seen[i][LEVELS+131:132], seeds_seen[i][131:0],
                          seeds_expected[i][LEVELS+131:132], seeds_expected[i][131:0]));
        end
      end
    end
    $display("checked %0d seeds", seeds_seen.size());
  endtask

  // A full bank queue withdraws ready, and queued words are read back correctly
  task automatic backpressure_case();
    col_t c[4];
    int unsigned n;
    int unsigned lines[$];
    int unsigned bank_lines[$];
    int unsigned stalled;
    int unsigned taken_before;
    chunk_t beats[6];

    $display("bank queue backpressure");
    n = pick_cols(ESZ_16, c);
    new_job(ESZ_16, n, c);
    take_lines(48, lines);
    foreach (lines[i]) if (lines[i] % 8 == 5) bank_lines.push_back(lines[i]);
    for (int unsigned i = 0; i < 6; i++) begin
      beats[i].run = i;
      beats[i].index = 0;
      for (int unsigned k = 0; k < 16; k++) beats[i].words[0][32*k+:32] = $urandom;
      beats[i].has_line[0] = 1;
      beats[i].line[0] = bank_lines[i];
      beats[i].last_lane[0] = 3;
      beats[i].first = 0;
      beats[i].count = 4;
      line_data[bank_lines[i]] = beats[i].words[0];
    end
    send_beat(beats[0], 0);
    pop_spare(65);
    repeat (4) @(negedge clk);

    // Read bank 5 every cycle while beats for the same bank arrive
    fork
      begin
        for (int unsigned i = 0; i < 60; i++) begin
          @(negedge clk);
          drive_read(beats[0], i % 4, 0);
          // End on the queued words, which the busy bank has not yet written
          if (i >= 56) drive_read(beats[i-55], 0, 0);
        end
        @(negedge clk);
        pay.req_valid = 0;
      end
      begin
        stalled = 0;
        taken_before = beats_taken;
        repeat (3) @(negedge clk);
        for (int unsigned i = 1; i < 6; i++) begin
          beat_bus.valid = 1;
          beat_bus.run = LEVELS'(beats[i].run);
          beat_bus.half = 0;
          beat_bus.beat = 0;
          beat_bus.data = beats[i].words[0];
          beat_bus.line_valid = 1;
          beat_bus.line = PTAG_LINE_W'(beats[i].line[0]);
          beat_bus.last_lane = 2'd3;
          @(posedge clk);
          while (!beat_bus.ready) begin
            stalled++;
            @(posedge clk);
          end
          @(negedge clk);
          beat_bus.valid = 0;
          beat_bus.line_valid = 0;
        end
      end
    join
    if (stalled < 40) error($sformatf("fifth beat to a busy bank stalled only %0d cycles", stalled));
    if (beats_taken - taken_before != 5) error("beats lost under backpressure");
    $display("fifth beat held for %0d cycles", stalled);
    for (int unsigned i = 1; i < 6; i++) read_entry(beats[i], 0, 0);
    repeat (8) @(negedge clk);
  endtask

  // One beat in and one payload read out in every cycle with 16-byte entries
  task automatic rate_case();
    col_t c[4];
    int unsigned n;
    int unsigned nruns = RUNS < 256 ? RUNS : 256;
    chunk_t first_chunks[$];
    chunk_t second[$];
    int unsigned stalls_before;
    int unsigned taken_before;
    int unsigned reads;
    longint unsigned start;

    $display("16-byte rate");
    n = pick_cols(ESZ_16, c);
    new_job(ESZ_16, n, c);
    act_as_reader = 0;
    for (int unsigned r = 0; r < nruns; r++) begin
      chunk_t ch;
      make_chunk(r, 0, 0, 4, 0, ch);
      first_chunks.push_back(ch);
    end
    load(first_chunks);
    foreach (first_chunks[i]) consume(first_chunks[i], 0);
    for (int unsigned r = 0; r < nruns; r++) begin
      chunk_t ch;
      make_chunk(r, 1, 0, 4, 1, ch);
      second.push_back(ch);
      model_chunk(ch);
    end
    repeat (10) @(negedge clk);

    // Beats of every second chunk against reads of every first-chunk entry
    stalls_before = beat_stall_cycles;
    taken_before = beats_taken;
    reads = 0;
    start = cycle;
    fork
      begin
        foreach (second[i]) begin
          @(negedge clk);
          beat_bus.valid = 1;
          beat_bus.run = LEVELS'(second[i].run);
          beat_bus.half = 1;
          beat_bus.beat = 0;
          beat_bus.data = second[i].words[0];
          beat_bus.line_valid = 1;
          beat_bus.line = PTAG_LINE_W'(second[i].line[0]);
          beat_bus.last_lane = 2'd3;
          @(posedge clk);
          while (!beat_bus.ready) @(posedge clk);
          chunk_queue.push_back(second[i]);
        end
        @(negedge clk);
        beat_bus.valid = 0;
        beat_bus.line_valid = 0;
      end
      begin
        foreach (first_chunks[i]) begin
          @(negedge clk);
          drive_read(first_chunks[i], i % 4, 0);
          reads++;
        end
        @(negedge clk);
        pay.req_valid = 0;
      end
    join
    beat_rate = real'(beats_taken - taken_before) / real'(cycle - start - 1);
    read_rate = real'(reads) / real'(cycle - start - 1);
    $display("rate window: %0d beats and %0d reads in %0d cycles", beats_taken - taken_before,
             reads, cycle - start - 1);
    if (beat_stall_cycles != stalls_before) begin
      error($sformatf("%0d beat stalls at the 16-byte rate", beat_stall_cycles - stalls_before));
    end
    repeat (10) @(negedge clk);
    act_as_reader = 1;
  endtask

  // Reset in the middle of beats, reads and chunk events, then run again
  task automatic reset_case();
    col_t c[4];
    int unsigned n;
    $display("reset mid-traffic");
    n = pick_cols(ESZ_32, c);
    new_job(ESZ_32, n, c);

    // Reads here race the beats, so only their timing is checked
    pop_spare(40);
    pay_data_known = 0;
    fork
      begin : traffic_thread
        chunk_t list[$];
        for (int unsigned r = 0; r < 40; r++) begin
          chunk_t ch;
          make_chunk(r, 0, 0, 4, 0, ch);
          list.push_back(ch);
        end
        fork
          load(list);
          begin
            foreach (list[i]) begin
              repeat (2) @(negedge clk);
              drive_read(list[i], 0, 0);
            end
          end
        join
      end
      begin
        repeat (37) @(negedge clk);
        disable traffic_thread;
      end
    join
    @(negedge clk);
    rst_n = 0;
    idle_bus();
    chunk_queue.delete();
    repeat (3) @(negedge clk);
    if (beat_bus.ready) error("beat ready high during reset");
    rst_n = 1;
    @(negedge clk);
    if (job.stg_idle) error("idle during the reset sweep");
    for (int unsigned i = 0; i < PAYLOAD_RD_LAT + 2; i++) begin
      if (pay.rsp_valid || keys.avail_valid || pick_bus.valid || err_bus.err.valid) begin
        error("response after reset");
      end
      @(negedge clk);
    end
    wait_idle();
    pay_data_known = 1;
  endtask
