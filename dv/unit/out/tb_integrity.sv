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
    x.key = key_of(x.bytes);
    return x;
  endfunction

  // Order of two (key, run) pairs
  function automatic logic pair_less(input entry_t a, input entry_t b);
    return {a.key, a.run} < {b.key, b.run};
  endfunction

  task automatic make_sorted(input int n, input int key_range, input int tile);
    entry_t pool[$];
    entries.delete();
    for (int first = 0; first < n; first += tile) begin
      pool.delete();
      for (int i = first; i < n && i < first + tile; i++) begin
        pool.push_back(random_entry(key_range));
      end
      pool.sort() with ({item.key, item.run});
      foreach (pool[i]) begin
        entries.push_back(pool[i]);
      end
    end
  endtask

  // Lines made from the entries, with the expected results
  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic [2:0] count;
    logic [CRC_W-1:0] checksum;
    logic [3:0][MAX_RUN_W-1:0] runs;
    logic last;
    logic bad_in;
    logic bad_out;
    int fault_run;
  } line_t;

  line_t lines[$];
  int expected_faults;
  logic [MAX_RUN_W-1:0] first_fault_run;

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
      l.bad_out = 1'b0;
      l.fault_run = -1;
      for (int e = 0; e < per_line && k < entries.size(); e++) begin
        logic has_prior;
        has_prior = k > 0 && !(runform && k % TILE == 0);
        for (int b = 0; b < size; b++) begin
          l.data[8*(e*size+b)+:8] = entries[k].bytes[b];
          l.strb[e*size+b] = 1'b1;
        end
        l.checksum += crc64(entries[k].bytes, 0, size);
        l.runs[e] = entries[k].run;
        l.count++;
        if (has_prior && pair_less(entries[k], entries[k-1]) && lines.size() != bad_in_line) begin
          if (!l.bad_out) begin
            l.fault_run = int'(entries[k].run);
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
      in_line.data  <= lines[i].data;
      in_line.strb  <= lines[i].strb;
      in_line.count <= lines[i].count;
      in_line.runs  <= lines[i].runs;
      in_line.last  <= lines[i].last;
      in_line.eos   <= 1'b0;
      in_line.bad   <= lines[i].bad_in;
      @(negedge clk);
      while (!in_line.ready) @(negedge clk);
      @(posedge clk);
    end
    in_line.valid <= 1'b1;
    in_line.eos   <= 1'b1;
    in_line.count <= '0;
    in_line.last  <= 1'b0;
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
        if (out_line.data != l.data || out_line.strb != l.strb || out_line.count != l.count
            || out_line.runs != l.runs || out_line.last != l.last) begin
          $display("ERROR line %0d changed on its way through", received);
          errors++;
        end
        if (out_line.sum != l.checksum) begin
          $display("ERROR line %0d sum %h, expected %h", received, out_line.sum, l.checksum);
          errors++;
        end
        if (out_line.bad != (l.bad_in || l.bad_out)) begin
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
  int   n_out_order;
  int   n_fault;
  err_t first_err;

  always @(posedge clk) begin
    if (rst_n) begin
      n_in_order += int'(evt.in_order);
      n_out_order += int'(evt.out_order);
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
    n_out_order = 0;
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
    job.start <= 1'b1;
    @(posedge clk);
    job.start <= 1'b0;
  endtask

  task automatic end_job();
    repeat (4) @(posedge clk);
    job.flush <= 1'b1;
    @(posedge clk);
    job.flush <= 1'b0;
    @(posedge clk);
  endtask

  // Run one job through the line path
  task automatic line_job(input string name, input logic [1:0] size, input int n,
                          input int key_range, input int swaps, input int bad_in_line,
                          input logic runform);
    esz = size;
    $display("job %s: %0d entries of %0d bytes, %0d swaps", name, n, entry_bytes(size), swaps);
    clear_counts();
    make_sorted(n, key_range, runform ? TILE : n);
    for (int s = 0; s < swaps; s++) begin
      int k;
      entry_t t;
      k = $urandom_range(n - 2);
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
    expect_equal("lines", received, lines.size());
    expect_equal("out_order events", n_out_order, expected_faults);
    expect_equal("fault reports", n_fault, expected_faults);
    if (expected_faults > 0) begin
      expect_equal("fault unit", first_err.unit, UNIT_INTEGRITY);
      expect_equal("fault code", first_err.code, ERR_OUT_ORDER);
      expect_equal("fault run", first_err.run, first_fault_run);
    end
    end_job();
  endtask

  // Pops for the input-order check
  typedef struct {
    logic [LEVELS-1:0] run;
    logic [KEY_W-1:0]  key;
  } pop_t;

  pop_t pops[$];
  int fault_pop_run;
  int fault_pop_offset;

  // Runs with nondecreasing keys, interleaved at random, one fault planted if asked
  task automatic make_pops(input int runs, input int per_run, input int fault_run,
                           input int fault_offset, input logic back_to_back);
    logic [KEY_W-1:0] last_key[int];
    int left[int];
    int done_count[int];
    int total;
    int previous;
    pops.delete();
    for (int r = 0; r < runs; r++) begin
      last_key[r] = KEY_W'(1000 + $urandom_range(100));
      left[r] = per_run;
      done_count[r] = 0;
    end
    total = runs * per_run;
    previous = -1;
    for (int i = 0; i < total; i++) begin
      int   r;
      pop_t p;
      do begin
        r = $urandom_range(runs - 1);
        if (back_to_back && previous >= 0 && left[previous] > 0 && $urandom_range(1) == 1) begin
          r = previous;
        end
      end while (left[r] == 0);
      p.run = LEVELS'(r * 263 % (2 ** LEVELS));
      if (done_count[r] == fault_offset && r == fault_run) begin
        p.key = last_key[r] - 1;
      end else begin
        p.key = last_key[r] + KEY_W'($urandom_range(2));
      end
      last_key[r] = p.key;
      pops.push_back(p);
      left[r]--;
      done_count[r]++;
      previous = r;
    end
    fault_pop_run = fault_run * 263 % (2 ** LEVELS);
    fault_pop_offset = fault_offset;
  endtask

  task automatic send_pops(input int gap);
    foreach (pops[i]) begin
      while ($urandom_range(
          99
      ) < gap) begin
        pop.valid <= 1'b0;
        @(posedge clk);
      end
      pop.valid <= 1'b1;
      pop.run   <= pops[i].run;
      pop.pos   <= 3'(i);
      pop.key   <= pops[i].key;
      @(posedge clk);
    end
    pop.valid <= 1'b0;
  endtask

  task automatic pop_job(input string name, input logic [7:0] opcode, input int runs,
                         input int per_run, input int fault_run, input int fault_offset,
                         input logic back_to_back, input int gap);
    int want;
    $display("job %s: %0d runs of %0d pops, fault in run %0d at offset %0d", name, runs, per_run,
             fault_run, fault_offset);
    clear_counts();
    lines.delete();
    make_pops(runs, per_run, fault_run, fault_offset, back_to_back);
    start_job(opcode);
    send_pops(gap);
    repeat (10) @(posedge clk);
    want = fault_run >= 0 && opcode != OP_RUNFORM ? 1 : 0;
    expect_equal("in_order events", n_in_order, want);
    expect_equal("fault reports", n_fault, want);
    if (want == 1) begin
      expect_equal("fault unit", first_err.unit, UNIT_INTEGRITY);
      expect_equal("fault code", first_err.code, ERR_IN_ORDER);
      expect_equal("fault run", first_err.run, fault_pop_run);
      expect_equal("fault offset", first_err.offset, fault_pop_offset);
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
    cols = '0;
    cols[0] = column(COL_UINT, 0, 2, 1'b0, 1'b0, 0, 0, 1'b0);
    cols[1] = column(COL_BYTES, 4, 3, 1'b1, 1'b1, 8, 0, 1'b1);
    num_cols = 3'd2;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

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

    $display("checking a run-formation tile boundary");
    line_job("tiles", ESZ_16, 2 * TILE, 15, 0, -1, 1'b1);

    $display("checking input order");
    pop_job("in_ok", OP_MERGE, 40, 50, -1, 0, 1'b0, 20);
    pop_job("in_fault", OP_MERGE, 40, 50, 17, 23, 1'b0, 0);
    pop_job("in_back_to_back", OP_MERGE, 3, 200, 1, 120, 1'b1, 0);
    pop_job("in_first_pop", OP_MERGE, 5, 20, 2, 1, 1'b1, 0);
    pop_job("in_runform", OP_RUNFORM, 8, 50, 3, 10, 1'b1, 0);

    $display("checking the table clears between jobs");
    pop_job("in_again", OP_MERGE, 40, 50, -1, 0, 1'b1, 0);

    if (errors == 0) begin
      $display("PASS tb_integrity");
    end else begin
      $display("FAIL tb_integrity: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
