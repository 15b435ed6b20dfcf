// Read scheduler unit testbench

module tb_read;
  import ibs_pkg::*;
  import tb_read_pkg::*;

  localparam int unsigned LEVELS = 12;
  localparam longint unsigned WATCHDOG = 400_000;
  localparam longint unsigned CTRL_AREA = 64'h2000_0000;
  localparam int unsigned RESET_TIMEOUT = 32'h0010_0000;

  typedef struct {
    logic [511:0] data;
    logic [CTRL_TAG_W-1:0] tag;
    bit last;
    bit err;
  } rsp_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned phase_start = 0;

  ibs_job_if job ();
  ibs_ctrl_rd_if ctrl ();
  ibs_run_load_if #(.RUN_W(LEVELS)) load ();
  ibs_beat_if #(.RUN_W(LEVELS)) beat ();
  ibs_chunk_if #(.RUN_W(LEVELS)) chunk ();
  ibs_arrive_if #(.RUN_W(LEVELS)) arrive ();
  ibs_refill_if #(.RUN_W(LEVELS)) refill ();
  ibs_pick_if #(.RUN_W(LEVELS)) pick ();
  ibs_alloc_if alloc ();
  ibs_err_if err ();
  evt_t evt;

  logic [6:0] arid;
  logic [47:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [6:0] rid;
  logic [511:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  // Event counters and captured errors
  int unsigned n_retry = 0;
  int unsigned n_slverr = 0;
  int unsigned n_decerr = 0;
  int unsigned n_timeout = 0;
  int unsigned n_stray = 0;
  int unsigned n_beat = 0;
  int unsigned n_corr = 0;
  int unsigned n_uncorr = 0;
  err_t errs[$];
  longint unsigned err_cycle;
  longint unsigned hang_ar_cycle;
  longint unsigned hang_addr;

  bit loader_busy = 0;

  // Counted prefix of every run, from the arrive pulses
  int unsigned prefix[MAX_RUNS];
  int unsigned arrive_pulses = 0;

  // ARID loop figures over the rate window
  bit loop_on = 0;
  longint unsigned ar_at[128];
  longint unsigned rlast_at[128];
  bit rlast_seen[128];
  longint unsigned loop_bursts;
  longint unsigned loop_bus_sum;
  longint unsigned loop_gap_sum;
  longint unsigned loop_gap_max;
  longint unsigned loop_rready_low;
  longint unsigned loop_r_empty;

  // Expected input totals
  longint unsigned exp_count;
  logic [63:0] exp_sum;

  // Control responses
  rsp_t rsp_q[$];
  int unsigned rsp_reads = 0;
  bit rsp_open = 0;
  logic [CTRL_TAG_W-1:0] rsp_open_tag;
  int unsigned seed = 1;

  always #1 clk = ~clk;

  // Hand out payload lines in order, as a pool that never runs short
  logic [PTAG_LINE_W-1:0] next_line = '0;

  assign alloc.count = 6'd32;
  for (genvar k = 0; k < 4; k++) begin : g_line
    assign alloc.line[k] = next_line + PTAG_LINE_W'(k);
  end

  always @(posedge clk) begin
    if (alloc.take) next_line <= next_line + PTAG_LINE_W'(alloc.take_count);
  end

  ibs_read_sched #(
      .LEVELS(LEVELS)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .job             (job.rd),
      .ctrl            (ctrl.rd),
      .load            (load.rd),
      .beat            (beat.rd),
      .chunk           (chunk.rd),
      .arrive          (arrive.rd),
      .refill          (refill.rd),
      .pick            (pick.rd),
      .alloc           (alloc.rd),
      .err             (err.src),
      .evt             (evt),
      .m_axi_rd_arid   (arid),
      .m_axi_rd_araddr (araddr),
      .m_axi_rd_arlen  (arlen),
      .m_axi_rd_arsize (arsize),
      .m_axi_rd_arburst(arburst),
      .m_axi_rd_arcache(arcache),
      .m_axi_rd_arprot (arprot),
      .m_axi_rd_arvalid(arvalid),
      .m_axi_rd_arready(arready),
      .m_axi_rd_rid    (rid),
      .m_axi_rd_rdata  (rdata),
      .m_axi_rd_rresp  (rresp),
      .m_axi_rd_rlast  (rlast),
      .m_axi_rd_rvalid (rvalid),
      .m_axi_rd_rready (rready)
  );

  tb_read_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready)
  );

  tb_read_stage_sink #(
      .LEVELS(LEVELS)
  ) u_sink (
      .clk          (clk),
      .rst_n        (rst_n),
      .drop_credits (job.start || job.flush),
      .beat_valid   (beat.valid),
      .beat_ready   (beat.ready),
      .beat_run     (beat.run),
      .beat_half    (beat.half),
      .beat_num     (beat.beat),
      .beat_data    (beat.data),
      .beat_seed    (beat.seed),
      .beat_seed_slot(beat.seed_slot),
      .beat_seed_only(beat.seed_only),
      .chunk_valid  (chunk.valid),
      .chunk_run    (chunk.run),
      .chunk_half   (chunk.half),
      .chunk_first  (chunk.first),
      .chunk_count  (chunk.count),
      .chunk_last   (chunk.last),
      .chunk_number (chunk.number),
      .pick_credit  (pick.credit),
      .pick_valid   (pick.valid),
      .pick_run     (pick.run)
  );

  // Count events, collect errors and control responses, run the watchdog
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      n_retry += 32'(evt.rd_retry);
      n_slverr += 32'(evt.rd_slverr);
      n_decerr += 32'(evt.rd_decerr);
      n_timeout += 32'(evt.rd_timeout);
      n_stray += 32'(evt.rd_stray);
      n_beat += 32'(evt.rd_beat);
      n_corr += 32'(evt.state_corr);
      n_uncorr += 32'(evt.state_uncorr);
      if (err.err.valid) begin
        errs.push_back(err.err);
        err_cycle = cycle;
      end
      if (ctrl.rsp_valid) begin
        rsp_t r;
        r.data = ctrl.rsp_data;
        r.tag  = ctrl.rsp_tag;
        r.last = ctrl.rsp_last;
        r.err  = ctrl.rsp_err;
        rsp_q.push_back(r);
        if (rsp_open && ctrl.rsp_tag != rsp_open_tag) begin
          fail($sformatf("control response tag %0d inside read %0d", ctrl.rsp_tag, rsp_open_tag));
        end
        rsp_open = !ctrl.rsp_last;
        rsp_open_tag = ctrl.rsp_tag;
        rsp_reads += 32'(ctrl.rsp_last);
      end else if (rsp_open) begin
        fail("control response beats not consecutive");
        rsp_open = 0;
      end
      if (arrive.valid) begin
        int unsigned r;
        r = 32'(arrive.run);
        arrive_pulses++;
        if (32'(arrive.count) <= prefix[r] || 32'(arrive.count) <= run_arrived[r] ||
            32'(arrive.count) > run_length[r] ||
            (32'(arrive.count) % 4 != 0 && 32'(arrive.count) != run_length[r])) begin
          fail($sformatf("run %0d: arrived prefix %0d after %0d (arrived %0d, length %0d)", r,
                         arrive.count, prefix[r], run_arrived[r], run_length[r]));
        end
        prefix[r] = 32'(arrive.count);
      end
      if (arvalid && arready && longint'(araddr) == hang_addr) begin
        hang_ar_cycle = cycle;
      end
      if (loop_on) begin
        loop_rready_low += longint'(!rready);
        loop_r_empty += longint'(!rvalid);
        if (arvalid && arready && rlast_seen[arid]) begin
          loop_gap_sum += cycle - rlast_at[arid];
          if (cycle - rlast_at[arid] > loop_gap_max) loop_gap_max = cycle - rlast_at[arid];
        end
        if (rvalid && rready && rlast && ar_at[rid] != 0) begin
          loop_bursts++;
          loop_bus_sum += cycle - ar_at[rid];
        end
      end
      if (arvalid && arready) begin
        ar_at[arid] = cycle;
        rlast_seen[arid] = 0;
      end
      if (rvalid && rready && rlast) begin
        rlast_at[rid] = cycle;
        rlast_seen[rid] = 1;
      end
    end
    if (cycle - phase_start > WATCHDOG) begin
      $display("FAIL tb_read seed %0d: watchdog after %0d cycles in one phase", seed, WATCHDOG);
      for (int r = 0; r < num_runs; r++) begin
        if (!u_sink.finished[r]) begin
          $display("run %0d unfinished at chunk %0d of length %0d", r, u_sink.next_chunk[r],
                   run_length[r]);
        end
      end
      $display("IDs busy %0d, outstanding %0d, idle %0d", $countones(u_dut.u_ids.id_busy),
               $countones(u_dut.r_open), job.rd_idle);
      $fatal(1, "watchdog");
    end
  end

  // Bring every engine-side input to rest
  initial begin
    job.start = 1'b0;
    job.stop = 1'b0;
    job.flush = 1'b0;
    job.cfg = '0;
    job.cfg.timeout = RESET_TIMEOUT;
    job.seed = '0;
    ctrl.req_valid = 1'b0;
    ctrl.req_addr = '0;
    ctrl.req_beats = 3'd1;
    ctrl.req_tag = '0;
    load.valid = 1'b0;
    load.run = '0;
    load.base = '0;
    load.length = '0;
    load.first = '0;
    load.arrived = '0;
  end

  task automatic tick(int n = 1);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_idle();
    while (!job.rd_idle) tick();
  endtask

  task automatic do_reset(int n);
    rst_n <= 1'b0;
    tick(n);
    rst_n <= 1'b1;
  endtask

  // Build a run table and the expected input totals
  task automatic make_runs(int unsigned runs, int unsigned size, int unsigned len_max, bit resume);
    byte unsigned data[];
    num_runs = runs;
    esz = size;
    exp_count = 0;
    exp_sum = '0;
    for (int r = 0; r < runs; r++) begin
      run_base[r] = RUN_AREA + longint'(r) * RUN_SPACING;
      run_length[r] = $urandom_range(len_max);
      run_first[r] = resume ? $urandom_range(run_length[r]) : 0;
      run_arrived[r] = resume ? run_first[r] + $urandom_range(run_length[r] - run_first[r]) : 0;
      for (int e = run_arrived[r]; e < run_length[r]; e++) begin
        entry_data(r, e, data);
        exp_count++;
        exp_sum += crc64_xz(data);
      end
    end
    runs_done = 0;
    foreach (prefix[r]) prefix[r] = 0;
    u_sink.clear();
  endtask

  // Start the job and send one load per run, in run order
  task automatic start_job(int unsigned timeout);
    job.cfg.num_runs <= 13'(num_runs);
    job.cfg.esz <= 2'(esz);
    job.cfg.timeout <= timeout;
    job.start <= 1'b1;
    tick();
    job.start <= 1'b0;
    phase_start = cycle;
    fork
      begin
        loader_busy = 1;
        for (int r = 0; r < num_runs && !loads_halt; r++) begin
          bit took;
          @(negedge clk);
          while ($urandom_range(3) == 0) @(negedge clk);
          if (loads_halt) break;
          load.valid = 1'b1;
          load.run = LEVELS'(r);
          load.base = run_base[r][47:0];
          load.length = 30'(run_length[r]);
          load.first = 30'(run_first[r]);
          load.arrived = 30'(run_arrived[r]);
          do begin
            took = load.ready;
            @(negedge clk);
          end while (!took && !loads_halt);
          load.valid = 1'b0;
        end
        loader_busy = 0;
      end
    join_none
  endtask

  // End the job the way the engine does
  task automatic end_job(bit stopped);
    loads_halt = 1;
    while (loader_busy) tick();
    loads_halt = 0;
    if (stopped) begin
      job.stop <= 1'b1;
    end
    tick(2);
    wait_idle();
    job.flush <= 1'b1;
    tick();
    job.flush <= 1'b0;
    job.stop  <= 1'b0;
    tick(2);
    wait_idle();
  endtask

  // Run a job that must complete and check its totals
  task automatic good_job(string name, int unsigned runs, int unsigned size, int unsigned len_max,
                          bit resume, int unsigned timeout = 0);
    $display("[%0d] %s: %0d runs of %0d-byte entries", cycle, name, runs, 16 << size);
    make_runs(runs, size, len_max, resume);
    if (resume) seed_totals();
    start_job(timeout);
    while (runs_done < num_runs && errs.size() == 0) tick();
    tick(20);
    if (errs.size() != 0) begin
      fail($sformatf("%s: unexpected error code %0h run %0d", name, errs[0].code, errs[0].run));
      errs.delete();
    end
    if (job.in_count != exp_count || job.in_sum != exp_sum) begin
      fail($sformatf(
           "%s: totals %0d/%h, expected %0d/%h", name, job.in_count, job.in_sum, exp_count, exp_sum
           ));
    end
    check_prefixes(name);
    end_job(0);
    job.seed = '0;
    $display("[%0d] %s: %0d entries, checksum %h, %0d arrive pulses, %0d picks so far",
             cycle, name, exp_count, exp_sum, arrive_pulses, u_sink.picks_sent);
  endtask

  // Run a job that must end with one read error
  task automatic bad_job(string name, int unsigned runs, int unsigned size, int unsigned timeout,
                         err_code_e code, int unsigned run, int unsigned offset);
    $display("[%0d] %s", cycle, name);
    start_job(timeout);
    while (errs.size() == 0) tick();
    tick(10);
    if (errs[0].unit != UNIT_READ || errs[0].code != code || errs[0].run != run ||
        errs[0].offset != offset) begin
      fail($sformatf(
           "%s: got unit %0d code %0h run %0d offset %0d, expected code %0h run %0d offset %0d",
           name,
           errs[0].unit,
           errs[0].code,
           errs[0].run,
           errs[0].offset,
           code,
           run,
           offset
           ));
    end
    end_job(1);
    errs.delete();
  endtask

  // Address of chunk c of run r
  function automatic longint unsigned chunk_addr(int unsigned r, int unsigned c);
    return run_base[r] + longint'(c) * 64 * chunk_beats();
  endfunction

  // Check one returned read against memory, taking its beats off the queue
  task automatic check_read(string name, longint unsigned addr, int unsigned beats,
                            logic [CTRL_TAG_W-1:0] tag, output bit failed);
    int unsigned n;
    n = 0;
    failed = 0;
    while (rsp_q.size() > 0) begin
      rsp_t r;
      r = rsp_q.pop_front();
      if (r.tag != tag) begin
        fail($sformatf("%s: response tag %0d, expected %0d", name, r.tag, tag));
      end
      if (r.err) begin
        failed = 1;
        if (!r.last) fail($sformatf("%s: failed read without rsp_last", name));
      end else if (n >= beats) begin
        fail($sformatf("%s: more than %0d beats", name, beats));
      end else if (r.data != line_data(addr + 64 * n)) begin
        fail($sformatf("%s: beat %0d holds wrong data", name, n));
      end
      n++;
      if (r.last) break;
    end
    if (!failed && n != beats) begin
      fail($sformatf("%s: returned %0d beats, expected %0d", name, n, beats));
    end
  endtask

  // Issue one control read and return its result
  task automatic ctrl_read(longint unsigned addr, int unsigned beats, output bit failed);
    bit took;
    int unsigned mark;
    rsp_q.delete();
    mark = rsp_reads;
    @(negedge clk);
    ctrl.req_valid = 1'b1;
    ctrl.req_addr  = addr[47:0];
    ctrl.req_beats = 3'(beats);
    ctrl.req_tag   = ctrl.req_tag + 1'b1;
    do begin
      took = ctrl.req_ready;
      @(negedge clk);
    end while (!took);
    ctrl.req_valid = 1'b0;
    while (rsp_reads == mark) tick();
    check_read("control read", addr, beats, ctrl.req_tag, failed);
  endtask

  // Keep up to CTRL_TAGS control reads in flight and check them in request order
  task automatic ctrl_stream(string name, int unsigned reads, longint unsigned base,
                             bit random_beats, output longint unsigned cycles);
    longint unsigned addr[$];
    int unsigned beats[$];
    int unsigned mark;
    longint unsigned begin_cycle;
    bit failed;
    mark = rsp_reads;
    rsp_q.delete();
    begin_cycle = cycle;
    phase_start = cycle;
    for (int i = 0; i < reads; i++) begin
      addr.push_back(base + 256 * longint'(i));
      beats.push_back(random_beats ? $urandom_range(1, 4) : 4);
    end
    fork
      for (int i = 0; i < reads; i++) begin
        bit took;
        while (i - (rsp_reads - mark) >= CTRL_TAGS) @(negedge clk);
        ctrl.req_valid = 1'b1;
        ctrl.req_addr  = addr[i][47:0];
        ctrl.req_beats = 3'(beats[i]);
        ctrl.req_tag   = CTRL_TAG_W'(i);
        do begin
          took = ctrl.req_ready;
          @(negedge clk);
        end while (!took);
        ctrl.req_valid = 1'b0;
      end
    join_none
    for (int i = 0; i < reads; i++) begin
      while (rsp_reads - mark <= i) tick();
      check_read(name, addr[i], beats[i], CTRL_TAG_W'(i), failed);
      if (failed) fail($sformatf("%s: read %0d failed", name, i));
    end
    cycles = cycle - begin_cycle;
  endtask

  initial begin
    bit failed;
    int unsigned mark;
    int unsigned victim;
    longint unsigned window_start;
    int unsigned beats_start;
    longint unsigned ctrl_cycles;

    void'($value$plusargs("seed=%d", seed));
    void'($urandom(32'd20240611 + seed));
    $display("seed %0d, random initial state", seed);
    $display("checking the bench CRC-64/XZ");
    begin
      byte unsigned check[] = '{"1", "2", "3", "4", "5", "6", "7", "8", "9"};
      if (crc64_xz(check) != 64'h995D_C9BB_DF19_39FA) fail("bench CRC check value");
    end

    // Reset, then a stray beat and a control read in the first cycle after it. The
    // timeout keeps its reset value, so a stale timer from the initial state shows here.
    $display("[%0d] reset with a stray beat and a control read right after it", cycle);
    stray_ids.push_back(5);
    do_reset(8);
    ctrl.req_valid <= 1'b1;
    ctrl.req_addr  <= CTRL_AREA[47:0];
    ctrl.req_beats <= 3'd2;
    ctrl.req_tag   <= '0;
    tick();
    if (rready) fail("RREADY high at the first edge after reset");
    ctrl.req_valid <= 1'b0;
    tick();
    if (!rready) fail("RREADY low at the second edge after reset");
    while (rsp_reads == 0) tick();
    tick(4);
    if (n_stray != 1) fail($sformatf("stray beat after reset counted %0d times", n_stray));
    check_read("control read after reset", CTRL_AREA, 2, '0, failed);
    if (failed || errs.size() != 0) fail("control read in the first cycle after reset failed");
    errs.delete();
    wait_idle();

    // Random jobs of every entry size
    good_job("merge 16-byte", 60, 0, 40, 0);
    good_job("merge 32-byte", 60, 1, 40, 0);
    good_job("merge 64-byte", 60, 2, 40, 0);
    good_job("resume 32-byte", 60, 1, 40, 1);
    good_job("resume 64-byte", 40, 2, 40, 1);

    // Every placement of a resumed run's first entry and seed, in every entry size
    for (int size = 0; size < 3; size++) begin
      resume_table(size);
      good_job_prepared($sformatf("resume seeds, %0d-byte", 16 << size));
    end

    // SLVERR on two attempts of seed-only bursts and of a first chunk holding the seed
    resume_table(2);
    mark = n_retry;
    slverr_left[chunk_addr(0, 0)] = 2;
    slverr_left[chunk_addr(9, 1)] = 1;
    slverr_left[chunk_addr(3, 1)] = 2;
    good_job_prepared("SLVERR on seed reads");
    if (n_retry != mark + 5) fail($sformatf("seed retries counted %0d, expected 5", n_retry - mark));
    slverr_left.delete();

    // Runs loaded again within one job start afresh
    make_runs(40, 1, 30, 0);
    $display("[%0d] reload: 40 runs of 32-byte entries", cycle);
    start_job(0);
    while (runs_done < num_runs && errs.size() == 0) tick();
    while (u_sink.refills.size() > 0 || u_sink.waiting.size() > 0) tick();
    tick(8);
    reload_runs("reload", 12);
    tick(20);
    if (errs.size() != 0) fail("reload: unexpected error");
    if (job.in_count != exp_count || job.in_sum != exp_sum) begin
      fail($sformatf("reload: totals %0d/%h, expected %0d/%h", job.in_count, job.in_sum, exp_count,
                     exp_sum));
    end
    check_prefixes("reload");
    errs.delete();
    end_job(0);

    // Control reads with and without retries
    $display("[%0d] control reads", cycle);
    ctrl_read(CTRL_AREA + 256, 4, failed);
    if (failed) fail("clean control read failed");
    mark = n_retry;
    slverr_left[CTRL_AREA+512] = 2;
    ctrl_read(CTRL_AREA + 512, 3, failed);
    if (failed || n_retry != mark + 2) fail("control read with two SLVERR attempts");
    decerr_at[CTRL_AREA+768] = 1;
    ctrl_read(CTRL_AREA + 768, 1, failed);
    if (!failed) fail("control read with DECERR did not fail");
    tick(4);
    if (errs.size() != 1 || errs[0].code != ERR_RD_DECERR || errs[0].run != 0) begin
      fail("control read DECERR not reported");
    end
    errs.delete();

    // SLVERR on one and on two attempts of a run's last burst
    make_runs(30, 2, 40, 0);
    run_length[29] = 37;
    run_length[7]  = 12;
    make_runs_fix();
    slverr_left[chunk_addr(29, 9)] = 1;
    slverr_left[chunk_addr(7, 0)] = 2;
    mark = n_retry;
    good_job_prepared("SLVERR on one and two attempts");
    if (n_retry != mark + 3) fail($sformatf("retries counted %0d, expected 3", n_retry - mark));
    slverr_left.delete();

    // A third SLVERR ends the job
    make_runs(20, 1, 40, 0);
    run_length[11] = 30;
    make_runs_fix();
    slverr_left[chunk_addr(11, 3)] = 3;
    bad_job("SLVERR on three attempts", 20, 1, 0, ERR_RD_SLVERR, 11, 12);

    // DECERR ends the job
    make_runs(20, 0, 40, 0);
    run_length[4] = 25;
    make_runs_fix();
    decerr_at[chunk_addr(4, 5)] = 1;
    bad_job("DECERR", 20, 0, 0, ERR_RD_DECERR, 4, 20);
    decerr_at.delete();

    // Pipelined control reads, some retried, returned in request order
    $display("[%0d] 64 pipelined control reads", cycle);
    mark = n_retry;
    for (int i = 0; i < 64; i += 5) slverr_left[CTRL_AREA+'h1_0000+256*i] = 1 + i % 2;
    ctrl_stream("pipelined control reads", 64, CTRL_AREA + 'h1_0000, 1, ctrl_cycles);
    if (n_retry != mark + 19) fail($sformatf("control retries %0d, expected 19", n_retry - mark));
    if (errs.size() != 0) fail("pipelined control reads reported an error");
    errs.delete();

    // A burst that never answers
    make_runs(20, 2, 40, 0);
    run_length[9] = 20;
    make_runs_fix();
    hang_addr = chunk_addr(9, 1);
    hang_at[hang_addr] = 1;
    hang_release = 0;
    mark = n_stray;
    bad_job("timeout", 20, 2, 3000, ERR_RD_TIMEOUT, 9, 4);
    if (err_cycle > hang_ar_cycle + 3000 + 256 || err_cycle < hang_ar_cycle + 3000) begin
      fail($sformatf("timeout reported %0d cycles after the AR", err_cycle - hang_ar_cycle));
    end
    $display("[%0d] timeout reported %0d cycles after its AR", cycle, err_cycle - hang_ar_cycle);
    good_job("job with a stale ID still out", 40, 0, 40, 0, 3000);
    hang_release = 1;
    tick(1000);
    if (n_stray != mark + 4) fail($sformatf("late beats counted %0d, expected 4", n_stray - mark));
    hang_release = 0;
    good_job("job after the late beats", 40, 1, 40, 0);

    // A control read that never answers, then reads and a job long after it
    $display("[%0d] control read timeout", cycle);
    job.cfg.timeout <= 3000;
    hang_addr = CTRL_AREA + 'h8000;
    hang_at[hang_addr] = 1;
    mark = n_stray;
    beats_start = n_timeout;
    ctrl_read(hang_addr, 2, failed);
    tick(4);
    if (!failed) fail("control read that never answers did not fail");
    if (errs.size() != 1 || errs[0].unit != UNIT_READ || errs[0].code != ERR_RD_TIMEOUT ||
        errs[0].run != 0 || errs[0].offset != 0) begin
      fail("control read timeout not reported as RD_TIMEOUT on run 0");
    end else if (err_cycle > hang_ar_cycle + 3000 + CTRL_TAGS + 4 || err_cycle < hang_ar_cycle + 3000) begin
      fail($sformatf("control timeout reported %0d cycles after the AR", err_cycle - hang_ar_cycle
           ));
    end
    $display("[%0d] control timeout reported %0d cycles after its AR", cycle,
             err_cycle - hang_ar_cycle);
    errs.delete();
    tick(4000);
    ctrl_read(CTRL_AREA + 'h8100, 3, failed);
    if (failed) fail("control read after a control timeout failed");
    good_job("job with a stale control ID still out", 40, 2, 40, 0, 3000);
    if (n_timeout != beats_start + 1) begin
      fail($sformatf("timeouts counted %0d, expected 1", n_timeout - beats_start));
    end
    hang_release = 1;
    tick(1000);
    if (n_stray != mark + 2)
      fail($sformatf("late control beats counted %0d, expected 2", n_stray - mark));
    hang_release = 0;
    job.cfg.timeout <= 0;

    // Stray beats, which leave rd_idle high
    $display("[%0d] stray beats", cycle);
    wait_idle();
    mark = n_stray;
    stray_ids.push_back(3);
    stray_ids.push_back(100);
    stray_ids.push_back(127);
    for (int i = 0; i < 50; i++) begin
      tick();
      if (!job.rd_idle) fail($sformatf("rd_idle low %0d cycles into the stray beats", i));
    end
    if (n_stray != mark + 3) fail("stray beats not counted");

    // Single and double flips in the fetch state
    make_runs(16, 2, 40, 0);
    run_length[6] = 40;
    make_runs_fix();
    mark = n_corr;
    fork
      flip_state(6, 1);
    join_none
    good_job_prepared("single flip in the fetch state");
    if (n_corr == mark) fail("corrected fetch state not counted");
    make_runs(16, 2, 40, 0);
    run_length[6] = 40;
    make_runs_fix();
    mark = n_uncorr;
    fork
      flip_state(6, 2);
    join_none
    bad_job("double flip in the fetch state", 16, 2, 0, ERR_STATE_ECC, 6, 0);
    if (n_uncorr == mark) fail("uncorrectable fetch state not counted");


    // Reset in mid-traffic
    make_runs(200, 2, 40, 0);
    $display("[%0d] reset in mid-traffic", cycle);
    start_job(0);
    tick(1500);
    loads_halt = 1;
    while (loader_busy) tick();
    do_reset(5);
    tick(1);
    if (rready) fail("RREADY high at the first edge after a mid-traffic reset");
    tick(1);
    if (!rready) fail("RREADY low at the second edge after a mid-traffic reset");
    tick(10);
    wait_idle();
    loads_halt = 0;
    good_job("job after reset", 60, 2, 40, 0);

    // Beat rate with 128 bursts in flight
    lat_min = 500;
    lat_max = 500;
    r_gap_pct = 0;
    oldest_first = 1;
    ar_busy_pct = 0;
    stage_busy_pct = 0;
    refill_delay_max = 0;
    $display("[%0d] run table: 256 control reads of 4 beats, 500-cycle latency", cycle);
    ctrl_stream("run table", 256, CTRL_AREA + 'h10_0000, 0, ctrl_cycles);
    $display("MEASURE read_ctrl_table_cycles %0d cycles (1024 beats, 500-cycle latency)",
             ctrl_cycles);
    if (ctrl_cycles > 10000) fail("run table took more than 10000 cycles");

    for (int pass = 0; pass < 2; pass++) begin
      oldest_first = pass == 0;
      make_runs(1024, 2, 40, 0);
      for (int r = 0; r < 1024; r++) run_length[r] = 40;
      make_runs_fix();
      $display("[%0d] beat rate: 1024 runs of 40 64-byte entries, 500-cycle latency, %s", cycle,
               oldest_first ? "oldest ready burst first" : "random beat interleaving");
      beats_start = n_beat;
      start_job(0);
      while (n_beat < beats_start + 2000) tick();
      window_start = cycle;
      beats_start  = n_beat;
      loop_bursts = 0;
      loop_bus_sum = 0;
      loop_gap_sum = 0;
      loop_gap_max = 0;
      loop_rready_low = 0;
      loop_r_empty = 0;
      loop_on = 1;
      while (n_beat < beats_start + 30000) tick();
      loop_on = 0;
      $display("[%0d] %0d bursts, AR to RLAST %0.1f cycles, RLAST to next AR %0.3f (max %0d)",
               cycle, loop_bursts, real'(loop_bus_sum) / real'(loop_bursts),
               real'(loop_gap_sum) / real'(loop_bursts), loop_gap_max);
      $display("[%0d] RREADY low %0d cycles, RVALID low %0d cycles of %0d", cycle,
               loop_rready_low, loop_r_empty, cycle - window_start);
      if (real'(loop_gap_sum) / real'(loop_bursts) > 1.05) begin
        fail("ARIDs take more than one cycle from RLAST to the next AR");
      end
      if (oldest_first) begin
        $display("MEASURE read_beat_rate %0.4f beats/cycle (target >= 0.99, oldest ready burst first)",
                 real'(n_beat - beats_start) / real'(cycle - window_start));
      end else begin
        $display(
            "MEASURE read_beat_rate_interleaved %0.4f beats/cycle (target >= 0.99, random beat interleaving)",
            real'(n_beat - beats_start) / real'(cycle - window_start));
      end
      if (real'(n_beat - beats_start) / real'(cycle - window_start) < 0.99) begin
        fail("beat rate below 0.99");
      end
      if (loop_rready_low != 0) fail("RREADY low in steady state");
      while (runs_done < num_runs) tick();
      tick(20);
      if (job.in_count != exp_count || job.in_sum != exp_sum) fail("rate job totals");
      end_job(0);
    end

    // Double flip planted at the load of a resumed run with a seed-only read.
    // It runs last to leave the random stream of the rate passes unchanged.
    resume_table(2);
    mark = n_uncorr;
    fork
      plant_state_fault(9);
    join_none
    bad_job("double flip planted at the load of resumed run 9", 32, 2, 0, ERR_STATE_ECC, 9, 0);
    if (n_uncorr == mark) fail("planted fetch-state fault not counted");
    job.seed = '0;

    if (u_mem.ar_seen == 0) fail("no AR seen");
    if (errors == 0) begin
      $display("PASS tb_read seed %0d: %0d chunk events, %0d beats", seed, chunk_events, n_beat);
      $finish;
    end else begin
      $display("FAIL tb_read seed %0d: %0d errors", seed, errors);
      $fatal(1, "tb_read failed");
    end
  end

  // Recompute the totals after editing the run table
  task automatic make_runs_fix();
    byte unsigned data[];
    exp_count = 0;
    exp_sum   = '0;
    for (int r = 0; r < num_runs; r++) begin
      run_first[r]   = 0;
      run_arrived[r] = 0;
      for (int e = 0; e < run_length[r]; e++) begin
        entry_data(r, e, data);
        exp_count++;
        exp_sum += crc64_xz(data);
      end
    end
    foreach (prefix[r]) prefix[r] = 0;
    u_sink.clear();
  endtask

  // Every run with entries at or beyond its arrived count ends with its full length counted
  task automatic check_prefixes(string name);
    for (int r = 0; r < num_runs; r++) begin
      if (run_length[r] > run_arrived[r] && prefix[r] != run_length[r]) begin
        fail($sformatf("%s: run %0d counted prefix %0d, length %0d", name, r, prefix[r],
                       run_length[r]));
      end
    end
  endtask

  task automatic good_job_prepared(string name);
    $display("[%0d] %s", cycle, name);
    runs_done = 0;
    start_job(0);
    while (runs_done < num_runs && errs.size() == 0) tick();
    tick(20);
    if (errs.size() != 0) begin
      fail($sformatf("%s: unexpected error code %0h", name, errs[0].code));
      errs.delete();
    end
    if (job.in_count != exp_count || job.in_sum != exp_sum) begin
      fail($sformatf(
           "%s: totals %0d/%h, expected %0d/%h", name, job.in_count, job.in_sum, exp_count, exp_sum
           ));
    end
    check_prefixes(name);
    end_job(0);
    job.seed = '0;
  endtask

  // Start the input totals from a checkpoint's
  task automatic seed_totals();
    job.seed.valid = 1'b1;
    job.seed.in_count = {$urandom(), $urandom()} >> 20;
    job.seed.in_sum = {$urandom(), $urandom()};
    exp_count += job.seed.in_count;
    exp_sum += job.seed.in_sum;
  endtask

  // Recount the totals of a resume table after editing it
  task automatic recount();
    byte unsigned data[];
    exp_count = 0;
    exp_sum   = '0;
    for (int r = 0; r < num_runs; r++) begin
      for (int e = run_arrived[r]; e < run_length[r]; e++) begin
        entry_data(r, e, data);
        exp_count++;
        exp_sum += crc64_xz(data);
      end
    end
    foreach (prefix[r]) prefix[r] = 0;
    u_sink.clear();
  endtask

  // Resume table with every placement of the first entry and of the seed
  task automatic resume_table(int unsigned size);
    make_runs(32, size, 40, 1);
    for (int r = 0; r < 32; r++) begin
      run_length[r] = 12 + r % 20;
      case (r % 8)
        0: run_first[r] = 4;
        1: run_first[r] = 8;
        2: run_first[r] = 5;
        3: run_first[r] = 7;
        4: run_first[r] = run_length[r];
        5: run_first[r] = 0;
        6: run_first[r] = 1;
        default: run_first[r] = run_length[r] - 1;
      endcase
      run_arrived[r] = run_first[r] + (r % 3 == 0 ? 0 : $urandom_range(run_length[r] - run_first[r]));
    end
    recount();
    seed_totals();
  endtask

  // Load some runs of a finished job again, each as a new run with its own table entry
  task automatic reload_runs(string name, int unsigned count);
    byte unsigned data[];
    int unsigned picked[$];
    $display("[%0d] %s: %0d runs loaded again", cycle, name, count);
    for (int r = 0; r < num_runs && picked.size() < count; r += 1 + $urandom_range(2)) begin
      picked.push_back(r);
    end
    foreach (picked[i]) begin
      int unsigned r = picked[i];
      run_base[r] = RUN_AREA + longint'(r) * RUN_SPACING + 64'h8000;
      run_length[r] = $urandom_range(1, 24);
      run_first[r] = i % 3 == 1 && run_length[r] > 4 ? 4 : 0;
      run_arrived[r] = run_first[r];
      prefix[r] = 0;
      for (int e = run_arrived[r]; e < run_length[r]; e++) begin
        entry_data(r, e, data);
        exp_count++;
        exp_sum += crc64_xz(data);
      end
      u_sink.restart(r);
    end
    foreach (picked[i]) begin
      bit took;
      int unsigned r = picked[i];
      @(negedge clk);
      load.valid = 1'b1;
      load.run = LEVELS'(r);
      load.base = run_base[r][47:0];
      load.length = 30'(run_length[r]);
      load.first = 30'(run_first[r]);
      load.arrived = 30'(run_arrived[r]);
      do begin
        took = load.ready;
        @(negedge clk);
      end while (!took);
      load.valid = 1'b0;
    end
    while (runs_done < num_runs && errs.size() == 0) tick();
  endtask

  // Flip bits of a run's fetch state once its first chunk has gone out. The
  // flip goes straight into the RAM model through a hierarchical reference.
  task automatic flip_state(int unsigned run, int unsigned bits);
    while (!(arvalid && arready && longint'(araddr) == run_base[run])) tick();
    tick(2);
    u_dut.u_issue.u_state.g_model.mem[run][3] = ~u_dut.u_issue.u_state.g_model.mem[run][3];
    if (bits > 1) begin
      u_dut.u_issue.u_state.g_model.mem[run][77] = ~u_dut.u_issue.u_state.g_model.mem[run][77];
    end
  endtask

  // Flip two bits of a run's fetch state just after its load has written it,
  // at the negative edge so the RAM write of that edge cannot undo the flip
  task automatic plant_state_fault(int unsigned run);
    while (!job.start) tick();
    do tick(); while (!(u_dut.u_issue.u_state.we && u_dut.u_issue.u_state.waddr == LEVELS'(run)));
    @(negedge clk);
    u_dut.u_issue.u_state.g_model.mem[run][3] = ~u_dut.u_issue.u_state.g_model.mem[run][3];
    u_dut.u_issue.u_state.g_model.mem[run][77] = ~u_dut.u_issue.u_state.g_model.mem[run][77];
    $display("[%0d] planted a double flip in the fetch state of run %0d", cycle, run);
  endtask

endmodule
