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
  localparam int unsigned LIST_SLOTS = 3;
  localparam int unsigned LIST_CW_W = LINE_W + ibs_secded_pkg::chk_bits(LINE_W);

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
    bit dry;
  } refill_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic tree_end = 1'b0;
  evt_t evt;

  ibs_job_if job ();
  ibs_beat_if #(.RUN_W(LEVELS)) beat_bus ();
  ibs_chunk_if #(.RUN_W(LEVELS)) chunk_bus ();
  ibs_refill_if #(.RUN_W(LEVELS)) refill_bus ();
  ibs_pick_if #(.RUN_W(LEVELS)) pick_bus ();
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
      .pick    (pick_bus),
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
  int unsigned list_slot[int];
  chunk_t chunk_queue[$];
  int unsigned avail_seen[RUNS][2];
  logic [2:0] avail_fields[RUNS][2][3];
  int unsigned avail_number[RUNS][2];
  logic [LEVELS+131:0] seeds_expected[$];
  logic [LEVELS+131:0] seeds_seen[$];
  bit seed_hold = 0;
  refill_t refills[$];
  int unsigned credits_out = 0;
  bit credit_hold = 0;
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

  // Keep four pick credits out, as the read scheduler does with an empty pick-ahead. Credits
  // are dropped at start and flush.
  always @(posedge clk) begin
    if (!rst_n || job.start || job.flush) begin
      credits_out = 0;
    end else begin
      credits_out = credits_out + int'(pick_bus.credit) - int'(pick_bus.valid);
    end
  end

  always @(negedge clk) begin
    pick_bus.credit = rst_n && !job.start && !job.flush && !credit_hold &&
        credits_out + int'(pick_bus.credit) < 4;
  end

  // Note the list row and slot of every returned line, sampled where they are stable
  always @(negedge clk) begin
    if (rst_n && dut.u_pool.u_list.we) begin
      for (int unsigned slot = 0; slot < LIST_SLOTS; slot++) begin
        automatic int line = int'(dut.u_pool.u_list.wdata[slot*LIST_CW_W+:LINE_W]);
        list_addr[line] = int'(dut.u_pool.u_list.waddr);
        list_slot[line] = slot;
      end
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
      if (pick_bus.valid) begin
        if (credits_out == 0) error($sformatf("pick of run %0d without a credit", pick_bus.run));
        refills.push_back('{int'(pick_bus.run), dut.pick_dry});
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

  function automatic void take_request(int unsigned run, bit dry);
    if (chunks_left[run] > 0) chunks_left[run]--;
    else drop_queue.push_back('{run, dry});
  endfunction

  always @(posedge clk) begin
    if (rst_n && act_as_reader) begin
      if (pick_bus.valid) take_request(int'(pick_bus.run), dut.pick_dry);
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

  `include "tb_staging_drive.svh"
  `include "tb_staging_pool.svh"
  `include "tb_staging_path.svh"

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
