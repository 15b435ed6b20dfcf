// Checkpoint manager testbench

`timescale 1ns / 1ps

module tb_ckpt;
  import ibs_pkg::*;

  localparam int unsigned LEVELS = 12;
  localparam int unsigned RUNS = 1 << LEVELS;
  localparam int unsigned LINES = RUNS / 16;
  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam logic [47:0] CKPT_BASE = 48'h0000_5000_0000;
  localparam int unsigned B_LATENCY = 30;

  typedef struct {
    int unsigned run;
    int unsigned offset;
  } entry_t;

  // One output burst as the model sees it
  typedef struct {
    entry_t entries[$];
    logic [KEY_W_DEF-1:0] key;
    bit has_entries;
  } burst_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  ibs_job_if job ();
  ibs_arrive_if #(.RUN_W(LEVELS)) arrive ();
  ibs_rec_wr_if rec ();
  ibs_err_if err ();
  evt_t evt;

  logic line_push = 1'b0;
  logic [2:0] line_count = '0;
  logic [3:0][MAX_RUN_W-1:0] line_runs = '0;
  logic [3:0][RUN_LEN_W-1:0] line_offsets = '0;
  logic [KEY_W_DEF-1:0] line_key = '0;
  logic burst_close = 1'b0;
  logic burst_commit = 1'b0;
  logic write_req = 1'b0;
  logic write_clear = 1'b0;
  logic [AXI_DATA_W-1:0] desc_line = '0;
  logic [CNT_W-1:0] out_count = '0;
  logic [CRC_W-1:0] out_sum = '0;
  logic [CNT_W-1:0] in_count = '0;
  logic [CRC_W-1:0] in_sum = '0;
  logic [31:0] tiles_done = '0;
  logic write_done;
  logic write_ok;

  ibs_ckpt #(
      .LEVELS(LEVELS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .job(job.ckpt),
      .arrive(arrive.ckpt),
      .line_push(line_push),
      .line_count(line_count),
      .line_runs(line_runs),
      .line_offsets(line_offsets),
      .line_key(line_key),
      .burst_close(burst_close),
      .burst_commit(burst_commit),
      .load_we(1'b0),
      .load_arrived(1'b0),
      .load_line('0),
      .load_data('0),
      .lookup_re(1'b0),
      .lookup_line('0),
      .lookup_valid(),
      .lookup_rline(),
      .lookup_committed(),
      .lookup_arrived(),
      .write_req(write_req),
      .write_clear(write_clear),
      .desc_line(desc_line),
      .out_count(out_count),
      .out_sum(out_sum),
      .in_count(in_count),
      .in_sum(in_sum),
      .tiles_done(tiles_done),
      .tile_out_count(out_count),
      .tile_out_sum(out_sum),
      .tile_in_count(in_count),
      .tile_in_sum(in_sum),
      .write_done(write_done),
      .write_ok(write_ok),
      .rec(rec.src),
      .err(err.src),
      .evt(evt)
  );

  always #1 clk = ~clk;

  // Reference model
  int unsigned next_offset[RUNS];
  int unsigned model_committed[RUNS];
  int unsigned model_arrived[RUNS];
  burst_t open_bursts[$];
  burst_t current;
  bit model_last_valid;
  int unsigned model_last_run;
  logic [KEY_W_DEF-1:0] model_last_key;

  // Record stand-in
  logic [511:0] memory[longint unsigned];
  int unsigned rec_ready_pct = 100;
  int unsigned rec_err_burst = 0;
  int unsigned rec_bursts = 0;
  int unsigned rec_beat = 0;
  longint unsigned b_due[$];
  bit b_err[$];
  longint unsigned first_table_beat;
  longint unsigned last_table_beat;
  int unsigned table_beats;

  // Observations
  int unsigned seen_corr = 0;
  int unsigned seen_uncorr = 0;
  int unsigned seen_written = 0;
  err_t seen_err[$];
  int unsigned drain_cycles = 0;
  int unsigned drain_writes = 0;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_ckpt: watchdog at cycle %0d, writer state %s", cycle, u_dut.u_ctrl.state.name());
      $finish;
    end
  end

  // Count events, errors and drain activity
  always @(posedge clk) begin
    if (rst_n) begin
      if (evt.ckpt_corr) seen_corr++;
      if (evt.ckpt_uncorr) seen_uncorr++;
      if (evt.ckpt_written) seen_written++;
      if (err.err.valid) seen_err.push_back(err.err);
      if (u_dut.u_commit.drain_go) begin
        drain_cycles++;
        drain_writes += $countones(u_dut.u_commit.drain_pick);
      end
    end
  end

  // Take checkpoint beats into memory and answer each burst after a delay
  always @(posedge clk) begin
    rec.ready <= rst_n && ($urandom_range(99) < rec_ready_pct);
    rec.done  <= 1'b0;
    rec.err   <= 1'b0;
    if (!rst_n) begin
      rec_beat = 0;
      b_due.delete();
      b_err.delete();
    end else begin
      if (rec.valid && rec.ready) begin
        longint unsigned addr;
        addr = longint'(rec.addr) + 64 * rec_beat;
        memory[addr] = rec.data;
        if (addr >= longint'(CKPT_BASE) + 256) begin
          if (table_beats == 0) first_table_beat = cycle;
          last_table_beat = cycle;
          table_beats++;
        end
        if (rec.last) begin
          if (rec_beat + 1 != rec.beats) begin
            error($sformatf("burst of %0d beats ended after %0d", rec.beats, rec_beat + 1));
          end
          rec_bursts++;
          b_due.push_back(cycle + B_LATENCY);
          b_err.push_back(rec_bursts == rec_err_burst);
          rec_beat = 0;
        end else begin
          rec_beat++;
        end
      end
      if (b_due.size() != 0 && b_due[0] <= cycle) begin
        void'(b_due.pop_front());
        if (b_err.pop_front()) rec.err <= 1'b1;
        else rec.done <= 1'b1;
      end
    end
  end

  task automatic error(string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
  endtask

  task automatic check(string text, bit ok);
    checks++;
    if (!ok) error(text);
  endtask

  task automatic step(int unsigned n = 1);
    repeat (n) @(posedge clk);
    #0.1;
  endtask

  // Reset, then wait out the clearing sweep
  task automatic do_reset();
    rst_n = 1'b0;
    job.start = 1'b0;
    job.stop = 1'b0;
    job.flush = 1'b0;
    job.cfg = '0;
    job.seed = '0;
    arrive.valid = 1'b0;
    step(5);
    check("write_done low in reset", !write_done);
    rst_n = 1'b1;
    step(1);
    check("ckpt_idle low during the reset sweep", !job.ckpt_idle);
    wait_idle(400);
  endtask

  task automatic wait_idle(int unsigned limit);
    int unsigned waited = 0;
    while (!job.ckpt_idle && waited < limit) begin
      step();
      waited++;
    end
    check($sformatf("ckpt_idle within %0d cycles", limit), job.ckpt_idle);
  endtask

  task automatic start_job();
    for (int r = 0; r < RUNS; r++) begin
      next_offset[r] = 0;
      model_committed[r] = 0;
      model_arrived[r] = 0;
    end
    open_bursts.delete();
    current.entries.delete();
    current.has_entries = 0;
    model_last_valid = 0;
    job.cfg.ckpt_addr = CKPT_BASE;
    job.start = 1'b1;
    step();
    job.start = 1'b0;
  endtask

  task automatic end_job();
    job.flush = 1'b1;
    step();
    job.flush = 1'b0;
    step();
    check("ckpt_idle low during the flush sweep", !job.ckpt_idle);
    wait_idle(400);
  endtask

  // Present one line, closing the burst when asked
  task automatic push_line(int unsigned runs[$], bit close);
    line_push  = 1'b1;
    line_count = 3'(runs.size());
    line_key   = {$urandom, $urandom, $urandom, $urandom, $urandom};
    for (int i = 0; i < 4; i++) begin
      line_runs[i] = '0;
      line_offsets[i] = '0;
    end
    foreach (runs[i]) begin
      entry_t entry;
      entry.run = runs[i];
      entry.offset = next_offset[runs[i]]++;
      line_runs[i] = MAX_RUN_W'(entry.run);
      line_offsets[i] = RUN_LEN_W'(entry.offset);
      current.entries.push_back(entry);
    end
    current.key = line_key;
    current.has_entries = 1;
    burst_close = close;
    if (close) begin
      open_bursts.push_back(current);
      current.entries.delete();
      current.has_entries = 0;
    end
    step();
    line_push   = 1'b0;
    burst_close = 1'b0;
  endtask

  // Close a short burst at the end of the stream without a line
  task automatic close_at_eos();
    burst_close = 1'b1;
    open_bursts.push_back(current);
    current.entries.delete();
    current.has_entries = 0;
    step();
    burst_close = 1'b0;
  endtask

  task automatic push_random_burst(int unsigned run_span);
    int unsigned lines = $urandom_range(1, 4);
    for (int l = 0; l < lines; l++) begin
      int unsigned runs[$];
      int unsigned count = $urandom_range(1, 4);
      repeat (count) runs.push_back($urandom_range(run_span - 1));
      push_line(runs, l == lines - 1);
      if ($urandom_range(3) == 0) step($urandom_range(1, 3));
    end
  endtask

  // Commit the oldest open burst, as an OKAY B response does
  task automatic commit_one();
    burst_t burst = open_bursts.pop_front();
    foreach (burst.entries[i]) begin
      model_committed[burst.entries[i].run] = burst.entries[i].offset + 1;
    end
    if (burst.has_entries) begin
      model_last_valid = 1;
      model_last_run   = burst.entries[burst.entries.size()-1].run;
      model_last_key   = burst.key;
    end
    burst_commit = 1'b1;
    step();
    burst_commit = 1'b0;
  endtask

  task automatic arrive_one(int unsigned run, int unsigned count);
    arrive.valid = 1'b1;
    arrive.run = LEVELS'(run);
    arrive.count = RUN_LEN_W'(count);
    model_arrived[run] = count;
    step();
    arrive.valid = 1'b0;
  endtask

  // Ask for a checkpoint and wait for its end
  task automatic write_checkpoint(bit clear);
    int unsigned waited = 0;
    memory.delete();
    rec_bursts = 0;
    table_beats = 0;
    desc_line = {16{$urandom}};
    out_count = {$urandom, $urandom};
    out_sum = {$urandom, $urandom};
    in_count = {$urandom, $urandom};
    in_sum = {$urandom, $urandom};
    write_req = 1'b1;
    write_clear = clear;
    step();
    write_req   = 1'b0;
    write_clear = 1'b0;
    check("write_busy after the request", u_dut.write_busy);
    while (!write_done && waited < 20_000) begin
      step();
      waited++;
    end
    check("checkpoint finished", write_done);
    step();
  endtask

  function automatic logic [511:0] line_at(longint unsigned offset);
    longint unsigned addr = longint'(CKPT_BASE) + offset;
    if (!memory.exists(addr)) return 'x;
    return memory[addr];
  endfunction

  // Compare the written image with the model
  task automatic check_image(string name, bit cleared, bit valid);
    logic [511:0] beat;
    int unsigned bad_committed = 0;
    int unsigned bad_arrived = 0;
    check($sformatf("%s: descriptor copy", name), line_at(0) === desc_line);
    beat = line_at(64);
    check($sformatf("%s: magic", name), beat[31:0] === CKPT_MAGIC);
    check($sformatf("%s: valid flag %0d", name, valid), beat[32] === valid);
    check($sformatf("%s: pair flag", name), beat[33] === (!cleared && model_last_valid));
    check($sformatf("%s: flag bits above 1", name), beat[63:34] === '0);
    check($sformatf("%s: out_count", name), beat[127:64] === (cleared ? 64'd0 : out_count));
    check($sformatf("%s: out_sum", name), beat[191:128] === (cleared ? 64'd0 : out_sum));
    check($sformatf("%s: in_count", name), beat[255:192] === (cleared ? 64'd0 : in_count));
    check($sformatf("%s: in_sum", name), beat[319:256] === (cleared ? 64'd0 : in_sum));
    if (!cleared && model_last_valid) begin
      check($sformatf("%s: last_run", name), beat[351:320] === 32'(model_last_run));
      check($sformatf("%s: last_key low", name), beat[511:384] === model_last_key[127:0]);
      check($sformatf("%s: last_key high", name), line_at(128
            ) === 512'(model_last_key[KEY_W_DEF-1:128]));
    end else begin
      check($sformatf("%s: no last pair", name),
            beat[351:320] === '0 && beat[511:384] === '0 && line_at(128) === '0);
    end
    check($sformatf("%s: tiles_done", name), beat[383:352] === '0);
    check($sformatf("%s: reserved header line", name), line_at(192) === '0);
    for (int r = 0; r < RUNS; r++) begin
      logic [511:0] committed_line = line_at(256 + 64 * (r / 16));
      logic [511:0] arrived_line = line_at(256 + 4 * RUNS + 64 * (r / 16));
      int unsigned want_committed = cleared ? 0 : model_committed[r];
      int unsigned want_arrived = cleared ? 0 : model_arrived[r];
      if (committed_line[32*(r%16)+:32] !== want_committed) begin
        if (bad_committed < 5) begin
          error($sformatf(
                "%s: committed[%0d] %0d, expected %0d",
                name,
                r,
                committed_line[32*(r%16)+:32],
                want_committed
                ));
        end
        bad_committed++;
      end
      if (arrived_line[32*(r%16)+:32] !== want_arrived) begin
        if (bad_arrived < 5) begin
          error($sformatf(
                "%s: arrived[%0d] %0d, expected %0d",
                name,
                r,
                arrived_line[32*(r%16)+:32],
                want_arrived
                ));
        end
        bad_arrived++;
      end
    end
    checks += 2;
    $display("%s: image checked, %0d committed and %0d arrived counts differ", name, bad_committed,
             bad_arrived);
  endtask

  // Commits in order, then a B error leaves the later bursts uncommitted
  task automatic test_commit_order();
    int unsigned committed = 0;
    $display("== commit order and B error");
    start_job();
    for (int b = 0; b < 60; b++) begin
      push_random_burst(64);
      if ($urandom_range(2) == 0) arrive_one($urandom_range(63), $urandom_range(1, 5000));
      if (open_bursts.size() > 4 && $urandom_range(1) == 0) begin
        commit_one();
        committed++;
      end
    end
    push_line('{5, 5}, 1'b0);
    close_at_eos();
    while (committed < 45) begin
      commit_one();
      committed++;
      step($urandom_range(0, 2));
    end
    check("bursts left uncommitted", open_bursts.size() > 10);
    rec_ready_pct = 60;
    write_checkpoint(1'b0);
    rec_ready_pct = 100;
    check("checkpoint write_ok", write_ok);
    check("one ckpt_written event", seen_written == 1);
    check_image("commit order", 1'b0, 1'b1);
    end_job();
  endtask

  // A burst closed at the end of the stream holds the final line
  task automatic test_eos_close();
    $display("== burst closed at end of stream");
    start_job();
    push_line('{7, 8, 9}, 1'b0);
    push_line('{7}, 1'b0);
    close_at_eos();
    commit_one();
    write_checkpoint(1'b0);
    check_image("eos close", 1'b0, 1'b1);
    end_job();
  endtask

  // Four distinct lanes per line drain a line per cycle
  task automatic test_drain_rate();
    int unsigned entries = 0;
    $display("== drain rate");
    start_job();
    for (int b = 0; b < 64; b++) begin
      for (int l = 0; l < 4; l++) begin
        int unsigned base = 16 * $urandom_range(LINES - 1);
        int unsigned lane = $urandom_range(3) * 4;
        push_line('{base + lane, base + lane + 1, base + lane + 2, base + lane + 3}, l == 3);
        entries += 4;
      end
    end
    drain_cycles = 0;
    drain_writes = 0;
    repeat (64) commit_one();
    while (u_dut.owed != '0 || u_dut.commit_we != '0) step();
    check($sformatf("every entry written (%0d of %0d)", drain_writes, entries),
          drain_writes == entries);
    $display("MEASURE ckpt_drain_entries_per_cycle %0.2f", real'(drain_writes) / drain_cycles);
    check("drain at two or more entries per cycle", drain_writes >= 2 * drain_cycles);
    write_checkpoint(1'b0);
    check_image("drain rate", 1'b0, 1'b1);
    $display("MEASURE ckpt_table_beat_cycles %0d for %0d beats",
             last_table_beat - first_table_beat + 1, table_beats);
    check("table beats at one per cycle", last_table_beat - first_table_beat + 1 == table_beats);
    end_job();
  endtask

  // Entries of one lane and different runs share a line
  task automatic test_lane_conflict();
    $display("== lane conflicts and superseded entries");
    start_job();
    push_line('{3, 19, 35, 51}, 1'b0);
    push_line('{3, 3, 19, 3}, 1'b0);
    push_line('{100, 116, 100, 4095}, 1'b1);
    commit_one();
    write_checkpoint(1'b0);
    check_image("lane conflict", 1'b0, 1'b1);
    end_job();
  endtask

  // A failed end-of-job check writes a cleared checkpoint
  task automatic test_cleared();
    $display("== cleared checkpoint");
    start_job();
    repeat (10) push_random_burst(4096);
    repeat (20) arrive_one($urandom_range(4095), $urandom_range(1, 100));
    repeat (8) commit_one();
    write_checkpoint(1'b1);
    check("cleared checkpoint write_ok", write_ok);
    check_image("cleared", 1'b1, 1'b1);
    end_job();
  endtask

  // A checkpoint burst with an error response is not a written checkpoint
  task automatic test_burst_error();
    int unsigned written = seen_written;
    $display("== checkpoint burst error");
    start_job();
    repeat (4) push_random_burst(64);
    repeat (4) commit_one();
    rec_err_burst = 30;
    write_checkpoint(1'b0);
    rec_err_burst = 0;
    check("write_ok clear after a burst error", !write_ok);
    check("no ckpt_written event", seen_written == written);
    end_job();
  endtask

  // Flip count-table and queue bits in the RAM models
  task automatic test_secded();
    int unsigned corr;
    int unsigned uncorr;
    $display("== SECDED on the count tables");
    start_job();
    push_line('{80, 81, 82}, 1'b1);
    commit_one();
    arrive_one(200, 77);
    step(5);
    corr = seen_corr;
    u_dut.u_committed.g_lane[1].u_lane.u_ram.g_model.mem[5][7] ^= 1'b1;
    write_checkpoint(1'b0);
    check("corrected table word counted", seen_corr == corr + 1);
    check("write_ok with a corrected word", write_ok);
    check_image("table single flip", 1'b0, 1'b1);
    end_job();

    start_job();
    arrive_one(200, 77);
    step(5);
    seen_err.delete();
    uncorr = seen_uncorr;
    u_dut.u_arrived.g_lane[8].u_lane.u_ram.g_model.mem[12][3] ^= 1'b1;
    u_dut.u_arrived.g_lane[8].u_lane.u_ram.g_model.mem[12][20] ^= 1'b1;
    write_checkpoint(1'b0);
    check("uncorrectable table word counted", seen_uncorr == uncorr + 1);
    check("write_ok clear with an uncorrectable word", !write_ok);
    check("CKPT_ECC reported once", seen_err.size() == 1);
    if (seen_err.size() == 1) begin
      check("CKPT_ECC unit, code and first run of the word",
            seen_err[0].unit == UNIT_CKPT && seen_err[0].code == ERR_CKPT_ECC
            && seen_err[0].run == 32'd192 && seen_err[0].offset == '0);
    end
    check("valid flag cleared by the rewritten header line", line_at(64) [32] === 1'b0);
    end_job();

    $display("== SECDED on the commit queue");
    start_job();
    for (int l = 0; l < 8; l++) push_line('{l, l + 16}, l == 7);
    corr = seen_corr;
    u_dut.u_commit.u_queue.u_ram.g_model.mem[5][40] ^= 1'b1;
    u_dut.u_commit.u_queue.u_ram.g_model.mem[6][200] ^= 1'b1;
    commit_one();
    step(20);
    check("corrected queue words counted", seen_corr == corr + 2);
    write_checkpoint(1'b0);
    check_image("queue single flips", 1'b0, 1'b1);
    end_job();

    start_job();
    for (int l = 0; l < 8; l++) push_line('{l + 32}, l == 7);
    seen_err.delete();
    uncorr = seen_uncorr;
    u_dut.u_commit.u_queue.u_ram.g_model.mem[5][10] ^= 1'b1;
    u_dut.u_commit.u_queue.u_ram.g_model.mem[5][11] ^= 1'b1;
    commit_one();
    step(20);
    check("uncorrectable queue word counted", seen_uncorr == uncorr + 1);
    check("queue CKPT_ECC with run 0",
          seen_err.size() == 1 && seen_err[0].unit == UNIT_CKPT
          && seen_err[0].code == ERR_CKPT_ECC && seen_err[0].run == '0);
    write_checkpoint(1'b0);
    check_image("queue uncorrectable", 1'b1, 1'b1);
    end_job();
  endtask

  // Reset in the middle of the table writes
  task automatic test_reset_mid_write();
    int unsigned waited = 0;
    $display("== reset in mid-write");
    start_job();
    repeat (6) push_random_burst(4096);
    repeat (6) commit_one();
    arrive_one(9, 9);
    memory.delete();
    table_beats = 0;
    write_req   = 1'b1;
    step();
    write_req = 1'b0;
    while (table_beats < 100 && waited < 5000) begin
      step();
      waited++;
    end
    check("table writes under way", table_beats >= 100);
    rst_n = 1'b0;
    step(3);
    check("rec.valid low in reset", !rec.valid);
    do_reset();
    check("writer idle after reset", !u_dut.write_busy);
    start_job();
    write_checkpoint(1'b0);
    check_image("after reset", 1'b0, 1'b1);
    end_job();
  endtask

  // Push entries in lines of four and commit each burst of four lines at once. Returns the
  // key of the last line.
  task automatic push_committed(int unsigned entries, output logic [KEY_W_DEF-1:0] last_key);
    int unsigned lines = (entries + 3) / 4;
    for (int l = 0; l < lines; l++) begin
      int unsigned runs[$];
      int unsigned count = l == lines - 1 && entries % 4 != 0 ? entries % 4 : 4;
      repeat (count) runs.push_back($urandom_range(RUNS - 1));
      push_line(runs, l % 4 == 3 || l == lines - 1);
      last_key = current.key;
      if (l % 4 == 3 || l == lines - 1) commit_one();
    end
  endtask

  // Compare a run-formation image: tile counts, boundary key and the run of the last tile
  task automatic check_tile_image(string name, int unsigned tiles, int unsigned entries,
                                  logic [KEY_W_DEF-1:0] key);
    logic [511:0] beat = line_at(64);
    int unsigned tile_count = (entries + 8191) / 8192;
    int unsigned bad = 0;
    check($sformatf("%s: valid flag", name), beat[32] === 1'b1);
    check($sformatf("%s: pair flag", name), beat[33] === (tiles != 0));
    check($sformatf("%s: totals", name), beat[127:64] === out_count && beat[191:128] === out_sum
          && beat[255:192] === in_count && beat[319:256] === in_sum);
    check($sformatf("%s: tiles_done", name), beat[383:352] === 32'(tiles));
    if (tiles != 0) begin
      check($sformatf("%s: last_run is the last finished tile", name),
            beat[351:320] === 32'(tiles - 1));
      check($sformatf("%s: last_key", name),
            beat[511:384] === key[127:0] && line_at(128) === 512'(key[KEY_W_DEF-1:128]));
    end
    for (int t = 0; t < RUNS; t++) begin
      int unsigned want = 0;
      logic [511:0] committed_line = line_at(256 + 64 * (t / 16));
      logic [511:0] arrived_line = line_at(256 + 4 * RUNS + 64 * (t / 16));
      if (t < tiles) want = t == tile_count - 1 && entries % 8192 != 0 ? entries % 8192 : 8192;
      if (committed_line[32*(t%16)+:32] !== want || arrived_line[32*(t%16)+:32] !== want) begin
        if (bad < 5) error($sformatf("%s: counts of tile %0d, expected %0d", name, t, want));
        bad++;
      end
    end
    checks++;
    $display("%s: image checked, %0d tiles with wrong counts", name, bad);
  endtask

  // Run-formation checkpoints end at the last committed tile
  task automatic test_runform();
    logic [KEY_W_DEF-1:0] boundary_key;
    logic [KEY_W_DEF-1:0] later_key;
    $display("== run-formation checkpoints");
    job.cfg.opcode = OP_RUNFORM;
    job.cfg.num_entries = 40'(3 * 8192 + 100);
    start_job();
    push_committed(2 * 8192, boundary_key);
    push_committed(1000, later_key);
    tiles_done = 32'd2;
    write_checkpoint(1'b0);
    check_tile_image("two tiles and part of the third", 2, 3 * 8192 + 100, boundary_key);
    end_job();

    // A resumed job with no new tile keeps the key from its seed
    job.seed.out_count = 64'(8192);
    job.seed.last_valid = 1'b1;
    job.seed.last_key = {$urandom, $urandom, $urandom, $urandom, $urandom};
    start_job();
    push_committed(500, later_key);
    tiles_done = 32'd1;
    write_checkpoint(1'b0);
    check_tile_image("resumed, no new tile", 1, 3 * 8192 + 100, job.seed.last_key);
    end_job();

    // The short last tile ends at num_entries
    job.seed = '0;
    job.cfg.num_entries = 40'(8192 + 100);
    start_job();
    push_committed(8192 + 100, boundary_key);
    tiles_done = 32'd2;
    write_checkpoint(1'b0);
    check_tile_image("every tile", 2, 8192 + 100, boundary_key);
    end_job();

    // A failed end check clears a run-formation checkpoint too
    start_job();
    push_committed(300, later_key);
    tiles_done = 32'd0;
    model_last_valid = 0;
    for (int r = 0; r < RUNS; r++) begin
      model_committed[r] = 0;
      model_arrived[r] = 0;
    end
    write_checkpoint(1'b1);
    check_image("run formation cleared", 1'b1, 1'b1);
    end_job();
    job.cfg.opcode = '0;
    job.cfg.num_entries = '0;
  endtask

  initial begin
    $display("== tb_ckpt");
    do_reset();
    test_commit_order();
    test_eos_close();
    test_drain_rate();
    test_lane_conflict();
    test_cleared();
    test_burst_error();
    test_secded();
    test_reset_mid_write();
    test_runform();
    if (errors == 0 && checks > 0) begin
      $display("PASS tb_ckpt: %0d checks", checks);
    end else begin
      $display("FAIL tb_ckpt: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
