// Output assembler unit test

module tb_out_asm;
  import ibs_pkg::*;

  localparam int unsigned LEVELS = 12;
  localparam int unsigned KEY_W = 132;
  localparam int unsigned WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  ibs_job_if job ();
  ibs_tree_out_if #(
      .RUN_W(LEVELS),
      .KEY_W(KEY_W)
  ) tree ();
  ibs_payload_rd_if #(.RUN_W(LEVELS)) pay ();
  ibs_wr_stream_if line ();
  ibs_err_if err ();
  evt_t evt;

  // Run-formation payload lookups are not exercised here
  ibs_rf_tag_if #(.RUN_W(LEVELS)) tag ();

  assign tag.rsp_valid = 1'b0;
  assign tag.rsp_run   = '0;
  assign tag.rsp_half  = 1'b0;
  assign tag.rsp_slot  = '0;
  assign tag.rsp_err   = 1'b0;

  ibs_out_asm #(
      .LEVELS(LEVELS),
      .KEY_W (KEY_W)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job),
      .tree (tree),
      .pay  (pay),
      .tag  (tag),
      .line (line),
      .err  (err),
      .evt  (evt)
  );

  always #5 clk = ~clk;

  // Stop a hung test
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_out_asm: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // Test settings, set per job
  logic [1:0] esz;
  int total;
  int tree_gap;
  int tree_lat = 8;
  int sink_stall;
  int bad_entry;
  int unsigned data_seed;

  // Entries in output order
  logic [LEVELS-1:0] entry_run[$];
  logic [TAG_W-1:0] entry_tag[$];
  logic [KEY_W-1:0] entry_key[$];
  logic [RUN_LEN_W-1:0] entry_offset[$];
  logic entry_eot[$];
  int tile_size;

  // Payload byte of a staging word
  function automatic logic [7:0] word_byte(logic [LEVELS-1:0] run, logic half, int b);
    int unsigned h;
    h = data_seed ^ (32'(run) * 32'h9E37_79B1) ^ (32'(half) * 32'h85EB_CA6B) ^ (b * 32'hC2B2_AE35);
    h = h ^ (h >> 15);
    h = h * 32'h2C1B_3C6D;
    h = h ^ (h >> 12);
    return h[7:0];
  endfunction

  // Behavioural tree: entries appear tree_lat cycles after their grant
  int   grant_time[$];
  int   sent;
  logic feeding;

  always @(posedge clk) begin
    if (!rst_n || job.flush) begin
      tree.valid <= 1'b0;
      grant_time.delete();
    end else begin
      tree.valid <= 1'b0;
      tree.fin   <= 1'b0;
      tree.eot   <= 1'b0;
      tree.key   <= '0;
      if (tree.req) begin
        grant_time.push_back(cycle);
      end
      if (feeding && sent <= total && grant_time.size() > 0
          && grant_time[0] + tree_lat <= cycle && $urandom_range(
              99
          ) >= tree_gap) begin
        void'(grant_time.pop_front());
        tree.valid <= 1'b1;
        if (sent == total) begin
          tree.fin <= 1'b1;
          tree.run <= '0;
          tree.tag <= '0;
        end else begin
          tree.run <= entry_run[sent];
          tree.tag <= entry_tag[sent];
          tree.key <= entry_key[sent];
          tree.eot <= entry_eot[sent];
        end
        sent <= sent + 1;
      end
    end
  end

  // Behavioural staging: the word of the requested half, PAYLOAD_RD_LAT cycles later
  logic [PAYLOAD_RD_LAT-2:0] req_valid_q;
  logic [LEVELS-1:0] req_run_q[PAYLOAD_RD_LAT-1];
  logic [TAG_W-1:0] req_tag_q[PAYLOAD_RD_LAT-1];
  int req_index_q[PAYLOAD_RD_LAT-1];
  int requested;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_q <= '0;
      pay.rsp_valid <= 1'b0;
      requested <= 0;
    end else begin
      req_valid_q <= {req_valid_q[PAYLOAD_RD_LAT-3:0], pay.req_valid};
      req_run_q[0] <= pay.req_run;
      req_tag_q[0] <= pay.req_tag;
      req_index_q[0] <= requested;
      for (int i = 1; i < PAYLOAD_RD_LAT - 1; i++) begin
        req_run_q[i]   <= req_run_q[i-1];
        req_tag_q[i]   <= req_tag_q[i-1];
        req_index_q[i] <= req_index_q[i-1];
      end
      pay.rsp_valid <= req_valid_q[PAYLOAD_RD_LAT-2];
      for (int b = 0; b < 64; b++) begin
        pay.rsp_data[8*b+:8] <=
            word_byte(req_run_q[PAYLOAD_RD_LAT-2], req_tag_q[PAYLOAD_RD_LAT-2][2], b);
      end
      pay.rsp_err <= 1'b0;
      pay.rsp_offset <= entry_offset[req_index_q[PAYLOAD_RD_LAT-2]];
      if (req_valid_q[PAYLOAD_RD_LAT-2] && req_index_q[PAYLOAD_RD_LAT-2] == bad_entry) begin
        pay.rsp_err <= 1'b1;
      end
      if (pay.req_valid) begin
        if (requested >= total || pay.req_run != entry_run[requested]
            || pay.req_tag != entry_tag[requested]) begin
          $display("ERROR payload request %0d names run %0d tag %0d", requested, pay.req_run,
                   pay.req_tag);
          errors++;
        end
        requested <= requested + 1;
      end
    end
  end

  // Line sink with random stalls, checking every field
  int line_index;
  int checked;
  int eos_count;
  int first_pop;
  int first_count;
  int last_pop;

  always @(posedge clk) begin
    if (!rst_n) begin
      line.ready <= 1'b0;
    end else begin
      line.ready <= $urandom_range(99) >= sink_stall;
    end
  end

  always @(posedge clk) begin
    if (rst_n && line.valid && line.ready) begin
      if (line.eos) begin
        eos_count++;
        if (checked != total) begin
          $display("ERROR eos after %0d of %0d entries", checked, total);
          errors++;
        end
      end else begin
        check_line();
      end
      if (first_pop < 0) begin
        first_pop   = cycle;
        first_count = int'(line.count);
      end
      last_pop = cycle;
    end
  end

  task automatic check_line();
    int per_line;
    int bytes;
    int expected_count;
    logic expected_bad;
    logic [AXI_STRB_W-1:0] expected_strb;
    per_line = int'(entries_per_beat(esz));
    bytes = int'(entry_bytes(esz));
    expected_count = total - checked < per_line ? total - checked : per_line;
    expected_bad = 1'b0;
    expected_strb = '0;
    if (int'(line.count) != expected_count) begin
      $display("ERROR line %0d holds %0d entries, expected %0d", line_index, line.count,
               expected_count);
      errors++;
      expected_count = int'(line.count);
    end
    for (int e = 0; e < expected_count && checked + e < total; e++) begin
      int n;
      int slot;
      n = checked + e;
      slot = esz == ESZ_16 ? int'(entry_tag[n][1:0]) : esz == ESZ_32 ? int'(entry_tag[n][0]) : 0;
      for (int b = 0; b < bytes; b++) begin
        logic [7:0] want;
        want = word_byte(entry_run[n], entry_tag[n][2], slot * bytes + b);
        expected_strb[e*bytes+b] = 1'b1;
        if (line.data[8*(e*bytes+b)+:8] !== want) begin
          $display("ERROR line %0d entry %0d byte %0d is %h, expected %h", line_index, e, b,
                   line.data[8*(e*bytes+b)+:8], want);
          errors++;
          break;
        end
      end
      if (line.runs[e] != MAX_RUN_W'(entry_run[n])) begin
        $display("ERROR line %0d entry %0d run %0d, expected %0d", line_index, e, line.runs[e],
                 entry_run[n]);
        errors++;
      end
      if (line.offsets[e] != entry_offset[n]) begin
        $display("ERROR line %0d entry %0d offset %0d, expected %0d", line_index, e,
                 line.offsets[e], entry_offset[n]);
        errors++;
      end
      if (e == expected_count - 1 && line.key != KEY_W_DEF'(entry_key[n])) begin
        $display("ERROR line %0d key %h, expected %h", line_index, line.key, entry_key[n]);
        errors++;
      end
      if (e == expected_count - 1 && line.eot != entry_eot[n]) begin
        $display("ERROR line %0d tile end %0b, expected %0b", line_index, line.eot, entry_eot[n]);
        errors++;
      end
      if (n == bad_entry) begin
        expected_bad = 1'b1;
      end
    end
    if (line.strb != expected_strb) begin
      $display("ERROR line %0d strobes %h, expected %h", line_index, line.strb, expected_strb);
      errors++;
    end
    if (line.bad != expected_bad) begin
      $display("ERROR line %0d bad %0b, expected %0b", line_index, line.bad, expected_bad);
      errors++;
    end
    checked += expected_count;
    if (line.last != (line_index % 4 == 3 || checked == total)) begin
      $display("ERROR line %0d last %0b", line_index, line.last);
      errors++;
    end
    line_index++;
  endtask

  // Count entries taken from the tree
  int taken;
  always @(posedge clk) begin
    if (rst_n && evt.out_entry) begin
      taken++;
    end
  end

  task automatic run_job(input logic [1:0] size, input int entries, input int gap, input int stall,
                         input int bad, input string name, input string measure);
    int start_cycle;
    esz = size;
    total = entries;
    tree_gap = gap;
    sink_stall = stall;
    bad_entry = bad;
    data_seed = $urandom;
    entry_run.delete();
    entry_tag.delete();
    entry_key.delete();
    entry_offset.delete();
    entry_eot.delete();
    for (int i = 0; i < entries; i++) begin
      entry_run.push_back(LEVELS'($urandom));
      entry_tag.push_back(TAG_W'($urandom_range(7)));
      entry_key.push_back({4'($urandom), 64'({$urandom, $urandom}), 64'({$urandom, $urandom})});
      entry_offset.push_back(RUN_LEN_W'($urandom));
      entry_eot.push_back(tile_size > 0 && (i % tile_size == tile_size - 1 || i == total - 1));
    end
    line_index = 0;
    checked = 0;
    first_pop = -1;
    eos_count = 0;
    taken = 0;
    requested = 0;
    sent = 0;
    $display("job %s: %0d entries of %0d bytes, tree latency %0d, gaps %0d%%, sink stalls %0d%%",
             name, entries, entry_bytes(size), tree_lat, gap, stall);

    @(posedge clk);
    job.cfg <= '0;
    job.cfg.esz <= size;
    job.cfg.opcode <= OP_MERGE;
    job.start <= 1'b1;
    @(posedge clk);
    job.start <= 1'b0;
    feeding   <= 1'b1;
    start_cycle = cycle;
    while (eos_count == 0) begin
      @(posedge clk);
    end
    feeding <= 1'b0;
    repeat (4) @(posedge clk);
    wait (job.out_idle);
    if (checked != total || eos_count != 1 || taken != total) begin
      $display("ERROR job %s: %0d entries checked, %0d eos, %0d taken", name, checked, eos_count,
               taken);
      errors++;
    end
    if (measure != "") begin
      real rate;
      rate = real'(total - first_count) / real'(last_pop - first_pop);
      $display("MEASURE %s %0.4f entries/cycle (target >= 0.99)", measure, rate);
      if (rate < 0.99) begin
        $display("ERROR %s below target", measure);
        errors++;
      end
    end
    job.flush <= 1'b1;
    @(posedge clk);
    job.flush <= 1'b0;
    @(posedge clk);
    $display("job %s done at cycle %0d, %0d lines", name, cycle - start_cycle, line_index);
  endtask

  // Stop in the middle and check the unit drains
  task automatic stop_job();
    int wait_cycles;
    esz = ESZ_64;
    total = 3000;
    tree_gap = 0;
    sink_stall = 50;
    bad_entry = -1;
    data_seed = $urandom;
    entry_run.delete();
    entry_tag.delete();
    entry_key.delete();
    entry_offset.delete();
    entry_eot.delete();
    for (int i = 0; i < total; i++) begin
      entry_run.push_back(LEVELS'($urandom));
      entry_tag.push_back(TAG_W'($urandom_range(7)));
      entry_key.push_back({4'($urandom), 64'({$urandom, $urandom}), 64'({$urandom, $urandom})});
      entry_offset.push_back(RUN_LEN_W'($urandom));
      entry_eot.push_back(tile_size > 0 && (i % tile_size == tile_size - 1 || i == total - 1));
    end
    line_index = 0;
    checked = 0;
    requested = 0;
    sent = 0;
    $display("job stop: stop after 200 cycles of a 3000-entry job");
    @(posedge clk);
    job.cfg <= '0;
    job.cfg.esz <= ESZ_64;
    job.start <= 1'b1;
    @(posedge clk);
    job.start <= 1'b0;
    feeding   <= 1'b1;
    repeat (200) @(posedge clk);
    job.stop <= 1'b1;
    wait_cycles = 0;
    while (!job.out_idle && wait_cycles < 2000) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (!job.out_idle) begin
      $display("ERROR out_idle not reached after stop");
      errors++;
    end
    feeding <= 1'b0;
    repeat (20) @(posedge clk);
    if (tree.req) begin
      $display("ERROR tree requests continue after stop");
      errors++;
    end
    job.stop  <= 1'b0;
    job.flush <= 1'b1;
    @(posedge clk);
    job.flush <= 1'b0;
    $display("job stop: idle %0d cycles after stop", wait_cycles);
  endtask

  initial begin
    void'($urandom(32'd11));
    job.start = 1'b0;
    job.stop = 1'b0;
    job.flush = 1'b0;
    job.cfg = '0;
    feeding = 1'b0;
    bad_entry = -1;
    total = 0;
    tile_size = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    $display("checking rate with a ready sink");
    run_job(ESZ_16, 8000, 0, 0, -1, "rate16", "out_rate_16b");
    run_job(ESZ_32, 8000, 0, 0, -1, "rate32", "out_rate_32b");
    run_job(ESZ_64, 8000, 0, 0, -1, "rate64", "out_rate_64b");

    $display("checking random entries under backpressure");
    for (int i = 0; i < 9; i++) begin
      tree_lat = 2 + $urandom_range(10);
      run_job(2'(i % 3), 500 + $urandom_range(400), $urandom_range(40), 10 + $urandom_range(60), -1,
              $sformatf("random%0d", i), "");
    end

    tree_lat = 8;
    $display("checking short final bursts");
    run_job(ESZ_16, 13, 20, 30, -1, "short16", "");
    run_job(ESZ_32, 7, 20, 30, -1, "short32", "");
    run_job(ESZ_64, 5, 20, 30, -1, "short64", "");
    run_job(ESZ_16, 1, 0, 0, -1, "single16", "");

    $display("checking a fin with no entries");
    run_job(ESZ_16, 0, 0, 0, -1, "empty", "");

    $display("checking an uncorrectable payload word");
    run_job(ESZ_16, 100, 10, 20, 37, "payerr16", "");
    run_job(ESZ_64, 100, 10, 20, 64, "payerr64", "");

    $display("checking tile ends");
    tile_size = 8;
    run_job(ESZ_16, 100, 10, 20, -1, "tiles16", "");
    tile_size = 6;
    run_job(ESZ_32, 61, 10, 20, -1, "tiles32", "");
    tile_size = 3;
    run_job(ESZ_64, 40, 10, 20, -1, "tiles64", "");
    tile_size = 0;

    stop_job();

    $display("checking a job after the stop");
    run_job(ESZ_32, 300, 10, 20, -1, "after_stop", "");

    if (errors == 0) begin
      $display("PASS tb_out_asm");
    end else begin
      $display("FAIL tb_out_asm: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
