// Write manager unit test

module tb_write_mgr;
  import ibs_pkg::*;

  localparam int unsigned WATCHDOG = 600000;
  localparam logic [AXI_ADDR_W-1:0] OUT_BASE = 48'h0000_1234_5600;
  localparam logic [AXI_ADDR_W-1:0] REC_BASE = 48'h0000_0800_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  ibs_job_if job ();
  ibs_wr_stream_if stream ();
  ibs_rec_wr_if rec ();
  ibs_err_if err ();
  evt_t evt;

  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic inject_valid = 1'b0;
  logic ckpt_line;
  logic ckpt_close;
  logic ckpt_commit;

  // Entries the checkpoint feed commits, summed burst by burst in issue order
  longint unsigned feed_open = 0;
  longint unsigned feed_bursts[$];
  longint unsigned feed_committed = 0;

  always @(posedge clk) begin
    if (job.start) begin
      feed_open = 0;
      feed_bursts.delete();
      feed_committed = 0;
    end else begin
      if (ckpt_line) feed_open += stream.count;
      if (ckpt_close) begin
        feed_bursts.push_back(feed_open);
        feed_open = 0;
      end
      if (ckpt_commit && feed_bursts.size() != 0) feed_committed += feed_bursts.pop_front();
    end
  end
  logic [AXI_ID_W-1:0] inject_id = '0;

  ibs_write_mgr dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .job             (job),
      .stream          (stream),
      .rec             (rec),
      .err             (err),
      .evt             (evt),
      .ckpt_line       (ckpt_line),
      .ckpt_close      (ckpt_close),
      .ckpt_commit     (ckpt_commit),
      .out_sum_settled (),
      .m_axi_wr_awid   (awid),
      .m_axi_wr_awaddr (awaddr),
      .m_axi_wr_awlen  (awlen),
      .m_axi_wr_awsize (awsize),
      .m_axi_wr_awburst(awburst),
      .m_axi_wr_awcache(awcache),
      .m_axi_wr_awprot (awprot),
      .m_axi_wr_awvalid(awvalid),
      .m_axi_wr_awready(awready),
      .m_axi_wr_wdata  (wdata),
      .m_axi_wr_wstrb  (wstrb),
      .m_axi_wr_wlast  (wlast),
      .m_axi_wr_wvalid (wvalid),
      .m_axi_wr_wready (wready),
      .m_axi_wr_bid    (inject_valid ? inject_id : bid),
      .m_axi_wr_bresp  (inject_valid ? RESP_OKAY : bresp),
      .m_axi_wr_bvalid (bvalid || inject_valid),
      .m_axi_wr_bready (bready)
  );

  always #5 clk = ~clk;

  logic [CRC_W-1:0] stream_sum;
  assign stream.sum = stream_sum;

  // Stop a hung test
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_write_mgr: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // Subordinate settings
  int aw_stall = 0;
  int w_stall = 0;
  int b_min = 2;
  int b_max = 40;
  int fail_burst = -1;
  logic [1:0] fail_resp = RESP_SLVERR;
  int fail_record = -1;
  int hold_burst = -1;
  int hold_record = -1;
  logic b_gate = 1'b1;

  // Written memory
  logic [7:0] mem[longint];

  // Accepted AWs waiting for their W beats. Records are written below OUT_BASE.
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    int beats;
    int serial;
    int index;
  } aw_t;

  // Bursts waiting for their B
  typedef struct {
    int ready_at;
    logic [1:0] resp;
    logic held;
    int serial;
    int index;
  } pend_t;

  aw_t aw_q[$];
  pend_t b_q[WR_IDS][$];
  int w_beat;
  int serial[2];
  int open_aws[2];
  int max_open[2];
  int ids_used[WR_IDS];
  int b_sent[WR_IDS];

  function automatic int class_of(input logic [AXI_ADDR_W-1:0] addr);
    return addr < OUT_BASE ? 1 : 0;
  endfunction

  function automatic int waiting(input int index);
    int n;
    n = 0;
    for (int i = 0; i < WR_IDS; i++) begin
      foreach (b_q[i][j]) n += int'(b_q[i][j].index == index);
    end
    return n;
  endfunction

  // Let every withheld B go
  task automatic release_held();
    for (int i = 0; i < WR_IDS; i++) begin
      foreach (b_q[i][j]) b_q[i][j].held = 1'b0;
    end
    hold_burst  = -1;
    hold_record = -1;
  endtask

  // Accept AW and W with random stalls
  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
    end else begin
      awready <= $urandom_range(99) >= aw_stall;
      wready  <= $urandom_range(99) >= w_stall;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_q.delete();
      for (int i = 0; i < WR_IDS; i++) b_q[i].delete();
      w_beat   = 0;
      open_aws = '{0, 0};
    end else begin
      if (awvalid && awready) begin
        aw_t aw;
        int  index;
        index = class_of(awaddr);
        aw.id = awid;
        aw.addr = awaddr;
        aw.beats = int'(awlen) + 1;
        aw.index = index;
        if (32'(awid) < WR_IDS) ids_used[awid]++;
        aw.serial = serial[index];
        serial[index]++;
        open_aws[index]++;
        if (open_aws[index] > max_open[index]) begin
          max_open[index] = open_aws[index];
        end
        if (32'(awid) >= WR_IDS || awsize != AXSIZE_64B || awburst != AXBURST_INCR
            || awcache != AXCACHE_NORMAL || awprot != AXPROT_DATA || awaddr[5:0] != 0) begin
          $display("ERROR AW attributes id %0d size %0d burst %0d cache %0d prot %0d addr %h",
                   awid, awsize, awburst, awcache, awprot, awaddr);
          errors++;
        end
        aw_q.push_back(aw);
      end
      if (wvalid && wready) begin
        if (aw_q.size() == 0) begin
          $display("ERROR W beat without an AW");
          errors++;
        end else begin
          for (int b = 0; b < AXI_STRB_W; b++) begin
            if (wstrb[b]) begin
              mem[longint'(aw_q[0].addr)+64*w_beat+b] = wdata[8*b+:8];
            end
          end
          if (wlast != (w_beat + 1 == aw_q[0].beats)) begin
            $display("ERROR WLAST %0b on beat %0d of %0d", wlast, w_beat, aw_q[0].beats);
            errors++;
          end
          if (wlast) begin
            pend_t p;
            int index;
            index = aw_q[0].index;
            p.ready_at = cycle + $urandom_range(b_max, b_min);
            p.resp = RESP_OKAY;
            if ((index == 0 && aw_q[0].serial == fail_burst)
                || (index == 1 && aw_q[0].serial == fail_record)) begin
              p.resp = index == 0 ? fail_resp : RESP_SLVERR;
            end
            p.held = (index == 0 && aw_q[0].serial == hold_burst)
                || (index == 1 && aw_q[0].serial == hold_record);
            p.serial = aw_q[0].serial;
            p.index = index;
            b_q[aw_q[0].id].push_back(p);
            void'(aw_q.pop_front());
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end
    end
  end

  // Answer in order per AWID, picking randomly among the IDs with a B due
  always @(posedge clk) begin
    if (!rst_n) begin
      bvalid <= 1'b0;
    end else if (!bvalid || bready) begin
      int ready[$];
      int pick;
      bvalid <= 1'b0;
      ready.delete();
      for (int i = 0; i < WR_IDS; i++) begin
        if (b_q[i].size() > 0 && !b_q[i][0].held && b_q[i][0].ready_at <= cycle
            && (b_gate || b_q[i][0].index == 1)) begin
          ready.push_back(i);
        end
      end
      if (ready.size() > 0) begin
        pick = ready[$urandom_range(ready.size() - 1)];
        bvalid <= 1'b1;
        bid <= AXI_ID_W'(pick);
        bresp <= b_q[pick][0].resp;
        open_aws[b_q[pick][0].index]--;
        b_sent[pick]++;
        void'(b_q[pick].pop_front());
      end
    end
  end

  // Time the W beats
  int w_first;
  int w_last;
  int w_beats;

  always @(posedge clk) begin
    if (rst_n && wvalid && wready) begin
      if (w_first < 0) begin
        w_first = cycle;
      end
      w_last = cycle;
      w_beats++;
    end
  end

  // Event and error counters
  int   n_err;
  int   n_timeout;
  int   n_stray;
  int   n_first;
  int   n_corr;
  int   n_done;
  int   n_rec_err;
  err_t last_err;
  int   n_fault;

  always @(posedge clk) begin
    if (rst_n) begin
      n_err += int'(evt.wr_err);
      n_timeout += int'(evt.wr_timeout);
      n_stray += int'(evt.wr_stray);
      n_first += int'(evt.first_aw);
      n_corr += int'(evt.out_corr);
      n_done += int'(rec.done);
      n_rec_err += int'(rec.err);
      if (err.err.valid) begin
        if (n_fault == 0) begin
          last_err = err.err;
        end
        n_fault++;
      end
      if (evt.in_order || evt.out_order || evt.out_entry || evt.rd_beat) begin
        $display("ERROR event bit outside the write manager");
        errors++;
      end
    end
  end

  task automatic clear_counts();
    n_err = 0;
    n_timeout = 0;
    n_stray = 0;
    n_first = 0;
    n_corr = 0;
    n_done = 0;
    n_rec_err = 0;
    n_fault = 0;
    last_err = '0;
  endtask

  // Lines of the current job
  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic [2:0] count;
    logic [CRC_W-1:0] sum;
    logic last;
    logic bad;
    logic [MAX_RUN_W-1:0] run;
    logic [RUN_LEN_W-1:0] offset;
  } line_t;

  line_t lines[$];
  int stream_gap = 0;
  logic stream_busy;

  task automatic make_lines(input int bursts, input int final_lines, input int bad_line);
    lines.delete();
    for (int b = 0; b < bursts; b++) begin
      int n;
      n = b == bursts - 1 ? final_lines : 4;
      for (int l = 0; l < n; l++) begin
        line_t x;
        for (int w = 0; w < AXI_DATA_W / 32; w++) begin
          x.data[32*w+:32] = $urandom;
        end
        x.count = 3'($urandom_range(4, 1));
        x.strb  = '1;
        if (b == bursts - 1 && l == n - 1) begin
          x.strb = {AXI_STRB_W{1'b1}} >> (16 * (4 - int'(x.count)));
        end
        x.sum  = {$urandom, $urandom};
        x.last = l == n - 1;
        x.run = MAX_RUN_W'($urandom);
        x.offset = RUN_LEN_W'($urandom);
        x.bad  = lines.size() == bad_line;
        lines.push_back(x);
      end
    end
  endtask

  task automatic send_lines(input logic with_eos);
    stream_busy = 1'b1;
    foreach (lines[i]) begin
      while ($urandom_range(
          99
      ) < stream_gap) begin
        stream.valid <= 1'b0;
        @(posedge clk);
      end
      stream.valid <= 1'b1;
      stream.data  <= lines[i].data;
      stream.strb  <= lines[i].strb;
      stream.count <= lines[i].count;
      stream_sum   <= lines[i].sum;
      stream.runs  <= '0;
      stream.offsets <= '0;
      stream.runs[0] <= lines[i].run;
      stream.offsets[0] <= lines[i].offset;
      stream.last  <= lines[i].last;
      stream.eos   <= 1'b0;
      stream.bad   <= lines[i].bad;
      @(negedge clk);
      while (!stream.ready) @(negedge clk);
      @(posedge clk);
    end
    stream.valid <= 1'b0;
    if (with_eos) begin
      stream.valid <= 1'b1;
      stream.eos   <= 1'b1;
      stream.count <= '0;
      stream.last  <= 1'b0;
      stream.bad   <= 1'b0;
      @(negedge clk);
      while (!stream.ready) @(negedge clk);
      @(posedge clk);
      stream.valid <= 1'b0;
      stream.eos   <= 1'b0;
    end
    stream_busy = 1'b0;
  endtask

  // Compare written bytes with the lines sent, for whole bursts below a limit
  task automatic check_memory(input logic [AXI_ADDR_W-1:0] base, input int upto_burst);
    int bad_bytes;
    bad_bytes = 0;
    foreach (lines[i]) begin
      if (i / 4 < upto_burst) begin
        for (int b = 0; b < AXI_STRB_W; b++) begin
          longint a;
          a = longint'(base) + 64 * i + b;
          if (lines[i].strb[b]) begin
            if (!mem.exists(a) || mem[a] != lines[i].data[8*b+:8]) begin
              bad_bytes++;
            end
          end else if (mem.exists(a)) begin
            bad_bytes++;
          end
        end
      end
    end
    if (bad_bytes != 0) begin
      $display("ERROR %0d output bytes differ", bad_bytes);
      errors++;
    end
  endtask

  // Expected totals of the first bursts
  task automatic totals(input int bursts, output logic [CNT_W-1:0] count,
                        output logic [CRC_W-1:0] sum);
    count = '0;
    sum   = '0;
    foreach (lines[i]) begin
      if (i / 4 < bursts) begin
        count += CNT_W'(lines[i].count);
        sum += lines[i].sum;
      end
    end
  endtask

  task automatic start_job(input logic [AXI_ADDR_W-1:0] base, input int timeout);
    @(posedge clk);
    job.cfg <= '0;
    job.cfg.opcode <= OP_MERGE;
    job.cfg.out_addr <= base;
    job.cfg.timeout <= 32'(timeout);
    job.start <= 1'b1;
    @(posedge clk);
    job.start <= 1'b0;
  endtask

  task automatic end_job();
    @(posedge clk);
    job.flush <= 1'b1;
    @(posedge clk);
    job.flush <= 1'b0;
    job.stop  <= 1'b0;
    @(posedge clk);
  endtask

  function automatic logic level(input int which);
    return which == 0 ? job.out_done : job.wr_idle;
  endfunction

  task automatic wait_for(input string what, input int which, input int limit);
    int n;
    n = 0;
    while (!level(
        which
    ) && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (!level(which)) begin
      $display("ERROR %s not seen within %0d cycles", what, limit);
      errors++;
    end
  endtask

  task automatic expect_equal(input string what, input longint seen, input longint want);
    if (seen != want) begin
      $display("ERROR %s is %0d, expected %0d", what, seen, want);
      errors++;
    end
  endtask

  // Check a burst fault against the run and offset of the burst's first line
  task automatic expect_first_entry(input int burst);
    int seen_bursts;
    int first;
    seen_bursts = 0;
    first = -1;
    foreach (lines[i]) begin
      if (seen_bursts == burst && first < 0) first = i;
      if (lines[i].last) seen_bursts++;
    end
    if (first < 0) begin
      $display("ERROR burst %0d is not among the lines sent", burst);
      errors++;
      return;
    end
    expect_equal("fault run", last_err.run, 32'(lines[first].run));
    expect_equal("fault offset", last_err.offset, 32'(lines[first].offset));
  endtask

  // Records driven on their own interface
  int   rec_sent;

  // Records go ahead of waiting output bursts, so at most the AW already on the bus passes one
  logic record_waiting = 1'b0;
  int   passed_by;

  always @(posedge clk) begin
    if (rst_n && awvalid && awready && record_waiting) begin
      if (class_of(awaddr) == 1) begin
        if (passed_by > 1) begin
          $display("ERROR %0d output bursts went ahead of a record", passed_by);
          errors++;
        end
        record_waiting = 1'b0;
      end else begin
        passed_by++;
      end
    end
  end

  // Record beats waiting for the driver, each with the idle cycles to leave in front of it
  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0] fill;
    int beat;
    int beats;
    int gap;
  } rec_beat_t;

  rec_beat_t rec_queue[$];
  int rec_gap = 0;
  int rec_beats_sent;

  // Drive records from a register, as the checkpoint writer and the record writer do. A beat is
  // held with stable fields until the write manager takes it, and the next beat follows in the
  // same cycle unless a gap is due.
  always @(posedge clk) begin
    if (!rst_n) begin
      rec.valid <= 1'b0;
      rec_queue.delete();
    end else begin
      if (rec.valid && rec.ready) begin
        rec_beats_sent++;
        void'(rec_queue.pop_front());
      end
      if (!rec.valid || rec.ready) begin
        if (rec_queue.size() > 0 && rec_queue[0].gap == 0) begin
          rec.valid <= 1'b1;
          rec.addr  <= rec_queue[0].addr;
          rec.beats <= 3'(rec_queue[0].beats);
          rec.last  <= rec_queue[0].beat == rec_queue[0].beats - 1;
          rec.strb  <= '1;
          rec.data  <= {AXI_STRB_W{rec_queue[0].fill + 8'(rec_queue[0].beat)}};
        end else begin
          rec.valid <= 1'b0;
          if (rec_queue.size() > 0) begin
            rec_queue[0].gap--;
          end
        end
      end
    end
  end

  // Queue a record, with random idle cycles before its beats when rec_gap is set
  task automatic queue_record(input logic [AXI_ADDR_W-1:0] addr, input int beats,
                              input logic [7:0] fill);
    record_waiting = 1'b1;
    passed_by = 0;
    for (int b = 0; b < beats; b++) begin
      rec_beat_t x;
      x.addr = addr;
      x.fill = fill;
      x.beat = b;
      x.beats = beats;
      x.gap = 0;
      while ($urandom_range(99) < rec_gap) x.gap++;
      rec_queue.push_back(x);
    end
    rec_sent++;
  endtask

  // Queue a record and return once its last beat has been taken
  task automatic send_record(input logic [AXI_ADDR_W-1:0] addr, input int beats,
                             input logic [7:0] fill);
    queue_record(addr, beats, fill);
    while (rec_queue.size() != 0) @(posedge clk);
  endtask

  function automatic int record_ok(input logic [AXI_ADDR_W-1:0] addr, input int beats,
                                   input logic [7:0] fill);
    for (int b = 0; b < beats; b++) begin
      for (int i = 0; i < AXI_STRB_W; i++) begin
        longint a;
        a = longint'(addr) + 64 * b + i;
        if (!mem.exists(a) || mem[a] != fill + 8'(b)) return 0;
      end
    end
    return 1;
  endfunction

  // Normal job with records mixed in
  task automatic normal_job(input int bursts, input int final_lines, input string name);
    logic [CNT_W-1:0] count;
    logic [CRC_W-1:0] sum;
    int records;
    $display("job %s: %0d bursts, final burst of %0d lines, AW stall %0d%%, W stall %0d%%", name,
             bursts, final_lines, aw_stall, w_stall);
    mem.delete();
    clear_counts();
    rec_sent = 0;
    make_lines(bursts, final_lines, -1);
    start_job(OUT_BASE, 100000);
    records = 0;
    fork
      send_lines(1'b1);
      begin
        for (int r = 0; r < 6; r++) begin
          repeat ($urandom_range(300, 20)) @(posedge clk);
          send_record(REC_BASE + 48'(256 * r), r % 4 + 1, 8'(16 * r));
          records++;
        end
      end
    join
    wait_for("out_done", 0, 20000);
    while (n_done < records) @(posedge clk);
    totals(bursts, count, sum);
    expect_equal("out_count", longint'(job.out_count), longint'(count));
    expect_equal("out_sum", longint'(job.out_sum), longint'(sum));
    expect_equal("checkpoint feed entries", longint'(feed_committed), longint'(count));
    expect_equal("first_aw events", n_first, 1);
    expect_equal("faults", n_fault, 0);
    check_memory(OUT_BASE, bursts);
    for (int r = 0; r < 6; r++) begin
      if (!record_ok(REC_BASE + 48'(256 * r), r % 4 + 1, 8'(16 * r))) begin
        $display("ERROR record %0d not written", r);
        errors++;
      end
    end
    wait_for("wr_idle", 1, 1000);
    end_job();
    $display("job %s done: %0d entries, %0d records", name, job.out_count, records);
  endtask

  // Flip bits of one stored data FIFO word right after its write, at the falling edges the
  // output page gives for planting faults
  localparam int unsigned WORD_DATA_LSB = 106;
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
        foreach (flip_bits[i]) begin
          dut.u_data.u_fifo.u_ram.g_model.mem[flip_addr][flip_bits[i]] ^= 1'b1;
        end
        flip_armed = 1'b0;
        flip_line  = -1;
      end
      if (dut.u_data.u_fifo.u_ram.we) begin
        if (pushes == flip_line) begin
          flip_addr  = int'(dut.u_data.u_fifo.u_ram.waddr);
          flip_armed = 1'b1;
        end
        pushes++;
      end
    end
  end

  // One or two flipped bits in the write manager's data FIFO
  task automatic data_flip_job(input string name, input int line, input int bits[$],
                               input bit uncorrectable, input bit place_lost = 1'b0);
    logic [CNT_W-1:0] count;
    logic [CRC_W-1:0] sum;
    int burst;
    int beat;
    $display("job %s: bits %p flipped in line %0d", name, bits, line);
    mem.delete();
    clear_counts();
    make_lines(20, 4, -1);
    flip_line = line;
    flip_bits = bits;
    start_job(OUT_BASE, 0);
    send_lines(1'b1);
    burst = line / 4;
    beat  = line % 4;
    if (!uncorrectable) begin
      wait_for("out_done", 0, 5000);
      totals(20, count, sum);
      expect_equal("out_count", longint'(job.out_count), longint'(count));
      expect_equal("out_sum", longint'(job.out_sum), longint'(sum));
      check_memory(OUT_BASE, 20);
      repeat (4) @(posedge clk);
      expect_equal("out_corr events", n_corr, 1);
      expect_equal("faults", n_fault, 0);
    end else begin
      repeat (600) @(posedge clk);
      totals(burst, count, sum);
      expect_equal("out_count", longint'(job.out_count), longint'(count));
      expect_equal("out_sum", longint'(job.out_sum), longint'(sum));
      expect_equal("checkpoint feed entries", longint'(feed_committed), longint'(count));
      expect_equal("faults", n_fault, 1);
      expect_equal("fault unit", last_err.unit, UNIT_WRITE);
      expect_equal("fault code", last_err.code, ERR_OUT_ECC);
      expect_equal("fault run", last_err.run, place_lost ? 32'hFFFF_FFFF : 32'(lines[line].run));
      expect_equal("fault offset", last_err.offset,
                   place_lost ? 32'hFFFF_FFFF : 32'(lines[line].offset));
      check_memory(OUT_BASE, burst);
      for (int l = burst * 4; l < lines.size(); l++) begin
        for (int b = 0; b < AXI_STRB_W; b++) begin
          longint a;
          a = longint'(OUT_BASE) + 64 * l + b;
          if (mem.exists(a) != (l < line && lines[l].strb[b])) begin
            $display("ERROR line %0d byte %0d written %0b", l, b, mem.exists(a));
            errors++;
            break;
          end
        end
      end
      if (job.out_done) begin
        $display("ERROR out_done after an uncorrectable word");
        errors++;
      end
      job.stop <= 1'b1;
      wait_for("wr_idle", 1, 2000);
    end
    end_job();
  endtask

  // ID holding the withheld B, or -1
  function automatic int held_id();
    for (int i = 0; i < WR_IDS; i++) begin
      foreach (b_q[i][j]) begin
        if (b_q[i][j].held) return i;
      end
    end
    return -1;
  endfunction

  // Record AWs seen on one ID
  int record_on_id[WR_IDS];

  always @(posedge clk) begin
    if (rst_n && awvalid && awready && class_of(awaddr) == 1 && 32'(awid) < WR_IDS) begin
      record_on_id[awid]++;
    end
  end

  // Fail the B of one output burst, optionally a final burst that only eos closes
  task automatic burst_fault_job(input int bursts, input int final_lines, input int burst,
                                 input logic [1:0] resp, input logic close_by_eos);
    logic [CNT_W-1:0] count;
    logic [CRC_W-1:0] sum;
    mem.delete();
    clear_counts();
    make_lines(bursts, final_lines, -1);
    if (close_by_eos) lines[lines.size()-1].last = 1'b0;
    fail_burst = serial[0] + burst;
    fail_resp = resp;
    start_job(OUT_BASE, 0);
    send_lines(1'b1);
    repeat (300) @(posedge clk);
    totals(burst, count, sum);
    expect_equal("out_count", longint'(job.out_count), longint'(count));
    expect_equal("wr_err events", n_err, 1);
    expect_equal("faults", n_fault, 1);
    expect_equal("fault unit", last_err.unit, UNIT_WRITE);
    expect_equal("fault code", last_err.code, ERR_WR_RESP);
    expect_first_entry(burst);
    job.stop <= 1'b1;
    wait_for("wr_idle", 1, 2000);
    end_job();
    fail_burst = -1;
    fail_resp  = RESP_SLVERR;
  endtask

  // An output B times out mid-job. Its late B and those queued behind it on the same ID come
  // back while the checkpoint records are in flight and must not answer them.
  task automatic late_in_drain();
    logic [CNT_W-1:0] count;
    logic [CRC_W-1:0] sum;
    int id;
    int behind;
    mem.delete();
    clear_counts();
    b_min = 2;
    b_max = 20;
    make_lines(30, 4, -1);
    hold_burst = serial[0] + 12;
    start_job(OUT_BASE, 400);
    fork
      send_lines(1'b1);
      while (n_timeout == 0) @(posedge clk);
    join_any
    while (n_timeout == 0) @(posedge clk);
    wait fork;
    id = held_id();
    if (id < 0) begin
      $display("ERROR no withheld B at the time-out");
      errors++;
      id = 0;
    end
    expect_equal("fault code", last_err.code, ERR_WR_TIMEOUT);
    expect_first_entry(12);
    job.stop <= 1'b1;
    wait_for("wr_idle after the time-out", 1, 400);
    totals(12, count, sum);
    expect_equal("out_count", longint'(job.out_count), longint'(count));
    expect_equal("out_sum", longint'(job.out_sum), longint'(sum));
    expect_equal("checkpoint feed entries", longint'(feed_committed), longint'(count));
    record_on_id[id] = 0;
    b_min = 100;
    b_max = 100;
    fork
      begin
        send_record(REC_BASE + 48'h3000, 4, 8'h30);
        send_record(REC_BASE + 48'h3100, 4, 8'h40);
        send_record(REC_BASE + 48'h3200, 1, 8'h50);
        send_record(REC_BASE + 48'h3300, 1, 8'h60);
      end
      begin
        repeat (20) @(posedge clk);
        behind = b_q[id].size();
        $display("releasing %0d B responses on retired ID %0d", behind, id);
        release_held();
      end
    join
    while (n_done + n_rec_err < 4) @(posedge clk);
    while (waiting(0) != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    expect_equal("checkpoint records done", n_done, 4);
    expect_equal("checkpoint record errors", n_rec_err, 0);
    expect_equal("records on the retired ID", record_on_id[id], 0);
    expect_equal("wr_stray events", n_stray, behind);
    expect_equal("out_count after the late B", longint'(job.out_count), longint'(count));
    expect_equal("faults", n_fault, 1);
    if (!record_ok(REC_BASE + 48'h3000, 4, 8'h30) || !record_ok(REC_BASE + 48'h3200, 1, 8'h50))
    begin
      $display("ERROR checkpoint records not written");
      errors++;
    end
    wait_for("wr_idle after the records", 1, 400);
    end_job();
    b_min = 2;
    b_max = 20;

    // The next job runs, and the ID that came back can be used again
    normal_job(8, 2, "after_late_drain");
  endtask

  // Each job loses one B for good, so every job retires the ID it used
  task automatic retire_all_ids();
    int used[WR_IDS];
    int records_before;
    for (int n = 0; n < WR_IDS; n++) begin
      mem.delete();
      clear_counts();
      make_lines(5, 4, -1);
      hold_burst = serial[0] + 2;
      used = ids_used;
      start_job(OUT_BASE, 300);
      send_lines(1'b1);
      while (n_timeout == 0) @(posedge clk);
      job.stop <= 1'b1;
      wait_for("wr_idle after the time-out", 1, 400);
      expect_equal("IDs used by the job", count_changed(used), 1);
      expect_equal("wr_ids_retired", job.wr_ids_retired, n == WR_IDS - 1);
      end_job();
    end

    // With no ID left, a record fails at once and nothing reaches the bus
    clear_counts();
    records_before = serial[1];
    send_record(REC_BASE + 48'h4000, 2, 8'h70);
    repeat (20) @(posedge clk);
    expect_equal("record errors with every ID retired", n_rec_err, 1);
    expect_equal("record AWs with every ID retired", serial[1] - records_before, 0);
    expect_equal("wr_ids_retired after the release", job.wr_ids_retired, 1);
    release_held();
    repeat (400) @(posedge clk);
    expect_equal("wr_ids_retired until reset", job.wr_ids_retired, 1);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    expect_equal("wr_ids_retired after reset", job.wr_ids_retired, 0);
    normal_job(6, 4, "after_all_retired");
  endtask

  function automatic int count_changed(input int used[WR_IDS]);
    int n;
    n = 0;
    for (int i = 0; i < WR_IDS; i++) n += int'(ids_used[i] != used[i]);
    return n;
  endfunction

  initial begin
    logic [CNT_W-1:0] count;
    logic [CRC_W-1:0] sum;
    int outstanding_seen;
    int drain_start;
    real w_rate;
    int drain_cycles;

    void'($urandom(32'd7));
    job.start = 1'b0;
    job.stop = 1'b0;
    job.flush = 1'b0;
    job.cfg = '0;
    stream.valid = 1'b0;
    stream.eos = 1'b0;
    rec.valid = 1'b0;
    serial = '{0, 0};
    max_open = '{0, 0};
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Send a B and an end marker as reset ends, then a record. BREADY is a
    // register and rises one edge later than the stream READY.
    $display("checking transfers in the first cycles after reset");
    inject_valid <= 1'b1;
    inject_id <= '0;
    stream.valid <= 1'b1;
    stream.eos <= 1'b1;
    clear_counts();
    @(posedge clk);
    if (bready || !stream.ready) begin
      $display("ERROR BREADY high or stream not ready at the first edge after reset");
      errors++;
    end
    stream.valid <= 1'b0;
    stream.eos   <= 1'b0;
    @(posedge clk);
    if (!bready) begin
      $display("ERROR BREADY low at the second edge after reset");
      errors++;
    end
    inject_valid <= 1'b0;
    send_record(REC_BASE + 48'h1000, 1, 8'h5A);
    repeat (60) @(posedge clk);
    expect_equal("stray B after reset", n_stray, 1);
    expect_equal("record after reset", n_done, 1);
    wait_for("wr_idle after reset", 1, 100);

    $display("checking ready subordinate");
    normal_job(40, 4, "ready");

    $display("checking the W rate with a ready subordinate");
    mem.delete();
    clear_counts();
    make_lines(500, 4, -1);
    start_job(OUT_BASE, 0);
    w_first = -1;
    w_beats = 0;
    send_lines(1'b1);
    wait_for("out_done", 0, 5000);
    w_rate = real'(w_beats - 1) / real'(w_last - w_first);
    $display("MEASURE wr_beat_rate %0.4f beats/cycle (target >= 0.99)", w_rate);
    if (w_rate < 0.99) begin
      $display("ERROR W rate below target");
      errors++;
    end
    end_job();

    $display("checking back-to-back 4-beat records with a ready subordinate");
    clear_counts();
    w_first = -1;
    w_beats = 0;
    for (int r = 0; r < 32; r++) begin
      queue_record(REC_BASE + 48'h8000 + 48'(256 * r), 4, 8'(r));
    end
    for (int n = 0; n < 2000 && n_done < 32; n++) @(posedge clk);
    expect_equal("back-to-back records done", n_done, 32);
    $display("MEASURE wr_record_beat_cycles %0d for %0d beats (target %0d)",
             w_last - w_first + 1, w_beats, w_beats);
    if (w_last - w_first + 1 != w_beats) begin
      $display("ERROR record beats left W idle");
      errors++;
    end
    for (int r = 0; r < 32; r++) begin
      if (!record_ok(REC_BASE + 48'h8000 + 48'(256 * r), 4, 8'(r))) begin
        $display("ERROR back-to-back record %0d not written", r);
        errors++;
      end
    end
    wait_for("wr_idle after back-to-back records", 1, 200);

    $display("checking queued records of 1 to 4 beats with random gaps");
    clear_counts();
    mem.delete();
    rec_gap = 30;
    w_stall = 20;
    for (int r = 0; r < 32; r++) begin
      queue_record(REC_BASE + 48'h8000 + 48'(256 * r), r % 4 + 1, 8'(r + 64));
    end
    for (int n = 0; n < 4000 && n_done < 32; n++) @(posedge clk);
    expect_equal("records with gaps done", n_done, 32);
    for (int r = 0; r < 32; r++) begin
      if (!record_ok(REC_BASE + 48'h8000 + 48'(256 * r), r % 4 + 1, 8'(r + 64))) begin
        $display("ERROR record %0d with gaps not written", r);
        errors++;
      end
    end
    rec_gap = 0;
    w_stall = 0;
    wait_for("wr_idle after records with gaps", 1, 200);

    $display("checking random AWREADY, WREADY and B latency");
    aw_stall = 40;
    w_stall = 30;
    b_max = 300;
    stream_gap = 20;
    normal_job(60, 3, "random");
    normal_job(9, 1, "short");
    aw_stall = 0;
    w_stall = 0;
    stream_gap = 0;

    $display("checking a fin-only stream");
    mem.delete();
    clear_counts();
    lines.delete();
    start_job(OUT_BASE, 0);
    send_lines(1'b1);
    wait_for("out_done", 0, 200);
    expect_equal("out_count", longint'(job.out_count), 0);
    expect_equal("first_aw events", n_first, 0);
    end_job();

    $display("checking 128 outstanding bursts");
    mem.delete();
    clear_counts();
    b_gate = 1'b0;
    b_min = 2;
    b_max = 10;
    max_open = '{0, 0};
    make_lines(200, 4, -1);
    start_job(OUT_BASE, 0);
    fork
      send_lines(1'b1);
      begin
        while (open_aws[0] < int'(WR_OUTSTANDING)) @(posedge clk);
        repeat (300) @(posedge clk);
        outstanding_seen = open_aws[0];
        b_gate = 1'b1;
      end
    join
    expect_equal("outstanding bursts held", outstanding_seen, WR_OUTSTANDING);
    expect_equal("most outstanding", max_open[0], WR_OUTSTANDING);
    wait_for("out_done", 0, 20000);
    totals(200, count, sum);
    expect_equal("out_count", longint'(job.out_count), longint'(count));
    check_memory(OUT_BASE, 200);
    end_job();

    $display("checking the drain of 128 outstanding bursts after a stop");
    mem.delete();
    clear_counts();
    b_gate = 1'b0;
    b_min  = 1;
    b_max  = 1;
    make_lines(128, 4, -1);
    start_job(OUT_BASE, 0);
    send_lines(1'b0);
    while (open_aws[0] < int'(WR_OUTSTANDING) || waiting(0) < int'(WR_OUTSTANDING)) begin
      @(posedge clk);
    end
    job.stop <= 1'b1;
    @(posedge clk);
    drain_start = cycle;
    b_gate = 1'b1;
    wait_for("wr_idle", 1, 2000);
    drain_cycles = cycle - drain_start;
    $display("MEASURE wr_drain_128 %0d cycles (target <= 144)", drain_cycles);
    if (drain_cycles > 144) begin
      $display("ERROR drain of 128 B responses took %0d cycles", drain_cycles);
      errors++;
    end
    totals(128, count, sum);
    expect_equal("out_count", longint'(job.out_count), longint'(count));
    end_job();
    b_min = 2;
    b_max = 10;

    $display("checking a SLVERR B");
    mem.delete();
    clear_counts();
    b_max = 100;
    make_lines(30, 4, -1);
    fail_burst = serial[0] + 12;
    start_job(OUT_BASE, 0);
    send_lines(1'b1);
    repeat (600) @(posedge clk);
    totals(12, count, sum);
    expect_equal("out_count", longint'(job.out_count), longint'(count));
    expect_equal("out_sum", longint'(job.out_sum), longint'(sum));
    expect_equal("wr_err events", n_err, 1);
    expect_equal("fault unit", last_err.unit, UNIT_WRITE);
    expect_equal("fault code", last_err.code, ERR_WR_RESP);
    expect_first_entry(12);
    if (job.out_done) begin
      $display("ERROR out_done after a failed burst");
      errors++;
    end
    job.stop <= 1'b1;
    wait_for("wr_idle", 1, 2000);
    end_job();
    fail_burst = -1;

    $display("checking DECERR on a final burst of one line");
    burst_fault_job(6, 1, 5, RESP_DECERR, 1'b0);
    $display("checking DECERR on a final burst closed by eos");
    burst_fault_job(9, 3, 8, RESP_DECERR, 1'b1);
    $display("checking SLVERR on the first burst");
    burst_fault_job(9, 2, 0, RESP_SLVERR, 1'b0);

    $display("checking a bad line");
    mem.delete();
    clear_counts();
    make_lines(20, 4, 4 * 7 + 2);
    start_job(OUT_BASE, 0);
    send_lines(1'b1);
    repeat (400) @(posedge clk);
    totals(7, count, sum);
    expect_equal("out_count", longint'(job.out_count), longint'(count));
    check_memory(OUT_BASE, 7);
    if (mem.exists(longint'(OUT_BASE) + 256 * 7)) begin
      $display("ERROR burst with the bad line was written");
      errors++;
    end
    if (job.out_done) begin
      $display("ERROR out_done after a bad line");
      errors++;
    end
    job.stop <= 1'b1;
    wait_for("wr_idle", 1, 2000);
    end_job();

    $display("checking a B that never answers");
    mem.delete();
    clear_counts();
    b_max = 20;
    make_lines(10, 4, -1);
    hold_burst = serial[0] + 9;
    start_job(OUT_BASE, 500);
    send_lines(1'b1);
    repeat (1000) @(posedge clk);
    totals(9, count, sum);
    expect_equal("out_count", longint'(job.out_count), longint'(count));
    expect_equal("wr_timeout events", n_timeout, 1);
    expect_equal("fault unit", last_err.unit, UNIT_WRITE);
    expect_equal("fault code", last_err.code, ERR_WR_TIMEOUT);
    expect_first_entry(9);
    job.stop <= 1'b1;
    wait_for("wr_idle with a stale burst", 1, 100);
    end_job();

    $display("checking the late B against the next job");
    clear_counts();
    mem.delete();
    make_lines(6, 2, -1);
    start_job(OUT_BASE + 48'h10_0000, 500);
    fork
      send_lines(1'b1);
      begin
        repeat (50) @(posedge clk);
        release_held();
      end
    join
    wait_for("out_done", 0, 5000);
    while (waiting(0) != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    totals(6, count, sum);
    expect_equal("out_count", longint'(job.out_count), longint'(count));
    expect_equal("out_sum", longint'(job.out_sum), longint'(sum));
    expect_equal("wr_stray events", n_stray, 1);
    expect_equal("faults", n_fault, 0);
    check_memory(OUT_BASE + 48'h10_0000, 6);
    end_job();

    $display("checking records after a stop and a record error");
    clear_counts();
    job.stop <= 1'b1;
    fail_record = serial[1] + 1;
    send_record(REC_BASE, 1, 8'hA0);
    send_record(REC_BASE + 64, 4, 8'hB0);
    send_record(REC_BASE + 320, 2, 8'hC0);
    repeat (200) @(posedge clk);
    expect_equal("records done", n_done, 2);
    expect_equal("record errors", n_rec_err, 1);
    expect_equal("wr_err events", n_err, 1);
    expect_equal("faults", n_fault, 0);
    fail_record = -1;
    job.stop <= 1'b0;

    $display("checking a record B that never answers");
    clear_counts();
    start_job(OUT_BASE, 300);
    lines.delete();
    send_lines(1'b1);
    hold_record = serial[1];
    send_record(REC_BASE + 48'h2000, 2, 8'hD0);
    repeat (600) @(posedge clk);
    expect_equal("record errors", n_rec_err, 1);
    expect_equal("wr_timeout events", n_timeout, 1);
    expect_equal("faults", n_fault, 0);
    wait_for("wr_idle with a stale record", 1, 100);
    release_held();
    send_record(REC_BASE + 48'h2100, 1, 8'hE0);
    repeat (100) @(posedge clk);
    expect_equal("wr_stray events", n_stray, 1);
    expect_equal("records done", n_done, 1);
    expect_equal("record errors", n_rec_err, 1);
    end_job();

    $display("checking a late B that arrives while the checkpoint is written");
    late_in_drain();

    $display("checking that a job whose B never comes retires one ID at a time");
    retire_all_ids();

    $display("checking bit flips in the data FIFO");
    b_min = 2;
    b_max = 40;
    data_flip_job("single", 29, '{WORD_DATA_LSB + 300}, 1'b0);
    data_flip_job("two_groups", 13, '{5, WORD_DATA_LSB + 400}, 1'b0);
    data_flip_job("double", 30, '{WORD_DATA_LSB + 200, WORD_DATA_LSB + 201}, 1'b1);
    data_flip_job("double_first_beat", 44, '{WORD_DATA_LSB + 30, WORD_DATA_LSB + 37}, 1'b1);
    data_flip_job("double_place", 50, '{3, 40}, 1'b1, 1'b1);

    $display("checking reset in mid-traffic");
    mem.delete();
    clear_counts();
    b_max = 200;
    aw_stall = 30;
    make_lines(50, 4, -1);
    start_job(OUT_BASE, 0);
    fork
      begin
        send_lines(1'b1);
      end
      begin
        repeat (150) @(posedge clk);
        rst_n <= 1'b0;
      end
    join_any
    disable fork;
    stream.valid <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    inject_valid <= 1'b1;
    inject_id <= AXI_ID_W'(1);
    do @(posedge clk); while (!bready);
    inject_valid <= 1'b0;
    repeat (3) @(posedge clk);
    expect_equal("stray B after reset", n_stray, 1);
    aw_stall = 0;
    normal_job(12, 4, "after_reset");

    if (errors == 0) begin
      $display("PASS tb_write_mgr");
    end else begin
      $display("FAIL tb_write_mgr: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
