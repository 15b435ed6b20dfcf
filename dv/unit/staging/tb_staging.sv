// Staging buffer testbench

module tb_staging #(
    parameter int unsigned LEVELS = 8
);
  import ibs_pkg::*;
  import ibs_keynorm_ref_pkg::*;

  localparam int unsigned RUNS = 2 ** LEVELS;
  localparam int unsigned WATCHDOG = 2_000_000;
  localparam int unsigned SLOT_W = 132 + ibs_pkg::TAG_W;
  localparam int unsigned CW_W = SLOT_W + ibs_secded_pkg::chk_bits(SLOT_W);

  // One chunk as the read scheduler delivers it
  typedef struct {
    int unsigned run;
    int unsigned half;
    int unsigned index;
    int unsigned first;
    int unsigned count;
    bit last;
    logic [AXI_DATA_W-1:0] words[4];
  } chunk_t;

  typedef struct {
    int unsigned run;
    int unsigned half;
    int unsigned beat;
    int unsigned chunk_id;
  } beat_t;

  typedef struct {
    bit valid;
    int unsigned run;
    int unsigned tag;
    logic [AXI_DATA_W-1:0] data;
    bit expect_err;
    bit expect_corr;
    bit data_known;
    int unsigned offset;
  } pay_exp_t;

  typedef struct {
    bit check[4];
    logic [131:0] key[4];
  } key_exp_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  evt_t evt;

  ibs_job_if job ();
  ibs_beat_if #(.RUN_W(LEVELS)) beat_bus ();
  ibs_chunk_if #(.RUN_W(LEVELS)) chunk_bus ();
  ibs_refill_if #(.RUN_W(LEVELS)) refill_bus ();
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

  // Run formation is not exercised here
  ibs_rf_if #(
      .RUN_W(LEVELS),
      .KEY_W(132)
  ) rf ();

  assign rf.wr_valid = 1'b0;
  assign rf.wr_run = '0;
  assign rf.wr_half = 1'b0;
  assign rf.wr_key = '0;
  assign rf.avail_valid = 1'b0;
  assign rf.avail_run = '0;
  assign rf.avail_first = '0;
  assign rf.avail_count = '0;
  assign rf.avail_last = 1'b0;
  assign rf.avail_eot = 1'b0;

  ibs_staging #(
      .LEVELS(LEVELS)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .job   (job),
      .beat  (beat_bus),
      .chunk (chunk_bus),
      .refill(refill_bus),
      .keys  (keys),
      .rf    (rf),
      .pay   (pay),
      .seed  (seed),
      .err   (err_bus),
      .evt   (evt)
  );

  // Key codeword decoders, as the leaf cell would use them
  logic [3:0][131:0] key_data;
  logic [3:0][ibs_pkg::TAG_W-1:0] key_tag;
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
  logic [AXI_DATA_W-1:0] pay_model[RUNS][2][4];
  logic [131:0] key_model[RUNS][8];
  chunk_t chunks[$];
  chunk_t chunk_queue[$];
  int unsigned avail_seen[RUNS][2];
  logic [2:0] avail_fields[RUNS][2][3];
  int unsigned avail_number[RUNS][2];
  int unsigned half_number[RUNS][2];
  logic [LEVELS+131:0] seeds_expected[$];
  logic [LEVELS+131:0] seeds_seen[$];
  bit seed_hold = 0;
  longint unsigned last_use[RUNS][2];
  int unsigned refill_seen[RUNS][2];
  bit refill_urgent[RUNS][2];
  longint unsigned refill_time[RUNS][2];
  int unsigned refill_total = 0;
  pay_exp_t pay_pipe[$];
  key_exp_t key_pipe[$];
  key_exp_t key_next;
  bit pay_next_err = 0;
  bit pay_next_corr = 0;
  bit pay_lane_only = 0;
  bit pay_data_known = 1;
  int unsigned corr_events = 0;
  int unsigned uncorr_events = 0;
  err_t last_err;
  int unsigned err_reports = 0;
  int unsigned pay_checked = 0;
  int unsigned keys_checked = 0;
  int unsigned beats_taken = 0;
  int unsigned beat_stall_cycles = 0;
  bit refill_always_ready = 0;
  real beat_rate = 0.0;
  real read_rate = 0.0;
  bit traffic_on = 0;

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

  // Monitors
  always @(posedge clk) begin
    if (!rst_n) begin
      pay_pipe.delete();
      key_pipe.delete();
    end else begin
      pay_exp_t p;
      key_exp_t k;

      // Payload responses
      p.valid = pay.req_valid;
      p.run = pay.req_run;
      p.tag = pay.req_tag;
      p.expect_err = pay_next_err;
      p.expect_corr = pay_next_corr;
      p.data_known = pay_data_known;
      if (pay.req_valid) begin
        p.data   = pay_model[pay.req_run][pay.req_tag[2]][word_of(pay.req_tag[1:0])];
        p.offset = 4 * half_number[pay.req_run][pay.req_tag[2]] + int'(pay.req_tag[1:0]);
      end
      pay_pipe.push_back(p);
      if (pay_pipe.size() > PAYLOAD_RD_LAT) begin
        p = pay_pipe.pop_front();
        if (pay.rsp_valid !== p.valid) begin
          error($sformatf("rsp_valid %b, expected %b", pay.rsp_valid, p.valid));
        end else if (p.valid && p.data_known) begin
          pay_checked++;
          if (pay.rsp_err !== p.expect_err) begin
            error($sformatf(
                  "run %0d tag %0d rsp_err %b, expected %b", p.run, p.tag, pay.rsp_err, p.expect_err
                  ));
          end
          if (!p.expect_err && pay_lane_only) begin
            logic [AXI_DATA_W-1:0] lane;
            int unsigned bytes;
            bytes = 16 << esz;
            lane  = '0;
            for (int unsigned b = 0; b < 8 * bytes; b++) begin
              lane[8*bytes*(p.tag%entries_per_word())+b] = 1'b1;
            end
            if ((pay.rsp_data & lane) !== (p.data & lane)) begin
              error($sformatf("run %0d tag %0d entry mismatch", p.run, p.tag));
            end
          end else if (!p.expect_err && pay.rsp_data !== p.data) begin
            error($sformatf("run %0d tag %0d payload mismatch", p.run, p.tag));
          end
          if (pay.rsp_offset !== RUN_LEN_W'(p.offset)) begin
            error($sformatf(
                  "run %0d tag %0d offset %0d, expected %0d", p.run, p.tag, pay.rsp_offset, p.offset
                  ));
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
              error($sformatf(
                    "key read %0d: %h (corr %b uncorr %b), expected %h",
                    i,
                    key_data[i],
                    key_corr[i],
                    key_uncorr[i],
                    k.key[i]
                    ));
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
        refill_seen[refill_bus.run][refill_bus.half]++;
        refill_urgent[refill_bus.run][refill_bus.half] = refill_bus.urgent;
        refill_time[refill_bus.run][refill_bus.half]   = cycle;
        refill_total++;
      end
      if (beat_bus.valid) begin
        if (beat_bus.ready) beats_taken++;
        else beat_stall_cycles++;
      end
      if (seed.valid) seeds_seen.push_back({seed.run, seed.key});
      if (evt.ecc_pay_corr) corr_events++;
      if (evt.ecc_pay_uncorr) uncorr_events++;
      if (err_bus.err.valid) begin
        err_reports++;
        last_err = err_bus.err;
      end
    end
  end

  function automatic int unsigned word_of(logic [1:0] slot);
    return esz == ESZ_16 ? 0 : esz == ESZ_32 ? int'(slot[1]) : int'(slot);
  endfunction

  function automatic int unsigned entries_per_word();
    return esz == ESZ_16 ? 4 : esz == ESZ_32 ? 2 : 1;
  endfunction

  function automatic int unsigned beats_per_chunk();
    return esz == ESZ_16 ? 1 : esz == ESZ_32 ? 2 : 4;
  endfunction

  // Clear the bench view of every run
  task automatic clear_model();
    for (int unsigned r = 0; r < RUNS; r++) begin
      for (int unsigned h = 0; h < 2; h++) begin
        avail_seen[r][h] = 0;
        refill_seen[r][h] = 0;
        last_use[r][h] = 0;
        half_number[r][h] = 0;
      end
    end
    seeds_expected.delete();
    seeds_seen.delete();
    refill_total = 0;
  endtask

  task automatic idle_bus();
    beat_bus.valid = 0;
    beat_bus.seed = 0;
    beat_bus.seed_slot = 0;
    beat_bus.seed_only = 0;
    chunk_bus.valid = 0;
    keys.rd_en = 0;
    keys.pop_valid = 0;
    pay.req_valid = 0;
    for (int unsigned i = 0; i < 4; i++) key_next.check[i] = 0;
  endtask

  // Apply a job configuration and run the end-of-job flush
  task automatic new_job(logic [1:0] size, int unsigned n, col_t c[4]);
    @(negedge clk);
    esz = size;
    num_cols = n;
    cols = c;
    job.cfg = '0;
    job.cfg.opcode = OP_MERGE;
    job.cfg.esz = size;
    job.cfg.num_cols = 3'(n);
    for (int unsigned i = 0; i < 4; i++) job.cfg.cols[i] = c[i];
    job.flush = 1;
    @(negedge clk);
    job.flush = 0;
    wait_idle();
    clear_model();
    @(negedge clk);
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
    c[0] = make_col(
        $urandom_range(
            entry - 8
        ),
        COL_F64,
        8,
        1'($urandom),
        1,
        1'($urandom),
        $urandom_range(
            entry - 1
        ),
        $urandom_range(
            7)
    );
    c[1] = make_col($urandom_range(entry - 4), COL_SINT, 4, 1'($urandom));
    c[2] = make_col($urandom_range(entry - 2), COL_BYTES, 2);
    return 3;
  endfunction

  // Build a chunk with random data and record what staging must hold
  function automatic chunk_t make_chunk(int unsigned run, int unsigned index, int unsigned first,
                                        int unsigned count, bit last);
    chunk_t c;
    c.run   = run;
    c.index = index;
    c.half  = index % 2;
    c.first = first;
    c.count = count;
    c.last  = last;
    for (int unsigned b = 0; b < 4; b++) begin
      for (int unsigned i = 0; i < 16; i++) c.words[b][32*i+:32] = $urandom;
    end
    return c;
  endfunction

  // Record a chunk's payload and keys in the model once its beats are sent
  task automatic model_chunk(chunk_t c);
    half_number[c.run][c.half] = c.index;
    for (int unsigned b = 0; b < beats_per_chunk(); b++) begin
      pay_model[c.run][c.half][b] = c.words[b];
      for (int unsigned l = 0; l < entries_per_word(); l++) begin
        entry_t e;
        int unsigned slot;
        slot = b * entries_per_word() + l;
        for (int unsigned i = 0; i < 64; i++) begin
          e[i] = c.words[b][8*(((16<<esz)*l+i)%64)+:8];
        end
        key_model[c.run][4*c.half+slot] = normalize(e, cols, num_cols);
      end
    end
  endtask

  // Send the beats of several chunks, interleaved and in random beat order, then their events
  task automatic load(chunk_t list[$], bit together = 0);
    beat_t pending[$];
    int unsigned left[$];
    chunk_t held[$];
    foreach (list[i]) begin
      int unsigned order[$];
      model_chunk(list[i]);
      left.push_back(beats_per_chunk());
      for (int unsigned b = 0; b < beats_per_chunk(); b++) order.push_back(b);
      order.shuffle();
      foreach (order[b]) pending.push_back('{list[i].run, list[i].half, order[b], i});
    end

    while (pending.size() != 0) begin
      int unsigned pick;
      beat_t bt;
      // Interleave bursts but keep each burst's own beat order
      pick = $urandom_range(pending.size() - 1);
      for (int unsigned j = 0; j < pick; j++) begin
        if (pending[j].chunk_id == pending[pick].chunk_id) begin
          pick = j;
          break;
        end
      end
      bt = pending[pick];
      pending.delete(pick);

      @(negedge clk);
      beat_bus.valid = 1;
      beat_bus.run   = LEVELS'(bt.run);
      beat_bus.half  = 1'(bt.half);
      beat_bus.beat  = 2'(bt.beat);
      beat_bus.data  = list[bt.chunk_id].words[bt.beat];
      @(posedge clk);
      while (!beat_bus.ready) @(posedge clk);
      @(negedge clk);
      beat_bus.valid = 0;

      left[bt.chunk_id]--;
      if (left[bt.chunk_id] == 0) begin
        if (together) held.push_back(list[bt.chunk_id]);
        else chunk_queue.push_back(list[bt.chunk_id]);
      end
      if ($urandom_range(3) == 0) @(negedge clk);
    end

    // Events sent together leave the chunk driver in back-to-back cycles
    foreach (held[i]) chunk_queue.push_back(held[i]);
  endtask

  // Chunk events, one per cycle at most
  task automatic chunk_driver();
    forever begin
      @(negedge clk);
      chunk_bus.valid = 0;
      if (chunk_queue.size() != 0) begin
        chunk_t c;
        c = chunk_queue.pop_front();
        chunk_bus.valid = 1;
        chunk_bus.run = LEVELS'(c.run);
        chunk_bus.half = 1'(c.half);
        chunk_bus.first = 2'(c.first);
        chunk_bus.count = 3'(c.count);
        chunk_bus.last = c.last;
        chunk_bus.number = (RUN_LEN_W - 2)'(c.index);
      end
    end
  endtask

  // Read two positions of one run as the leaf cell does, checking known keys
  task automatic read_keys(int unsigned run, int unsigned p0, int unsigned p1, bit check1);
    @(negedge clk);
    keys.rd_en   = 1;
    keys.rd_chan = (LEVELS - 1)'(run / 2);
    for (int unsigned i = 0; i < 4; i++) key_next.check[i] = 0;
    keys.rd_pos_a0 = 3'($urandom);
    keys.rd_pos_a1 = 3'($urandom);
    keys.rd_pos_b0 = 3'($urandom);
    keys.rd_pos_b1 = 3'($urandom);
    if (run % 2 == 0) begin
      keys.rd_pos_a0 = 3'(p0);
      keys.rd_pos_a1 = 3'(p1);
      key_next.check[0] = 1;
      key_next.check[1] = check1;
      key_next.key[0] = key_model[run][p0];
      key_next.key[1] = key_model[run][p1];
    end else begin
      keys.rd_pos_b0 = 3'(p0);
      keys.rd_pos_b1 = 3'(p1);
      key_next.check[2] = 1;
      key_next.check[3] = check1;
      key_next.key[2] = key_model[run][p0];
      key_next.key[3] = key_model[run][p1];
    end
    @(negedge clk);
    keys.rd_en = 0;
    for (int unsigned i = 0; i < 4; i++) key_next.check[i] = 0;
  endtask

  task automatic pop_key(int unsigned run, int unsigned pos);
    @(negedge clk);
    keys.pop_valid = 1;
    keys.pop_run = LEVELS'(run);
    keys.pop_pos = 3'(pos);
    last_use[run][pos/4] = cycle;
    @(negedge clk);
    keys.pop_valid = 0;
  endtask

  task automatic read_payload(int unsigned run, int unsigned half, int unsigned slot);
    @(negedge clk);
    pay.req_valid = 1;
    pay.req_run = LEVELS'(run);
    pay.req_tag = {2'b00, 1'(half), 2'(slot)};
    last_use[run][half] = cycle;
    @(negedge clk);
    pay.req_valid = 0;
  endtask

  // Wait for a chunk's keys, read and pop them, then read its payload in order
  task automatic consume(chunk_t c, bit payload = 1);
    int unsigned n = 0;
    while (avail_seen[c.run][c.half] <= c.index / 2) begin
      @(negedge clk);
      if (++n > 10_000) begin
        error($sformatf("no avail for run %0d chunk %0d", c.run, c.index));
        return;
      end
    end
    if (avail_fields[c.run][c.half][0] != 3'(c.first) ||
        avail_fields[c.run][c.half][1] != 3'(c.count) ||
        avail_fields[c.run][c.half][2] != 3'(c.last) ||
        avail_number[c.run][c.half] != c.index) begin
      error($sformatf("avail fields of run %0d chunk %0d", c.run, c.index));
    end
    for (int unsigned s = c.first; s < c.first + c.count; s++) begin
      int unsigned pos;
      pos = 4 * c.half + s;
      read_keys(c.run, pos, 4 * c.half + (s + 1) % 4, s + 1 < c.first + c.count);
      pop_key(c.run, pos);
    end
    if (!payload) return;
    repeat ($urandom_range(3, 8)) @(negedge clk);

    // Read the chunk's entries in back-to-back cycles
    for (int unsigned s = c.first; s < c.first + c.count; s++) begin
      @(negedge clk);
      pay.req_valid = 1;
      pay.req_run = LEVELS'(c.run);
      pay.req_tag = {2'b00, 1'(c.half), 2'(s)};
      last_use[c.run][c.half] = cycle;
    end
    @(negedge clk);
    pay.req_valid = 0;
  endtask

  // Refills seen must match the consumed halves that have more chunks
  task automatic check_refills(chunk_t done[$], string phase);
    int unsigned expected = 0;
    repeat (40) @(negedge clk);
    foreach (done[i]) begin
      chunk_t c;
      c = done[i];
      if (c.last) begin
        if (refill_seen[c.run][c.half] != 0) begin
          error($sformatf("%s: refill for the last chunk of run %0d", phase, c.run));
        end
      end else begin
        expected++;
        if (refill_seen[c.run][c.half] != 1) begin
          error($sformatf(
                "%s: run %0d half %0d refilled %0d times",
                phase,
                c.run,
                c.half,
                refill_seen[c.run][c.half]
                ));
        end else if (refill_time[c.run][c.half] <= last_use[c.run][c.half]) begin
          error($sformatf("%s: run %0d half %0d refill before its last use", phase, c.run, c.half));
        end
      end
      refill_seen[c.run][c.half] = 0;
    end
    if (refill_total != expected) begin
      error($sformatf("%s: %0d refills, expected %0d", phase, refill_total, expected));
    end
    refill_total = 0;
  endtask

  // Random runs and chunks, loading one chunk while the previous one is consumed
  task automatic traffic(logic [1:0] size, int unsigned nruns, string phase);
    col_t c[4];
    int unsigned n;
    int unsigned runs[$];
    int unsigned lengths[$];
    int unsigned firsts[$];
    int unsigned max_chunks = 0;
    chunk_t previous[$];

    n = pick_cols(size, c);
    new_job(size, n, c);
    $display("%s: %0d-byte entries, %0d runs", phase, 16 << size, nruns);

    for (int unsigned r = 0; r < RUNS; r++) runs.push_back(r);
    runs.shuffle();
    runs = runs[0:nruns-1];
    foreach (runs[i]) begin
      int unsigned first;
      int unsigned entries;
      first   = i % 3 == 0 ? $urandom_range(3) : 0;
      entries = i == 0 ? 0 : $urandom_range(1, 18);
      firsts.push_back(first);
      lengths.push_back(entries);
      if ((first + entries + 3) / 4 > max_chunks) max_chunks = (first + entries + 3) / 4;
    end

    for (int unsigned k = 0; k <= max_chunks; k++) begin
      chunk_t current[$];
      foreach (runs[i]) begin
        int unsigned total;
        int unsigned chunk_first;
        int unsigned chunk_end;
        total = firsts[i] + lengths[i];
        // An empty run still sends one chunk event with count 0
        if (k == 0 || 4 * k < total) begin
          chunk_first = k == 0 ? firsts[i] : 0;
          chunk_end   = 4 * k + 4 < total ? 4 : total - 4 * k;
          if (lengths[i] == 0) chunk_end = chunk_first;
          current.push_back(make_chunk(
                            runs[i], k, chunk_first, chunk_end - chunk_first, 4 * k + 4 >= total));
        end
      end
      fork
        load(current);
        begin
          foreach (previous[i]) consume(previous[i]);
        end
      join
      if (k > 0) check_refills(previous, $sformatf("%s round %0d", phase, k));
      previous = current;
    end
  endtask

  // Urgent is set only when the run has no unpopped key left
  task automatic urgent_case();
    col_t c[4];
    int unsigned n;
    chunk_t c0;
    chunk_t c1;
    chunk_t list[$];

    $display("urgent flag");
    n = pick_cols(ESZ_32, c);
    new_job(ESZ_32, n, c);
    c0   = make_chunk(9, 0, 0, 4, 0);
    c1   = make_chunk(9, 1, 0, 4, 0);
    list = '{c0, c1};
    load(list);
    consume(c0);
    repeat (20) @(negedge clk);
    if (refill_seen[9][0] != 1 || refill_urgent[9][0] != 0) begin
      error("refill with the next chunk visible must not be urgent");
    end
    consume(c1);
    repeat (20) @(negedge clk);
    if (refill_seen[9][1] != 1 || refill_urgent[9][1] != 1) begin
      error("refill with every key popped must be urgent");
    end
  endtask

  // Last pop against last payload read, from three cycles before to three after, and a half
  // whose payload is read before any of its keys is popped
  task automatic tight_case();
    col_t c[4];
    int unsigned n;
    chunk_t list[$];

    $display("last pop against last payload read");
    n = pick_cols(ESZ_16, c);
    new_job(ESZ_16, n, c);
    for (int d = -3; d <= 4; d++) list.push_back(make_chunk(100 + 2 * (d + 3), 0, 0, 4, 0));
    load(list, 1);
    foreach (list[i]) begin
      while (avail_seen[list[i].run][0] == 0) @(negedge clk);
    end

    foreach (list[i]) begin
      int d;
      int unsigned run;
      run = list[i].run;
      d   = i - 3;
      if (d == 4) begin
        for (int unsigned s = 0; s < 4; s++) read_payload(run, 0, s);
        repeat (6) @(negedge clk);
        for (int unsigned s = 0; s < 4; s++) pop_key(run, s);
      end else begin
        for (int unsigned s = 0; s < 3; s++) begin
          @(negedge clk);
          keys.pop_valid = 1;
          keys.pop_run   = LEVELS'(run);
          keys.pop_pos   = 3'(s);
        end
        @(negedge clk);
        keys.pop_valid = 0;
        for (int unsigned s = 0; s < 3; s++) read_payload(run, 0, s);

        // Pop slot 3 d cycles after its payload read
        for (int t = (d < 0 ? d : 0); t <= (d > 0 ? d : 0); t++) begin
          @(negedge clk);
          keys.pop_valid = t == d;
          keys.pop_run = LEVELS'(run);
          keys.pop_pos = 3'd3;
          pay.req_valid = t == 0;
          pay.req_run = LEVELS'(run);
          pay.req_tag = 4'd3;
        end
        @(negedge clk);
        keys.pop_valid = 0;
        pay.req_valid = 0;
        last_use[run][0] = cycle;
      end
      repeat (4) @(negedge clk);
    end
    check_refills(list, "last pop against last read");
  endtask

  // Beat and chunk event in one cycle, key read in the cycle its avail arrives
  task automatic avail_boundary_case();
    col_t c[4];
    int unsigned n;
    chunk_t ch;

    $display("key read in the avail cycle");
    n = pick_cols(ESZ_16, c);
    new_job(ESZ_16, n, c);
    ch = make_chunk(120, 0, 0, 4, 0);
    model_chunk(ch);
    @(posedge clk);
    chunk_queue.push_back(ch);
    @(negedge clk);
    beat_bus.valid = 1;
    beat_bus.run   = LEVELS'(ch.run);
    beat_bus.half  = 0;
    beat_bus.beat  = 0;
    beat_bus.data  = ch.words[0];
    #1;
    if (!beat_bus.ready || !chunk_bus.valid) error("beat and chunk event not in one cycle");
    @(negedge clk);
    beat_bus.valid = 0;
    repeat (KEYNORM_LAT) @(negedge clk);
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
    @(negedge clk);
    keys.rd_en = 0;
    for (int unsigned i = 0; i < 4; i++) key_next.check[i] = 0;
    repeat (4) @(negedge clk);
  endtask

  // A full bank queue withdraws ready, and queued words are read back correctly
  task automatic backpressure_case();
    col_t c[4];
    int unsigned n;
    int unsigned victim;
    int unsigned stalled;
    int unsigned taken_before;
    logic [AXI_DATA_W-1:0] words[5];

    $display("bank queue backpressure");
    n = pick_cols(ESZ_16, c);
    new_job(ESZ_16, n, c);

    // Write the run that the reads will hammer
    victim   = 5;
    words[0] = {16{$urandom}};
    @(negedge clk);
    beat_bus.valid = 1;
    beat_bus.run = LEVELS'(victim);
    beat_bus.half = 0;
    beat_bus.beat = 0;
    beat_bus.data = words[0];
    pay_model[victim][0][0] = words[0];
    @(negedge clk);
    beat_bus.valid = 0;
    repeat (4) @(negedge clk);

    // Read bank 5 every cycle while beats for the same bank arrive
    fork
      begin
        for (int unsigned i = 0; i < 60; i++) begin
          @(negedge clk);
          pay.req_valid = 1;
          pay.req_run   = LEVELS'(victim);
          pay.req_tag   = 4'(i % 4);
          // End on the queued words, which the busy bank has not yet written
          if (i >= 56) pay.req_run = LEVELS'(victim + 8 * (i - 55));
        end
        @(negedge clk);
        pay.req_valid = 0;
      end
      begin
        stalled = 0;
        taken_before = beats_taken;
        repeat (3) @(negedge clk);
        for (int unsigned i = 0; i < 5; i++) begin
          int unsigned run;
          run = victim + 8 * (i + 1);
          words[i] = {16{$urandom}};
          pay_model[run][0][0] = words[i];
          beat_bus.valid = 1;
          beat_bus.run = LEVELS'(run);
          beat_bus.half = 0;
          beat_bus.beat = 0;
          beat_bus.data = words[i];
          @(posedge clk);
          while (!beat_bus.ready) begin
            stalled++;
            @(posedge clk);
          end
          @(negedge clk);
          beat_bus.valid = 0;
        end
      end
    join
    if (stalled < 40)
      error($sformatf("fifth beat to a busy bank stalled only %0d cycles", stalled));
    if (beats_taken - taken_before != 5) error("beats lost under backpressure");
    $display("fifth beat held for %0d cycles", stalled);

    // Read every word back, straight from the write queue where it is still there
    for (int unsigned i = 0; i < 5; i++) read_payload(victim + 8 * (i + 1), 0, 0);
    repeat (8) @(negedge clk);
  endtask

  // Flip payload bits through the bank array
  task automatic flip(int unsigned bank, int unsigned addr, int unsigned bit_index);
    // The RAM wrapper has no error port, so errors are planted through a hierarchical reference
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

  // Single flips are corrected and counted, double flips are reported with run and offset
  task automatic ecc_case();
    col_t c[4];
    int unsigned n;
    int unsigned run;
    int unsigned bank;
    int unsigned addr;
    chunk_t ch[3];
    chunk_t list[$];

    $display("payload ECC");
    n = pick_cols(ESZ_64, c);
    new_job(ESZ_64, n, c);
    run = 46;
    for (int unsigned k = 0; k < 3; k++) ch[k] = make_chunk(run, k, 0, 4, k == 2);
    list = '{ch[0], ch[1]};
    load(list, 1);
    consume(ch[0]);
    consume(ch[1]);
    list = '{ch[2]};
    load(list);
    consume(ch[2], 0);
    repeat (20) @(negedge clk);
    if (!dut.u_pay.wr_idle) error("payload writes still queued");

    // Word 1 of half 0 holds slot 1 of chunk 2
    addr = ((run >> 3) << 3) | ((run % 4) << 1);
    bank = ((run >> 2) % 2) * 4 + (1 + run) % 4;
    flip(bank, addr, 3);
    pay_next_corr = 1;
    read_payload(run, 0, 0);
    read_payload(run, 0, 1);
    pay_next_corr = 0;

    // Two flips in quarter 3 of word 2
    bank = ((run >> 2) % 2) * 4 + (2 + run) % 4;
    flip(bank, addr, 3 * 137 + 10);
    flip(bank, addr, 3 * 137 + 100);
    @(negedge clk);
    pay.req_valid = 1;
    pay.req_run   = LEVELS'(run);
    pay.req_tag   = 4'd2;
    pay_next_err  = 1;
    @(negedge clk);
    pay.req_valid = 0;
    pay_next_err  = 0;
    read_payload(run, 0, 3);
    repeat (10) @(negedge clk);

    if (corr_events != 1) error($sformatf("%0d corrected-word events, expected 1", corr_events));
    if (uncorr_events != 1) error($sformatf("%0d uncorrectable events, expected 1", uncorr_events));
    if (err_reports != 1) begin
      error($sformatf("%0d error reports, expected 1", err_reports));
    end else if (last_err.unit != UNIT_STAGING || last_err.code != ERR_PAY_ECC ||
                 last_err.run != run || last_err.offset != 2 * 4 + 2) begin
      error($sformatf(
            "error report unit %0d code %h run %0d offset %0d",
            last_err.unit,
            last_err.code,
            last_err.run,
            last_err.offset
            ));
    end
  endtask

  // Normalized key of one slot of a chunk
  function automatic logic [131:0] slot_key(chunk_t c, int unsigned slot);
    entry_t e;
    int unsigned b;
    int unsigned l;
    b = slot / entries_per_word();
    l = slot % entries_per_word();
    for (int unsigned i = 0; i < 64; i++) e[i] = c.words[b][8*(((16<<esz)*l+i)%64)+:8];
    return normalize(e, cols, num_cols);
  endfunction

  // Send one chunk's beats in order, marking the beat that carries the seed slot
  task automatic send_seeded(chunk_t c, int seed_slot, bit seed_only);
    for (int unsigned b = 0; b < beats_per_chunk(); b++) begin
      bit carries;
      carries = seed_slot >= 0 && b == seed_slot / entries_per_word();
      @(negedge clk);
      beat_bus.valid = 1;
      beat_bus.run = LEVELS'(c.run);
      beat_bus.half = 1'(c.half);
      beat_bus.beat = 2'(b);
      beat_bus.data = c.words[b];
      beat_bus.seed = carries;
      beat_bus.seed_slot = 2'(seed_slot);
      beat_bus.seed_only = seed_only;
      @(posedge clk);
      while (!beat_bus.ready) @(posedge clk);
      if (carries) seeds_expected.push_back({LEVELS'(c.run), slot_key(c, seed_slot)});
      @(negedge clk);
      beat_bus.valid = 0;
      beat_bus.seed = 0;
      beat_bus.seed_only = 0;
    end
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

    // Seed in the slot before the run's first entry
    for (int unsigned r = 0; r < 12; r++) begin
      chunk_t ch;
      int unsigned first;
      first = 1 + $urandom_range(2);
      ch = make_chunk(3 * r + 1, 2 + $urandom_range(40), first, 4 - first, r % 3 == 0);
      avail_seen[ch.run][ch.half] = ch.index / 2;
      model_chunk(ch);
      send_seeded(ch, first - 1, 0);
      chunk_queue.push_back(ch);
      resumed.push_back(ch);
    end
    foreach (resumed[i]) consume(resumed[i]);

    // Seed-only bursts write neither payload nor keys over the chunk already in the half
    for (int unsigned r = 0; r < 6; r++) begin
      chunk_t ch;
      chunk_t seed_burst;
      ch = make_chunk(3 * r + 2, 2 * $urandom_range(20), 0, 4, 0);
      avail_seen[ch.run][ch.half] = ch.index / 2;
      model_chunk(ch);
      send_seeded(ch, -1, 0);
      seed_burst = make_chunk(ch.run, ch.index, 0, 4, 0);
      send_seeded(seed_burst, 3, 1);
      chunk_queue.push_back(ch);
      held.push_back(ch);
    end
    foreach (held[i]) consume(held[i]);

    // A seed beat waits while the checker cannot take its key
    seed_hold = 1;
    @(negedge clk);
    begin
      chunk_t ch;
      ch = make_chunk(200 % RUNS, 5, 3, 1, 1);
      avail_seen[ch.run][ch.half] = ch.index / 2;
      model_chunk(ch);
      fork
        send_seeded(ch, 2, 0);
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
    if (stalled < 10)
      error($sformatf("seed beat stalled %0d of 20 cycles with ready low", stalled));
    repeat (KEYNORM_LAT + 4) @(negedge clk);

    if (seeds_seen.size() != seeds_expected.size()) begin
      error($sformatf("%0d seeds seen, expected %0d", seeds_seen.size(), seeds_expected.size()));
    end else begin
      foreach (seeds_seen[i]) begin
        if (seeds_seen[i] !== seeds_expected[i]) begin
          error($sformatf(
                "seed %0d is run %0d key %h, expected run %0d key %h",
                i,
                seeds_seen[i][LEVELS+131:132],
                seeds_seen[i][131:0],
                seeds_expected[i][LEVELS+131:132],
                seeds_expected[i][131:0]
                ));
        end
      end
    end
    $display("checked %0d seeds", seeds_seen.size());
  endtask

  // A fault in one entry's quarters names that entry only, for 16- and 32-byte entries
  task automatic ecc_lane_case(logic [1:0] size);
    col_t c[4];
    int unsigned n;
    int unsigned run;
    int unsigned target;
    int unsigned word;
    int unsigned quarter;
    int unsigned bank;
    int unsigned addr;
    int unsigned corr_before;
    int unsigned uncorr_before;
    int unsigned reports_before;
    chunk_t ch;
    chunk_t list[$];

    $display("payload ECC per entry, %0d-byte entries", 16 << size);
    n = pick_cols(size, c);
    new_job(size, n, c);
    run = 77;
    target = size == ESZ_16 ? 3 : 1;
    ch = make_chunk(run, 3, 0, 4, 1);
    avail_seen[run][1] = 1;
    list = '{ch};
    load(list);
    consume(ch, 0);
    repeat (20) @(negedge clk);

    // Double flip in the target entry's first quarter, single flip in slot 0's quarter
    word = word_of(2'(target));
    quarter = size == ESZ_16 ? target : 2;
    addr = ((run >> 3) << 3) | ((run % 4) << 1) | 1;
    bank = ((run >> 2) % 2) * 4 + (word + run) % 4;
    flip(bank, addr, 137 * quarter + 5);
    flip(bank, addr, 137 * quarter + 90);
    flip(bank, addr, 7);
    corr_before = corr_events;
    uncorr_before = uncorr_events;
    reports_before = err_reports;

    // Other entries of the word hold the damaged quarter, so only the entry's own bytes are compared
    pay_lane_only = 1;
    for (int unsigned slot = 0; slot < 4; slot++) begin
      pay_next_err = slot == target;
      read_payload(run, 1, slot);
    end
    pay_next_err = 0;
    repeat (10) @(negedge clk);
    pay_lane_only = 0;

    if (corr_events - corr_before != 1) begin
      error($sformatf("%0d corrected-word events, expected 1", corr_events - corr_before));
    end
    if (uncorr_events - uncorr_before != 1) begin
      error($sformatf("%0d uncorrectable events, expected 1", uncorr_events - uncorr_before));
    end
    if (err_reports - reports_before != 1) begin
      error($sformatf("%0d error reports, expected 1", err_reports - reports_before));
    end else if (last_err.run != run || last_err.offset != 3 * 4 + target) begin
      error($sformatf(
            "error report run %0d offset %0d, expected run %0d offset %0d",
            last_err.run,
            last_err.offset,
            run,
            3 * 4 + target
            ));
    end
  endtask

  // One beat in and one payload read out in every cycle with 16-byte entries
  task automatic rate_case();
    col_t c[4];
    int unsigned n;
    int unsigned order[$];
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
    for (int unsigned r = 0; r < RUNS; r++) begin
      first_chunks.push_back(make_chunk(r, 0, 0, 4, 0));
      second.push_back(make_chunk(r, 1, 0, 4, 1));
    end
    load(first_chunks);
    foreach (first_chunks[i]) consume(first_chunks[i], 0);
    repeat (10) @(negedge clk);

    // Beats of every second chunk against reads of every first-chunk entry
    foreach (second[i]) model_chunk(second[i]);
    for (int unsigned r = 0; r < RUNS; r++) order.push_back(r);
    order.shuffle();
    stalls_before = beat_stall_cycles;
    taken_before = beats_taken;
    reads = 0;
    start = cycle;
    fork
      begin
        foreach (order[i]) begin
          @(negedge clk);
          beat_bus.valid = 1;
          beat_bus.run   = LEVELS'(order[i]);
          beat_bus.half  = 1;
          beat_bus.beat  = 0;
          beat_bus.data  = second[order[i]].words[0];
          @(posedge clk);
          while (!beat_bus.ready) @(posedge clk);
          chunk_queue.push_back(second[order[i]]);
        end
        @(negedge clk);
        beat_bus.valid = 0;
      end
      begin
        int unsigned read_order[$];
        for (int unsigned e = 0; e < RUNS; e++) read_order.push_back(e);
        read_order.shuffle();
        foreach (read_order[i]) begin
          @(negedge clk);
          pay.req_valid = 1;
          pay.req_run = LEVELS'(read_order[i]);
          pay.req_tag = 4'(i % 4);
          last_use[read_order[i]][0] = cycle;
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
  endtask

  // Reset in the middle of beats, reads and chunk events, then run again
  task automatic reset_case();
    col_t c[4];
    int unsigned n;
    $display("reset mid-traffic");
    n = pick_cols(ESZ_32, c);
    new_job(ESZ_32, n, c);

    // Reads here race the beats, so only their timing is checked
    pay_data_known = 0;
    fork
      begin : traffic_thread
        chunk_t list[$];
        for (int unsigned r = 0; r < 40; r++) list.push_back(make_chunk(r, 0, 0, 4, 0));
        fork
          load(list);
          begin
            for (int unsigned r = 0; r < 40; r++) begin
              repeat (2) @(negedge clk);
              pay.req_valid = 1;
              pay.req_run   = LEVELS'(r);
              pay.req_tag   = 4'(r % 4);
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
    esz = ESZ_16;
    for (int unsigned i = 0; i < 4; i++) cols[i] = '0;
    num_cols = 1;
    refill_bus.ready = 0;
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
    urgent_case();
    avail_boundary_case();
    tight_case();
    backpressure_case();
    ecc_case();
    ecc_lane_case(ESZ_16);
    ecc_lane_case(ESZ_32);
    seed_case(ESZ_16);
    seed_case(ESZ_32);
    seed_case(ESZ_64);
    rate_case();
    reset_case();
    traffic(ESZ_32, 20, "32-byte traffic after reset");

    $display("checked %0d payload reads and %0d key reads", pay_checked, keys_checked);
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
