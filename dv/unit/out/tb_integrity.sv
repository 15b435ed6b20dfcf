// Integrity checker unit test

module tb_integrity #(
    parameter int unsigned LEVELS = 12
);
  import ibs_pkg::*;

  localparam int unsigned KEY_W = 132;
  localparam int unsigned WATCHDOG = 600000;
  localparam int unsigned TILE = 8192;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  ibs_job_if job ();
  ibs_wr_stream_if in_line ();
  ibs_wr_stream_if out_line ();
  ibs_pop_if #(
      .RUN_W(LEVELS),
      .KEY_W(KEY_W)
  ) pop ();
  ibs_seed_if #(
      .RUN_W(LEVELS),
      .KEY_W(KEY_W)
  ) seed ();
  ibs_err_if err ();
  evt_t evt;

  ibs_integrity #(
      .LEVELS(LEVELS),
      .KEY_W (KEY_W)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job),
      .in   (in_line),
      .out  (out_line),
      .pop  (pop),
      .seed (seed),
      .err  (err),
      .evt  (evt)
  );

  always #5 clk = ~clk;

  assign in_line.sum = '0;

  // Stop a hung test
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_integrity: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // CRC-64/XZ, bit by bit from the definition
  function automatic logic [63:0] crc64(input logic [7:0] bytes[], input int first, input int n);
    logic [63:0] crc;
    crc = '1;
    for (int i = 0; i < n; i++) begin
      crc ^= 64'(bytes[first+i]);
      for (int b = 0; b < 8; b++) begin
        crc = crc[0] ? (crc >> 1) ^ 64'hC96C_5795_D787_0F42 : crc >> 1;
      end
    end
    return ~crc;
  endfunction

  // Job columns: an unsigned 2-byte value and a descending 3-byte string with a null bit
  col_t [MAX_COLS-1:0] cols;
  logic [2:0] num_cols;

  function automatic col_t column(input logic [2:0] ctype, input int offset, input int width,
                                  input logic desc, input logic null_en, input int null_offset,
                                  input int null_bit, input logic nulls_last);
    col_t c;
    c = '0;
    c.ctype = ctype;
    c.offset = 6'(offset);
    c.width_m1 = 3'(width - 1);
    c.desc = desc;
    c.null_en = null_en;
    c.null_offset = 6'(null_offset);
    c.null_bit = 3'(null_bit);
    c.nulls_last = nulls_last;
    return c;
  endfunction

  // Normalized key of an entry, written from the encoding rules
  function automatic logic [KEY_W-1:0] key_of(input logic [7:0] e[]);
    logic [KEY_W-1:0] key;
    int pos;
    key = '0;
    pos = KEY_W;
    for (int c = 0; c < int'(num_cols); c++) begin
      int width;
      int offset;
      int null_offset;
      logic [7:0] data;
      logic [63:0] value;
      logic is_null;
      width = int'(cols[c].width_m1) + 1;
      offset = int'(cols[c].offset);
      null_offset = int'(cols[c].null_offset);
      value = '0;
      for (int b = 0; b < width; b++) begin
        data = e[offset+b];
        if (cols[c].ctype == COL_BYTES) begin
          value = (value << 8) | 64'(data);
        end else begin
          value |= 64'(data) << (8 * b);
        end
      end
      if (cols[c].ctype == COL_SINT) begin
        value[8*width-1] = ~value[8*width-1];
      end
      if (cols[c].desc) begin
        for (int i = 0; i < 8 * width; i++) begin
          value[i] = ~value[i];
        end
      end
      data = e[null_offset];
      is_null = cols[c].null_en && data[cols[c].null_bit];
      if (is_null) begin
        value = '0;
      end
      pos--;
      key[pos] = cols[c].null_en ? (is_null ? cols[c].nulls_last : !cols[c].nulls_last) : 1'b1;
      for (int i = 8 * width - 1; i >= 0; i--) begin
        pos--;
        key[pos] = value[i];
      end
    end
    return key;
  endfunction

  // Entries of the current job in output order
  typedef struct {
    logic [7:0] bytes[];
    logic [KEY_W-1:0] key;
    logic [MAX_RUN_W-1:0] run;
    logic [RUN_LEN_W-1:0] offset;
    logic eot;
  } entry_t;

  entry_t entries[$];
  logic [1:0] esz;
  int sink_stall = 0;
  int source_gap = 0;

  // Random entry with key columns drawn from a small range, so that keys repeat
  function automatic entry_t random_entry(input int key_range);
    entry_t x;
    int size;
    size = int'(entry_bytes(esz));
    x.bytes = new[size];
    foreach (x.bytes[i]) begin
      x.bytes[i] = 8'($urandom);
    end
    x.bytes[0] = 8'($urandom_range(key_range));
    x.bytes[1] = 8'($urandom_range(1));
    x.bytes[4] = 8'($urandom_range(key_range));
    x.bytes[5] = 8'($urandom_range(1));
    x.bytes[6] = 8'($urandom_range(key_range));
    x.run = MAX_RUN_W'($urandom_range(15));
    x.offset = RUN_LEN_W'($urandom);
    x.eot = 1'b0;
    x.key = key_of(x.bytes);
    return x;
  endfunction

  // Order of two (key, run) pairs
  function automatic logic pair_less(input entry_t a, input entry_t b);
    return {a.key, a.run} < {b.key, b.run};
  endfunction

  // Sorted tiles of the given sizes, each ending with a tile-end flag in run formation
  task automatic make_sorted(input int n, input int key_range, input int tiles[$],
                             input logic runform);
    entry_t pool[$];
    int first;
    int t;
    entries.delete();
    first = 0;
    t = 0;
    while (first < n) begin
      int size;
      size = t < tiles.size() ? tiles[t] : n;
      pool.delete();
      for (int i = first; i < n && i < first + size; i++) begin
        pool.push_back(random_entry(key_range));
      end
      pool.sort() with ({item.key, item.run});
      pool[pool.size()-1].eot = runform;
      foreach (pool[i]) begin
        entries.push_back(pool[i]);
      end
      first += size;
      t++;
    end
  endtask

  // Lines made from the entries, with the expected results
  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic [2:0] count;
    logic [CRC_W-1:0] checksum;
    logic [3:0][MAX_RUN_W-1:0] runs;
    logic [3:0][RUN_LEN_W-1:0] offsets;
    logic [KEY_W-1:0] key;
    logic last;
    logic eot;
    logic bad_in;
    logic bad_out;
    logic word_lost;
    int fault_run;
    int fault_offset;
  } line_t;

  line_t lines[$];
  int expected_faults;
  logic [MAX_RUN_W-1:0] first_fault_run;
  int first_fault_offset;
  logic seed_pair;
  entry_t seed_entry;

  task automatic make_lines(input logic runform, input int bad_in_line);
    int per_line;
    int size;
    int k;
    per_line = int'(entries_per_beat(esz));
    size = int'(entry_bytes(esz));
    lines.delete();
    expected_faults = 0;
    k = 0;
    while (k < entries.size()) begin
      line_t l;
      l.data = '0;
      l.strb = '0;
      l.count = '0;
      l.checksum = '0;
      l.runs = '0;
      l.offsets = '0;
      l.eot = 1'b0;
      l.bad_out = 1'b0;
      l.word_lost = 1'b0;
      l.fault_run = -1;
      l.fault_offset = -1;
      for (int e = 0; e < per_line && k < entries.size(); e++) begin
        logic   has_prior;
        entry_t prior;
        has_prior = k > 0 ? !entries[k-1].eot : seed_pair && !runform;
        prior = k > 0 ? entries[k-1] : seed_entry;
        for (int b = 0; b < size; b++) begin
          l.data[8*(e*size+b)+:8] = entries[k].bytes[b];
          l.strb[e*size+b] = 1'b1;
        end
        l.checksum += crc64(entries[k].bytes, 0, size);
        l.runs[e] = entries[k].run;
        l.offsets[e] = entries[k].offset;
        l.key = entries[k].key;
        l.eot = entries[k].eot;
        l.count++;
        if (has_prior && pair_less(entries[k], prior) && lines.size() != bad_in_line) begin
          if (!l.bad_out) begin
            l.fault_run = int'(entries[k].run);
            l.fault_offset = int'(entries[k].offset);
          end
          l.bad_out = 1'b1;
        end
        k++;
      end
      l.last   = lines.size() % 4 == 3 || k == entries.size();
      l.bad_in = lines.size() == bad_in_line;
      if (l.bad_out) begin
        if (expected_faults == 0) begin
          first_fault_run = MAX_RUN_W'(l.fault_run);
          first_fault_offset = l.fault_offset;
        end
        expected_faults++;
      end
      lines.push_back(l);
    end
  endtask

  // Drive the lines and an end marker
  task automatic send_lines();
    foreach (lines[i]) begin
      while ($urandom_range(
          99
      ) < source_gap) begin
        in_line.valid <= 1'b0;
        @(posedge clk);
      end
      in_line.valid <= 1'b1;
      in_line.data <= lines[i].data;
      in_line.strb <= lines[i].strb;
      in_line.count <= lines[i].count;
      in_line.runs <= lines[i].runs;
      in_line.offsets <= lines[i].offsets;
      in_line.key <= '0;
      in_line.last <= lines[i].last;
      in_line.eot <= lines[i].eot;
      in_line.eos <= 1'b0;
      in_line.bad <= lines[i].bad_in;
      @(negedge clk);
      while (!in_line.ready) @(negedge clk);
      @(posedge clk);
    end
    in_line.valid <= 1'b1;
    in_line.eos   <= 1'b1;
    in_line.count <= '0;
    in_line.last  <= 1'b0;
    in_line.eot   <= 1'b0;
    in_line.bad   <= 1'b0;
    @(negedge clk);
    while (!in_line.ready) @(negedge clk);
    @(posedge clk);
    in_line.valid <= 1'b0;
    in_line.eos   <= 1'b0;
  endtask

  // Check every line that leaves
  int   received;
  logic eos_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_line.ready <= 1'b0;
    end else begin
      out_line.ready <= $urandom_range(99) >= sink_stall;
    end
  end

  always @(posedge clk) begin
    if (rst_n && out_line.valid && out_line.ready) begin
      if (out_line.eos) begin
        eos_seen = 1'b1;
        if (received != lines.size()) begin
          $display("ERROR end marker after %0d of %0d lines", received, lines.size());
          errors++;
        end
      end else if (received >= lines.size()) begin
        $display("ERROR extra line");
        errors++;
      end else begin
        line_t l;
        l = lines[received];
        if (l.word_lost) begin
          if (!out_line.bad) begin
            $display("ERROR line %0d left good after an uncorrectable word", received);
            errors++;
          end
        end else if (out_line.data != l.data || out_line.strb != l.strb || out_line.count != l.count
            || out_line.runs != l.runs || out_line.offsets != l.offsets
            || out_line.last != l.last || out_line.eot != l.eot) begin
          $display("ERROR line %0d changed on its way through", received);
          errors++;
        end
        if (!l.word_lost && out_line.key != l.key) begin
          $display("ERROR line %0d key %h, expected %h", received, out_line.key, l.key);
          errors++;
        end
        if (!l.word_lost && out_line.sum != l.checksum) begin
          $display("ERROR line %0d sum %h, expected %h", received, out_line.sum, l.checksum);
          errors++;
        end
        if (!l.word_lost && out_line.bad != (l.bad_in || l.bad_out)) begin
          $display("ERROR line %0d bad %0b, expected %0b", received, out_line.bad,
                   l.bad_in || l.bad_out);
          errors++;
        end
        received++;
      end
    end
  end

  // Faults and events
  int   n_in_order;
  int   n_order_corr;
  int   n_out_order;
  int   n_out_corr;
  int   n_fault;
  err_t first_err;

  always @(posedge clk) begin
    if (rst_n) begin
      n_in_order += int'(evt.in_order);
      n_order_corr += int'(evt.order_corr);
      n_out_order += int'(evt.out_order);
      n_out_corr += int'(evt.out_corr);
      if (err.err.valid) begin
        if (n_fault == 0) begin
          first_err = err.err;
        end
        n_fault++;
      end
    end
  end

  task automatic clear_counts();
    n_in_order = 0;
    n_order_corr = 0;
    n_out_order = 0;
    n_out_corr = 0;
    n_fault = 0;
    first_err = '0;
    received = 0;
    eos_seen = 1'b0;
  endtask

  task automatic expect_equal(input string what, input longint seen, input longint want);
    if (seen != want) begin
      $display("ERROR %s is %0d, expected %0d", what, seen, want);
      errors++;
    end
  endtask

  task automatic start_job(input logic [7:0] opcode);
    @(posedge clk);
    job.cfg <= '0;
    job.cfg.opcode <= opcode;
    job.cfg.esz <= esz;
    job.cfg.cols <= cols;
    job.cfg.num_cols <= num_cols;
    job.seed <= '0;
    if (seed_pair) begin
      job.seed.valid <= 1'b1;
      job.seed.last_valid <= 1'b1;
      job.seed.last_key <= seed_entry.key;
      job.seed.last_run <= seed_entry.run;
    end
    job.start <= 1'b1;
    @(posedge clk);
    job.start <= 1'b0;
  endtask

  // End the job and wait out the table's clearing sweep
  task automatic end_job();
    repeat (4) @(posedge clk);
    job.flush <= 1'b1;
    @(posedge clk);
    job.flush <= 1'b0;
    job.seed  <= '0;
    seed_pair = 1'b0;
    repeat (2 ** LEVELS + 2) @(posedge clk);
  endtask

  // Flip bits of one stored word of the output FIFO right after its write, sampling the write
  // port and changing the word at falling edges
  localparam int unsigned WORD_DATA_LSB = 435;
  int flip_line = -1;
  int flip_bits[$];
  int pushes;
  bit flip_armed;
  int flip_addr;

  always @(negedge clk) begin
    if (!rst_n || job.start) begin
      pushes = 0;
      flip_armed = 1'b0;
    end else begin
      if (flip_armed) begin
        foreach (flip_bits[i]) dut.u_fifo.u_fifo.u_ram.g_model.mem[flip_addr][flip_bits[i]] ^= 1'b1;
        flip_armed = 1'b0;
        flip_line  = -1;
      end
      if (dut.u_fifo.u_fifo.u_ram.we) begin
        if (pushes == flip_line) begin
          flip_addr  = int'(dut.u_fifo.u_fifo.u_ram.waddr);
          flip_armed = 1'b1;
        end
        pushes++;
      end
    end
  end

  task automatic fifo_flip_job(input string name, input int line, input int bits[$],
                               input int corrections, input bit uncorrectable,
                               input bit place_lost = 1'b0);
    int no_tiles[$];
    esz = ESZ_32;
    $display("job %s: bits %p flipped in line %0d", name, bits, line);
    clear_counts();
    make_sorted(200, 50, no_tiles, 1'b0);
    make_lines(1'b0, -1);
    lines[line].word_lost = uncorrectable;
    flip_line = line;
    flip_bits = bits;
    start_job(OP_MERGE);
    send_lines();
    while (!eos_seen) @(posedge clk);
    repeat (6) @(posedge clk);
    expect_equal("lines", received, lines.size());
    expect_equal("out_corr events", n_out_corr, corrections);
    expect_equal("faults", n_fault, uncorrectable);
    if (uncorrectable) begin
      expect_equal("fault unit", first_err.unit, UNIT_INTEGRITY);
      expect_equal("fault code", first_err.code, ERR_OUT_ECC);
      expect_equal("fault run", first_err.run,
                   place_lost ? 32'hFFFF_FFFF : 32'(lines[line].runs[0]));
      expect_equal("fault offset", first_err.offset,
                   place_lost ? 32'hFFFF_FFFF : 32'(lines[line].offsets[0]));
    end
    end_job();
  endtask

  // Run one job through the line path
  task automatic line_job(input string name, input logic [1:0] size, input int n,
                          input int key_range, input int swaps, input int bad_in_line,
                          input logic runform, input int tiles[$] = {});
    esz = size;
    $display("job %s: %0d entries of %0d bytes, %0d swaps", name, n, entry_bytes(size), swaps);
    clear_counts();
    make_sorted(n, key_range, tiles, runform);
    for (int s = 0; s < swaps; s++) begin
      int k;
      entry_t t;
      // Swap only a strictly ordered neighbour pair, so every swap plants a fault
      do k = $urandom_range(n - 2); while (!pair_less(entries[k], entries[k+1]) || entries[k].eot);
      t = entries[k];
      entries[k] = entries[k+1];
      entries[k+1] = t;
    end
    make_lines(runform, bad_in_line);
    if (swaps > 0 && expected_faults == 0) begin
      $display("ERROR job %s planted no fault", name);
      errors++;
    end
    start_job(runform ? OP_RUNFORM : OP_MERGE);
    send_lines();
    while (!eos_seen) @(posedge clk);
    repeat (6) @(posedge clk);
    $display("  %0d faults expected, %0d reported", expected_faults, n_fault);
    expect_equal("lines", received, lines.size());
    expect_equal("out_order events", n_out_order, expected_faults);
    expect_equal("fault reports", n_fault, expected_faults);
    if (expected_faults > 0) begin
      expect_equal("fault unit", first_err.unit, UNIT_INTEGRITY);
      expect_equal("fault code", first_err.code, ERR_OUT_ORDER);
      expect_equal("fault run", first_err.run, first_fault_run);
      expect_equal("fault offset", first_err.offset, first_fault_offset);
    end
    end_job();
  endtask

  // Pops, seeds and table bit flips for the input-order check
  typedef enum {
    EV_POP,
    EV_SEED,
    EV_FLIP
  } ev_kind_e;

  typedef struct {
    ev_kind_e kind;
    logic [LEVELS-1:0] run;
    logic [KEY_W-1:0] key;
    int offset;
    int bits;
  } event_t;

  event_t events[$];
  int queue_hits;
  int register_hits;
  int ready_low;
  logic seed_late;
  int want_faults;
  int want_in_order;
  int want_order_corr;
  err_t want_err;

  // Runs with nondecreasing keys from a random first offset, interleaved at random
  task automatic make_pops(input int runs, input int per_run, input int fault_run,
                           input int fault_offset, input logic back_to_back, input logic seeded);
    logic [KEY_W-1:0] last_key[int];
    int left[int];
    int done_count[int];
    int base[int];
    int total;
    int previous;
    events.delete();
    for (int r = 0; r < runs; r++) begin
      last_key[r] = KEY_W'(1000 + $urandom_range(100));
      left[r] = per_run;
      done_count[r] = 0;
      base[r] = seeded ? 1 + $urandom_range(5000) : 0;
    end
    total = runs * per_run;
    previous = -1;
    for (int i = 0; i < total; i++) begin
      int r;
      event_t e;
      do begin
        r = $urandom_range(runs - 1);
        if (back_to_back && previous >= 0 && left[previous] > 0 && $urandom_range(1) == 1) begin
          r = previous;
        end
      end while (left[r] == 0);
      e.kind = EV_POP;
      e.run  = LEVELS'(r * 263 % (2 ** LEVELS));
      e.bits = 0;
      if (seeded && done_count[r] == 0) begin
        event_t s;
        s.kind = EV_SEED;
        s.run = e.run;
        s.key = last_key[r];
        s.offset = base[r] - 1;
        s.bits = 0;
        // Send some seeds a few pops early, so that they wait in the checker's queue. A retried
        // burst sends a run's seed twice, the first time possibly with bad data. Late seeds
        // come in the cycle of their run's first pop.
        if (seed_late) begin
          if ($urandom_range(3) == 0) begin
            event_t stale;
            stale = s;
            stale.key = {1'b1, KEY_W'($urandom)} >> 1;
            events.push_back(stale);
          end
          events.push_back(s);
        end else if ($urandom_range(3) == 0) begin
          event_t stale;
          stale = s;
          stale.key = {1'b1, KEY_W'($urandom)} >> 1;
          events.insert(events.size() - $urandom_range(events.size() < 6 ? events.size() : 6),
                        stale);
          events.push_back(s);
        end else begin
          events.insert(events.size() - $urandom_range(events.size() < 6 ? events.size() : 6), s);
        end
      end
      if (done_count[r] == fault_offset && r == fault_run) begin
        e.key = last_key[r] - 1;
      end else begin
        e.key = last_key[r] + KEY_W'($urandom_range(2));
      end
      e.offset = base[r] + done_count[r];
      last_key[r] = e.key;
      events.push_back(e);
      left[r]--;
      done_count[r]++;
      previous = r;
    end
  endtask

  // Flip table bits of a run between two of its pops
  task automatic plant_flip(input int index, input int bits);
    event_t f;
    int k;
    k = index;
    // Keep to one flip per stored word, because three flipped bits are beyond SECDED
    while (k < events.size() && (events[k].kind != EV_POP || events[k-1].kind == EV_FLIP)) k++;
    if (k >= events.size()) return;
    f.kind = EV_FLIP;
    f.run = events[k].run;
    f.key = '0;
    f.offset = 0;
    f.bits = bits;
    events.insert(k, f);
  endtask

  // Expected faults, from the events alone
  task automatic expect_pops(input logic check);
    logic [KEY_W-1:0] prior[int];
    logic damaged[int];
    logic mended[int];
    want_faults = 0;
    want_in_order = 0;
    want_order_corr = 0;
    want_err = '0;
    foreach (events[i]) begin
      int   r;
      err_t e;
      r = int'(events[i].run);
      if (!prior.exists(r)) begin
        prior[r]   = '0;
        damaged[r] = 1'b0;
        mended[r]  = 1'b0;
      end
      e = '0;
      case (events[i].kind)
        EV_SEED: prior[r] = events[i].key;
        EV_FLIP: begin
          damaged[r] = events[i].bits >= 2;
          mended[r]  = events[i].bits == 1;
        end
        default: begin
          e.unit = UNIT_INTEGRITY;
          e.run = 32'(r);
          e.offset = 32'(events[i].offset);
          if (check && damaged[r]) begin
            e.code = ERR_ORDER_ECC;
          end else if (check && events[i].key < prior[r]) begin
            e.code = ERR_IN_ORDER;
          end
          if (e.code == ERR_IN_ORDER) begin
            want_in_order++;
          end
          if (check && mended[r]) begin
            want_order_corr++;
          end
          if (e.code != 0) begin
            if (want_faults == 0) begin
              want_err = e;
            end
            want_faults++;
          end
          prior[r]   = events[i].key;
          damaged[r] = 1'b0;
          mended[r]  = 1'b0;
        end
      endcase
    end
  endtask

  // Count pops whose seed had not reached the table yet
  always @(posedge clk) begin
    if (rst_n && dut.u_in.pop_valid[0]) begin
      queue_hits += int'(dut.u_in.seed_hit != '0);
      register_hits += int'(dut.u_in.seed_in_hit);
    end
    if (rst_n && !dut.in_sweeping) begin
      ready_low += int'(!seed.ready);
    end
  end

  // Flip bits of one stored word, as a fault in the RAM would
  task automatic flip_word(input logic [LEVELS-1:0] run, input int bits);
    logic [140:0] word;
    int first;
    word  = dut.u_in.u_last.g_model.mem[run];
    first = $urandom_range(140 - bits);
    for (int b = 0; b < bits; b++) begin
      word[first+b] = ~word[first+b];
    end
    dut.u_in.u_last.g_model.mem[run] = word;
  endtask

  // Send a seed in the same cycle as the pop that follows it, the closest the checker allows
  task automatic send_events(input int gap);
    logic   seed_pending;
    event_t pending;
    seed_pending = 1'b0;
    foreach (events[i]) begin
      while ($urandom_range(
          99
      ) < gap) begin
        pop.valid  <= 1'b0;
        seed.valid <= 1'b0;
        @(posedge clk);
      end
      if (events[i].kind == EV_SEED) begin
        if (seed_pending) begin
          send_seed(pending);
        end
        pending = events[i];
        seed_pending = 1'b1;
      end else if (events[i].kind == EV_FLIP) begin
        if (seed_pending) begin
          send_seed(pending);
          seed_pending = 1'b0;
        end
        pop.valid <= 1'b0;
        repeat (8) @(posedge clk);
        flip_word(events[i].run, events[i].bits);
      end else begin
        if (seed_pending) begin
          wait_seed_ready();
          seed.valid <= 1'b1;
          seed.run   <= pending.run;
          seed.key   <= pending.key;
          seed_pending = 1'b0;
        end
        pop.valid  <= 1'b1;
        pop.run    <= events[i].run;
        pop.pos    <= 3'(i);
        pop.key    <= events[i].key;
        pop.offset <= RUN_LEN_W'(events[i].offset);
        @(posedge clk);
        seed.valid <= 1'b0;
      end
    end
    pop.valid  <= 1'b0;
    seed.valid <= 1'b0;
  endtask

  task automatic wait_seed_ready();
    @(negedge clk);
    while (!seed.ready) begin
      pop.valid <= 1'b0;
      @(negedge clk);
    end
  endtask

  task automatic send_seed(input event_t e);
    pop.valid <= 1'b0;
    wait_seed_ready();
    seed.valid <= 1'b1;
    seed.run   <= e.run;
    seed.key   <= e.key;
    @(posedge clk);
    seed.valid <= 1'b0;
  endtask

  task automatic pop_job(input string name, input logic [7:0] opcode, input int runs,
                         input int per_run, input int fault_run, input int fault_offset,
                         input logic back_to_back, input int gap, input logic seeded,
                         input int flips);
    $display("job %s: %0d runs of %0d pops, fault in run %0d at pop %0d, %0s, %0d flips", name,
             runs, per_run, fault_run, fault_offset, seeded ? "seeded" : "unseeded", flips);
    clear_counts();
    lines.delete();
    make_pops(runs, per_run, fault_run, fault_offset, back_to_back, seeded);
    for (int f = 0; f < flips; f++) begin
      plant_flip(int'($urandom_range(events.size() - 1)), f % 2 == 0 ? 1 : 2);
    end
    expect_pops(opcode != OP_RUNFORM);
    queue_hits = 0;
    register_hits = 0;
    ready_low = 0;
    start_job(opcode);
    send_events(gap);
    repeat (12) @(posedge clk);
    $display("  %0d faults expected, %0d reported, seeds taken from the queue %0d, register %0d",
             want_faults, n_fault, queue_hits, register_hits);
    if (seeded && gap == 0 && (queue_hits == 0 || register_hits == 0)) begin
      $display("ERROR no pop found its seed still queued");
      errors++;
    end
    if (seed_late) begin
      $display("  seed.ready low for %0d cycles", ready_low);
      if (ready_low == 0 || register_hits == 0) begin
        $display("ERROR late seeds never filled the queue or never met their pop");
        errors++;
      end
    end
    expect_equal("in_order events", n_in_order, want_in_order);
    expect_equal("order_corr events", n_order_corr, want_order_corr);
    expect_equal("fault reports", n_fault, want_faults);
    if (want_faults > 0) begin
      expect_equal("fault unit", first_err.unit, want_err.unit);
      expect_equal("fault code", first_err.code, want_err.code);
      expect_equal("fault run", first_err.run, want_err.run);
      expect_equal("fault offset", first_err.offset, want_err.offset);
    end
    end_job();
  endtask

  initial begin
    void'($urandom(32'd5));
    job.start = 1'b0;
    job.stop = 1'b0;
    job.flush = 1'b0;
    job.cfg = '0;
    in_line.valid = 1'b0;
    in_line.eos = 1'b0;
    pop.valid = 1'b0;
    seed.valid = 1'b0;
    seed_late = 1'b0;
    job.seed = '0;
    seed_pair = 1'b0;
    cols = '0;
    cols[0] = column(COL_UINT, 0, 2, 1'b0, 1'b0, 0, 0, 1'b0);
    cols[1] = column(COL_BYTES, 4, 3, 1'b1, 1'b1, 8, 0, 1'b1);
    num_cols = 3'd2;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2 ** LEVELS + 2) @(posedge clk);

    $display("checking a build with LEVELS = %0d", LEVELS);
    $display("checking sums and order with no faults");
    line_job("sorted16", ESZ_16, 2001, 15, 0, -1, 1'b0);
    line_job("sorted32", ESZ_32, 999, 15, 0, -1, 1'b0);
    line_job("sorted64", ESZ_64, 600, 15, 0, -1, 1'b0);

    $display("checking equal keys");
    line_job("equal16", ESZ_16, 800, 0, 0, -1, 1'b0);

    $display("checking under backpressure");
    sink_stall = 40;
    source_gap = 30;
    line_job("stall16", ESZ_16, 1000, 15, 0, -1, 1'b0);
    line_job("stall64", ESZ_64, 400, 15, 0, -1, 1'b0);
    sink_stall = 0;
    source_gap = 0;

    $display("checking output order faults");
    line_job("swap16", ESZ_16, 600, 200, 1, -1, 1'b0);
    line_job("swap32", ESZ_32, 600, 200, 3, -1, 1'b0);
    line_job("swap64", ESZ_64, 300, 200, 2, -1, 1'b0);
    line_job("swap_equal", ESZ_16, 403, 0, 4, -1, 1'b0);

    $display("checking a line already marked bad");
    line_job("bad_in", ESZ_16, 200, 15, 0, 7, 1'b0);

    $display("checking run-formation tiles, which end on a tile-end flag");
    line_job("tiles", ESZ_16, 2 * TILE, 15, 0, -1, 1'b1, '{TILE, TILE});
    line_job("short_tiles", ESZ_32, 300, 15, 0, -1, 1'b1, '{64, 2, 100, 34});
    line_job("tile_swaps", ESZ_16, 400, 200, 3, -1, 1'b1, '{100, 8, 200});
    line_job("no_tile_end", ESZ_64, 120, 15, 0, -1, 1'b0, '{50, 70});

    $display("checking the committed pair of a resumed job");
    seed_pair = 1'b1;
    seed_entry = random_entry(0);
    seed_entry.key = '0;
    line_job("seed_below", ESZ_16, 300, 15, 0, -1, 1'b0);
    seed_pair = 1'b1;
    seed_entry.key = '1;
    line_job("seed_above", ESZ_32, 300, 15, 0, -1, 1'b0);
    seed_pair = 1'b1;
    seed_entry.key = '1;
    line_job("seed_runform", ESZ_16, 64, 15, 0, -1, 1'b1, '{64});

    $display("checking bit flips in the output FIFO");
    fifo_flip_job("fifo_single", 17, '{WORD_DATA_LSB + 77}, 1, 1'b0);
    fifo_flip_job("fifo_two_groups", 40, '{2, WORD_DATA_LSB + 400}, 1, 1'b0);
    fifo_flip_job("fifo_double", 23, '{600, 601}, 0, 1'b1);
    fifo_flip_job("fifo_double_place", 31, '{140, 150}, 0, 1'b1, 1'b1);

    $display("checking input order");
    pop_job("in_ok", OP_MERGE, 40, 50, -1, 0, 1'b0, 20, 1'b0, 0);
    pop_job("in_fault", OP_MERGE, 40, 50, 17, 23, 1'b0, 0, 1'b0, 0);
    pop_job("in_back_to_back", OP_MERGE, 3, 200, 1, 120, 1'b1, 0, 1'b0, 0);
    pop_job("in_first_pop", OP_MERGE, 5, 20, 2, 1, 1'b1, 0, 1'b0, 0);
    pop_job("in_runform", OP_RUNFORM, 8, 50, 3, 10, 1'b1, 0, 1'b0, 0);

    $display("checking resume seeds");
    pop_job("seed_ok", OP_MERGE, 60, 20, -1, 0, 1'b1, 0, 1'b1, 0);
    pop_job("seed_below_first", OP_MERGE, 60, 20, 31, 0, 1'b1, 0, 1'b1, 0);
    pop_job("seed_later", OP_MERGE, 60, 20, 7, 9, 1'b0, 30, 1'b1, 0);

    $display("checking late seeds, each in the cycle of its run's first pop");
    seed_late = 1'b1;
    pop_job("seed_late", OP_MERGE, 200, 3, -1, 0, 1'b0, 0, 1'b1, 0);
    pop_job("seed_late_fault", OP_MERGE, 200, 3, 77, 0, 1'b0, 0, 1'b1, 0);
    pop_job("seed_late_gaps", OP_MERGE, 100, 5, 40, 2, 1'b1, 10, 1'b1, 0);
    seed_late = 1'b0;

    $display("checking bit flips in the last-key table");
    pop_job("flip_ok", OP_MERGE, 20, 30, -1, 0, 1'b1, 10, 1'b0, 1);
    pop_job("flip_double", OP_MERGE, 20, 30, -1, 0, 1'b1, 10, 1'b0, 2);
    pop_job("flip_seeded", OP_MERGE, 20, 30, -1, 0, 1'b1, 0, 1'b1, 6);
    pop_job("flip_runform", OP_RUNFORM, 20, 30, -1, 0, 1'b1, 0, 1'b0, 2);

    $display("checking the table clears between jobs");
    pop_job("in_again", OP_MERGE, 40, 50, -1, 0, 1'b1, 0, 1'b0, 0);

    if (errors == 0) begin
      $display("PASS tb_integrity");
    end else begin
      $display("FAIL tb_integrity: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
