// Staging buffer testbench

module tb_staging #(
    parameter int unsigned LEVELS = 8
);
  import ibs_pkg::*;
  import ibs_keynorm_ref_pkg::*;

  localparam int unsigned RUNS = 2 ** LEVELS;
  localparam int unsigned DEEP = DEEP_LEVELS_DEF;
  localparam int unsigned WATCHDOG = 3_000_000;
  localparam int unsigned SLOT_W = 132 + TAG_W;
  localparam int unsigned CW_W = SLOT_W + ibs_secded_pkg::chk_bits(SLOT_W);
  localparam int unsigned SUPPLY = 32;

  // Pool size from the sizing rule: tree FIFOs, four per cell pipeline and 64 at the output
  function automatic int unsigned bench_e();
    int unsigned total = 4 * LEVELS + 64;
    for (int unsigned k = 1; k < LEVELS; k++) total += (2 ** k) * (k <= DEEP ? 8 : 2);
    return total;
  endfunction

  function automatic int unsigned bench_lines();
    int unsigned lines = 64;
    while (lines < bench_e() + 4 * RUNS) lines *= 2;
    return lines;
  endfunction

  localparam int unsigned E_LINES = bench_e();
  localparam int unsigned LINES = bench_lines();
  localparam int unsigned LINE_W = $clog2(LINES);

  // One chunk as the read scheduler delivers it, with the line of every beat
  typedef struct {
    int unsigned run;
    int unsigned index;
    int unsigned first;
    int unsigned count;
    bit last;
    logic [AXI_DATA_W-1:0] words[4];
    bit has_line[4];
    int unsigned line[4];
    int unsigned last_lane[4];
  } chunk_t;

  typedef struct {
    bit valid;
    int unsigned run;
    int unsigned line;
    int unsigned pos;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_DATA_W-1:0] mask;
    bit expect_err;
    bit expect_corr;
    bit data_known;
  } pay_exp_t;

  typedef struct {
    bit check[4];
    logic [131:0] key[4];
    logic [TAG_W-1:0] tag[4];
  } key_exp_t;

  typedef struct {
    int unsigned run;
    int unsigned half;
    bit urgent;
  } refill_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic tree_end = 1'b0;
  evt_t evt;

  ibs_job_if job ();
  ibs_beat_if #(.RUN_W(LEVELS)) beat_bus ();
  ibs_chunk_if #(.RUN_W(LEVELS)) chunk_bus ();
  ibs_refill_if #(.RUN_W(LEVELS)) refill_bus ();
  ibs_alloc_if alloc ();
  ibs_keyslot_if #(
      .RUN_W(LEVELS),
      .KEY_W(132)
  ) keys ();
  ibs_payload_rd_if #(.RUN_W(LEVELS)) pay ();
  ibs_err_if err_bus ();
  ibs_seed_if #(
      .RUN_W(LEVELS),
      .KEY_W(132)
  ) seed ();

  // Run formation writes no keys here
  ibs_rf_if #(
      .RUN_W(LEVELS),
      .KEY_W(132)
  ) rf ();

  assign rf.wr_valid = 1'b0;
  assign rf.wr_run = '0;
  assign rf.wr_half = 1'b0;
  assign rf.wr_key = '0;
  assign rf.wr_tag = '0;
  assign rf.avail_valid = 1'b0;
  assign rf.avail_run = '0;
  assign rf.avail_first = '0;
  assign rf.avail_count = '0;
  assign rf.avail_last = 1'b0;
  assign rf.avail_eot = 1'b0;

  ibs_staging #(
      .LEVELS(LEVELS),
      .DEEP_LEVELS(DEEP)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .job     (job),
      .beat    (beat_bus),
      .chunk   (chunk_bus),
      .refill  (refill_bus),
      .alloc   (alloc),
      .keys    (keys),
      .rf      (rf),
      .pay     (pay),
      .seed    (seed),
      .tree_end(tree_end),
      .err     (err_bus),
      .evt     (evt)
  );

  // Decode key codewords as the leaf cell does
  logic [3:0][131:0] key_data;
  logic [3:0][TAG_W-1:0] key_tag;
  logic [3:0] key_corr;
  logic [3:0] key_uncorr;
  logic [3:0][CW_W-1:0] key_cw;
  assign key_cw = {keys.rd_cw_b1, keys.rd_cw_b0, keys.rd_cw_a1, keys.rd_cw_a0};

  for (genvar i = 0; i < 4; i++) begin : g_dec
    ibs_secded_dec #(
        .DATA_W(SLOT_W)
    ) u_dec (
        .cw           (key_cw[i]),
        .data         ({key_tag[i], key_data[i]}),
        .corrected    (key_corr[i]),
        .uncorrectable(key_uncorr[i])
    );
  end

  // Bench state
  int unsigned errors = 0;
  longint unsigned cycle = 0;
  logic [AXI_DATA_W-1:0] line_data[int];
  bit [3:0] line_bad[int];
  bit [3:0] line_soft[int];
  logic [131:0] key_model[RUNS][8];
  logic [TAG_W-1:0] tag_model[RUNS][8];
  int unsigned free_q[$];
  int unsigned list_addr[int];
  chunk_t chunk_queue[$];
  int unsigned avail_seen[RUNS][2];
  logic [2:0] avail_fields[RUNS][2][3];
  int unsigned avail_number[RUNS][2];
  logic [LEVELS+131:0] seeds_expected[$];
  logic [LEVELS+131:0] seeds_seen[$];
  bit seed_hold = 0;
  refill_t refills[$];
  int unsigned chunks_left[RUNS];
  int unsigned drops_sent = 0;
  pay_exp_t pay_pipe[$];
  key_exp_t key_pipe[$];
  key_exp_t key_next;
  bit pay_data_known = 1;
  int unsigned pay_corr_events = 0;
  int unsigned pay_uncorr_events = 0;
  int unsigned free_corr_events = 0;
  err_t errs_seen[$];
  int unsigned pay_checked = 0;
  int unsigned keys_checked = 0;
  int unsigned lines_checked = 0;
  int unsigned beats_taken = 0;
  int unsigned beat_stall_cycles = 0;
  bit refill_always_ready = 0;
  bit act_as_reader = 1;
  real beat_rate = 0.0;
  real read_rate = 0.0;

  col_t cols[4];
  int unsigned num_cols;
  logic [1:0] esz;

  always #5 clk = ~clk;

  function automatic void error(string what);
    $display("ERROR cycle %0d: %s", cycle, what);
    errors++;
  endfunction

  // Stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_staging: watchdog after %0d cycles", cycle);
      $fatal(1, "tb_staging hung");
    end
  end

  // Seed keys, taken when ready is high
  always @(negedge clk) begin
    seed.ready <= rst_n && !seed_hold && $urandom_range(9) < 6;
  end

  // Refill requests, taken when ready is high
  always @(negedge clk) begin
    refill_bus.ready <= rst_n && (refill_always_ready || $urandom_range(9) < 7);
  end

  // Note the list address of every returned line, sampled where it is stable
  always @(negedge clk) begin
    if (rst_n && dut.u_pool.u_list.we) begin
      list_addr[int'(dut.u_pool.ret_line_q)] = int'(dut.u_pool.u_list.waddr);
    end
  end

  function automatic int unsigned entry_bytes();
    return 16 << esz;
  endfunction

  function automatic int unsigned entries_per_word();
    return esz == ESZ_16 ? 4 : esz == ESZ_32 ? 2 : 1;
  endfunction

  function automatic int unsigned beats_per_chunk();
    return esz == ESZ_16 ? 1 : esz == ESZ_32 ? 2 : 4;
  endfunction

  function automatic int unsigned lines_per_chunk();
    return beats_per_chunk();
  endfunction

  // Quarters of a line that hold the entry at one position
  function automatic bit [3:0] entry_quarters(int unsigned pos);
    case (esz)
      ESZ_16:  return 4'b0001 << pos;
      ESZ_32:  return pos % 2 == 1 ? 4'b1100 : 4'b0011;
      default: return 4'b1111;
    endcase
  endfunction

  function automatic logic [AXI_DATA_W-1:0] entry_mask(int unsigned pos);
    logic [AXI_DATA_W-1:0] mask = '0;
    for (int unsigned b = 0; b < 8 * entry_bytes(); b++) mask[8*entry_bytes()*pos+b] = 1'b1;
    return mask;
  endfunction

  // Monitors
  always @(posedge clk) begin
    if (!rst_n) begin
      pay_pipe.delete();
      key_pipe.delete();
    end else begin
      pay_exp_t p;
      key_exp_t k;

      // Payload responses
      p = '{default: 0};
      p.valid = pay.req_valid;
      p.data_known = pay_data_known;
      if (pay.req_valid) begin
        bit [3:0] quarters;
        p.run = int'(pay.req_run);
        p.line = int'(pay.req_line);
        p.pos = int'(pay.req_pos);
        quarters = entry_quarters(p.pos);
        p.data = line_data.exists(p.line) ? line_data[p.line] : 'x;
        p.data_known = pay_data_known && line_data.exists(p.line);
        p.expect_err = line_bad.exists(p.line) && |(line_bad[p.line] & quarters);
        p.expect_corr = !p.expect_err && line_soft.exists(p.line) &&
            |(line_soft[p.line] & quarters);
        p.mask = line_bad.exists(p.line) ? entry_mask(p.pos) : '1;
        if (pay.req_free) begin
          free_q.push_back(p.line);
          line_data.delete(p.line);
        end
      end
      pay_pipe.push_back(p);
      if (pay_pipe.size() > PAYLOAD_RD_LAT) begin
        p = pay_pipe.pop_front();
        if (pay.rsp_valid !== p.valid) begin
          error($sformatf("rsp_valid %b, expected %b", pay.rsp_valid, p.valid));
        end else if (p.valid && p.data_known) begin
          pay_checked++;
          if (pay.rsp_err !== p.expect_err) begin
            error($sformatf("line %0d pos %0d rsp_err %b, expected %b", p.line, p.pos,
                            pay.rsp_err, p.expect_err));
          end else if (!p.expect_err && (pay.rsp_data & p.mask) !== (p.data & p.mask)) begin
            error($sformatf("line %0d pos %0d payload mismatch", p.line, p.pos));
          end
        end
      end

      // Key codewords
      k = key_next;
      if (!keys.rd_en) begin
        for (int unsigned i = 0; i < 4; i++) k.check[i] = 0;
      end
      key_pipe.push_back(k);
      if (key_pipe.size() > KEYSLOT_RD_LAT) begin
        k = key_pipe.pop_front();
        for (int unsigned i = 0; i < 4; i++) begin
          if (k.check[i]) begin
            keys_checked++;
            if (key_corr[i] || key_uncorr[i] || key_data[i] !== k.key[i]) begin
              error($sformatf("key read %0d: %h (corr %b uncorr %b), expected %h", i,
                              key_data[i], key_corr[i], key_uncorr[i], k.key[i]));
            end else if (key_tag[i] !== k.tag[i]) begin
              error($sformatf("key read %0d: tag %h, expected %h", i, key_tag[i], k.tag[i]));
            end
          end
        end
      end

      // Arrivals, refills and errors
      if (keys.avail_valid) begin
        avail_seen[keys.avail_run][keys.avail_first[2]]++;
        avail_fields[keys.avail_run][keys.avail_first[2]][0] = {1'b0, keys.avail_first[1:0]};
        avail_fields[keys.avail_run][keys.avail_first[2]][1] = keys.avail_count;
        avail_fields[keys.avail_run][keys.avail_first[2]][2] = {2'b0, keys.avail_last};
        avail_number[keys.avail_run][keys.avail_first[2]] = int'(keys.avail_chunk);
        if (keys.avail_eot) error("avail_eot set in a merge job");
      end
      if (refill_bus.valid && refill_bus.ready) begin
        refills.push_back('{int'(refill_bus.run), int'(refill_bus.half), refill_bus.urgent});
      end
      if (beat_bus.valid) begin
        if (beat_bus.ready) beats_taken++;
        else beat_stall_cycles++;
      end
      if (seed.valid) seeds_seen.push_back({seed.run, seed.key});
      if (evt.ecc_pay_corr) pay_corr_events++;
      if (evt.ecc_pay_uncorr) pay_uncorr_events++;
      if (evt.free_corr) free_corr_events++;
      if (err_bus.err.valid) errs_seen.push_back(err_bus.err);
    end
  end

  // Act as the read scheduler: drop a request for a run that has no chunk left
  refill_t drop_queue[$];

  always @(posedge clk) begin
    if (rst_n && refill_bus.valid && refill_bus.ready && act_as_reader) begin
      if (chunks_left[refill_bus.run] > 0) begin
        chunks_left[refill_bus.run]--;
      end else begin
        drop_queue.push_back('{int'(refill_bus.run), int'(refill_bus.half), refill_bus.urgent});
      end
    end
  end

  always @(negedge clk) begin
    refill_bus.drop_valid = 1'b0;
    if (drop_queue.size() != 0 && $urandom_range(1) == 0) begin
      refill_bus.drop_valid = 1'b1;
      refill_bus.drop_run = LEVELS'(drop_queue[0].run);
      drop_queue.pop_front();
      drops_sent++;
    end
  end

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
  // that is not the run's last. Halves alternate from 1.
  task automatic check_refills(int unsigned runs[$], int unsigned chunks[$], string phase);
    int unsigned expected[int];
    int unsigned seen[int];
    int unsigned total = 0;
    foreach (runs[i]) begin
      expected[runs[i]] = chunks[i] > 1 ? chunks[i] : 0;
      seen[runs[i]] = 0;
      total += expected[runs[i]];
    end
    foreach (refills[i]) begin
      refill_t r = refills[i];
      if (!seen.exists(r.run)) begin
        error($sformatf("%s: refill for run %0d, which has no chunk", phase, r.run));
        continue;
      end
      if (r.half != (seen[r.run] + 1) % 2) begin
        error($sformatf("%s: refill %0d of run %0d for half %0d", phase, seen[r.run], r.run,
                        r.half));
      end
      seen[r.run]++;
    end
    foreach (runs[i]) begin
      if (seen[runs[i]] != expected[runs[i]]) begin
        error($sformatf("%s: run %0d of %0d chunks had %0d refills, expected %0d", phase,
                        runs[i], chunks[i], seen[runs[i]], expected[runs[i]]));
      end
    end
    $display("%s: %0d refills, %0d dropped by the bench", phase, refills.size(), drops_sent);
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
    if (refills.size() != 2 || refills[1].half != 0) begin
      error("no refill for half 0 at its last pop");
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

  // Admission: with every run's second chunk raised, only as many as the pool allows go out
  task automatic admission_case();
    col_t c[4];
    int unsigned n;
    int unsigned order[$];
    int unsigned admitted[$];
    int unsigned waiting[$];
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
    foreach (order[i]) begin
      chunk_t ch;
      ch.run = order[i];
      ch.index = 0;
      ch.first = 0;
      ch.count = 4;
      ch.last = 0;
      chunk_queue.push_back(ch);
    end
    while (chunk_queue.size() != 0) @(negedge clk);
    repeat (600) @(negedge clk);
    settle();
    // First chunks take the engine ahead of admissions, so requests that waited a read latency
    // meanwhile moved to the older queues behind the newer ones. Only the count is fixed.
    if (refills.size() != expect_out) begin
      error($sformatf("%0d second chunks admitted, expected %0d", refills.size(), expect_out));
    end
    begin
      bit taken[int];
      foreach (refills[i]) begin
        if (taken.exists(refills[i].run) || refills[i].half != 1 || refills[i].urgent) begin
          error($sformatf("refill %0d: run %0d half %0d urgent %b, expected a new run, half 1",
                          i, refills[i].run, refills[i].half, refills[i].urgent));
        end
        taken[refills[i].run] = 1;
        admitted.push_back(refills[i].run);
      end
      foreach (order[i]) if (!taken.exists(order[i])) waiting.push_back(order[i]);
    end
    $display("A = %0d of %0d lines: %0d of %0d second chunks admitted", a_count + 4 * expect_out,
             LINES, expect_out, RUNS);
    if (waiting.size() < 2) begin
      error("the pool holds every second chunk, so nothing waits");
      return;
    end

    // A run that frees a half while holding two chunks gives back L, and its new request,
    // raised within the last read latency, goes ahead of the older ones
    x = admitted[0];
    mark = refills.size();
    for (int unsigned s = 0; s < 4; s++) pop_key(x, s);
    settle();
    if (refills.size() != mark + 1 || refills[mark].run != x || refills[mark].half != 0 ||
        refills[mark].urgent) begin
      error($sformatf("run %0d: freeing a half of two did not admit its own next chunk", x));
    end

    // A run holding one chunk that frees it is served at once and marked urgent
    y = waiting[waiting.size()-1];
    mark = refills.size();
    for (int unsigned s = 0; s < 4; s++) pop_key(y, s);
    settle();
    if (refills.size() != mark + 1 || refills[mark].run != y || refills[mark].half != 0 ||
        !refills[mark].urgent) begin
      error($sformatf("run %0d: a run holding no chunk was not served urgently", y));
    end

    // A dropped request gives back L, which admits the oldest waiting request
    w = waiting[0];
    mark = refills.size();
    @(negedge clk);
    drop_queue.push_back('{x, 0, 0});
    settle();
    if (refills.size() != mark + 1 || refills[mark].run != w || refills[mark].half != 1) begin
      error($sformatf("a drop did not admit run %0d, the oldest waiting", w));
    end

    // A pop that empties a line of a run whose next chunk has arrived gives that line back at
    // once: four such pops over two runs make room for the oldest waiting request
    if (admitted.size() < 3 || waiting.size() < 3) begin
      error("too few runs admitted or waiting for the credit check");
      return;
    end
    for (int unsigned k = 1; k < 3; k++) begin
      chunk_t ch;
      ch.run = admitted[k];
      ch.index = 1;
      ch.first = 0;
      ch.count = 4;
      ch.last = 0;
      chunk_queue.push_back(ch);
    end
    repeat (20) @(negedge clk);
    mark = refills.size();
    pop_key(admitted[1], 0);
    pop_key(admitted[1], 1);
    pop_key(admitted[2], 0);
    settle();
    if (refills.size() != mark) error("three credited lines admitted a chunk of four");
    pop_key(admitted[2], 1);
    settle();
    if (refills.size() != mark + 1 || refills[mark].run != waiting[1] ||
        refills[mark].half != 1) begin
      error($sformatf("four credited lines did not admit run %0d, the oldest waiting", waiting[1]));
    end
    $display("admission: %0d refills in all", refills.size());
  endtask

  // Flip bits through the payload bank array
  task automatic flip_payload(int unsigned line, int unsigned bit_index);
    int unsigned bank = line % 8;
    int unsigned addr = line / 8;
    case (bank)
      0: dut.u_pay.g_bank[0].u_ram.g_model.mem[addr][bit_index] ^= 1'b1;
      1: dut.u_pay.g_bank[1].u_ram.g_model.mem[addr][bit_index] ^= 1'b1;
      2: dut.u_pay.g_bank[2].u_ram.g_model.mem[addr][bit_index] ^= 1'b1;
      3: dut.u_pay.g_bank[3].u_ram.g_model.mem[addr][bit_index] ^= 1'b1;
      4: dut.u_pay.g_bank[4].u_ram.g_model.mem[addr][bit_index] ^= 1'b1;
      5: dut.u_pay.g_bank[5].u_ram.g_model.mem[addr][bit_index] ^= 1'b1;
      6: dut.u_pay.g_bank[6].u_ram.g_model.mem[addr][bit_index] ^= 1'b1;
      default: dut.u_pay.g_bank[7].u_ram.g_model.mem[addr][bit_index] ^= 1'b1;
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
    dut.u_pool.u_list.g_model.mem[list_addr[ret[1]]][0] ^= 1'b1;
    dut.u_pool.u_list.g_model.mem[list_addr[ret[4]]][1] ^= 1'b1;
    dut.u_pool.u_list.g_model.mem[list_addr[ret[4]]][LINE_W-1] ^= 1'b1;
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
    refill_always_ready = 1;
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
    refill_always_ready = 0;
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
      if (pay.rsp_valid || keys.avail_valid || refill_bus.valid || err_bus.err.valid) begin
        error("response after reset");
      end
      @(negedge clk);
    end
    wait_idle();
    pay_data_known = 1;
  endtask

  initial begin
    void'($urandom(32'h5374_6731));
    idle_bus();
    job.start = 0;
    job.stop = 0;
    job.flush = 0;
    job.cfg = '0;
    job.seed = '0;
    esz = ESZ_16;
    for (int unsigned i = 0; i < 4; i++) cols[i] = '0;
    num_cols = 1;
    refill_bus.ready = 0;
    $display("LEVELS %0d: E = %0d, pool of %0d lines", LEVELS, E_LINES, LINES);
    if (LINES != dut.LINES || E_LINES != dut.E_LINES) begin
      error($sformatf("staging sizes its pool at %0d lines with E = %0d", dut.LINES,
                      dut.E_LINES));
    end
    repeat (4) @(negedge clk);
    rst_n = 1;
    $display("waiting for the reset sweep");
    wait_idle();

    fork
      chunk_driver();
    join_none

    traffic(ESZ_16, 24, "16-byte traffic");
    traffic(ESZ_32, 24, "32-byte traffic");
    traffic(ESZ_64, 16, "64-byte traffic");
    release_case();
    lost_case();
    avail_boundary_case();
    admission_case();
    backpressure_case();
    pay_ecc_case(ESZ_16);
    pay_ecc_case(ESZ_32);
    pay_ecc_case(ESZ_64);
    free_list_case();
    seed_case(ESZ_16);
    seed_case(ESZ_32);
    seed_case(ESZ_64);
    rate_case();
    reset_case();
    traffic(ESZ_32, 20, "32-byte traffic after reset");

    $display("checked %0d payload reads, %0d key reads and %0d offered lines", pay_checked,
             keys_checked, lines_checked);
    $display("MEASURE staging_16b_rate %0.3f beats_per_cycle (target 1.0)", beat_rate);
    $display("MEASURE staging_16b_reads %0.3f reads_per_cycle (target 1.0)", read_rate);
    if (errors == 0) begin
      $display("PASS tb_staging");
    end else begin
      $display("FAIL tb_staging: %0d errors", errors);
      $fatal(1, "tb_staging failed");
    end
    $finish;
  end

endmodule
