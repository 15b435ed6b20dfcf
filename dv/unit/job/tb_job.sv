// Job engine testbench

`timescale 1ns / 1ps

module tb_job;
  import ibs_pkg::*;

  localparam int unsigned LEVELS = 12;
  localparam int unsigned WATCHDOG_CYCLES = 1_000_000;
  localparam int unsigned JOB_CYCLES = 60_000;
  localparam logic [47:0] SQ_BASE = 48'h0000_1000_0000;
  localparam logic [47:0] CQ_BASE = 48'h0000_2000_0000;
  localparam logic [47:0] EQ_BASE = 48'h0000_3000_0000;
  localparam logic [47:0] TABLE_BASE = 48'h0000_4000_0000;
  localparam int unsigned NO_PORT = 99;
  localparam int unsigned TABLE_LATENCY = 500;
  localparam int unsigned TABLE_LOAD_TARGET = 10_000;

  // Error ports in the order of the engine ports
  localparam int unsigned PORT_RD = 0;
  localparam int unsigned PORT_STG = 1;
  localparam int unsigned PORT_TREE = 2;
  localparam int unsigned PORT_OUT = 3;
  localparam int unsigned PORT_INT = 4;
  localparam int unsigned PORT_WR = 5;
  localparam int unsigned PORT_CKPT = 6;
  localparam int unsigned ERR_PORTS = 7;
  localparam int unsigned CKPT_WRITE_CYCLES = 40;
  localparam int unsigned COUNT_LINE_W = LEVELS - 4;
  localparam int unsigned COUNT_LINES = 2 ** COUNT_LINE_W;
  localparam longint unsigned CKPT_AREA_BYTES = 256 + 2 * 4 * 2 ** LEVELS;

  typedef struct {
    int unsigned port;
    int unsigned delay;
    err_t report;
  } fault_t;

  // What a job is expected to produce
  typedef struct {
    logic [7:0] status;
    logic [7:0] unit;
    logic [7:0] code;
    logic [31:0] run;
    logic [31:0] offset;
    bit starts;
    int loads;
    bit error_record;
    bit eq_drop;
    bit cq_wait;
    bit cleared_ckpt;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  ibs_csr_if csr_bus ();
  ibs_job_if job_bus ();
  ibs_ctrl_rd_if ctrl_bus ();
  ibs_run_load_if #(.RUN_W(LEVELS)) load_bus ();
  ibs_rec_wr_if rec_bus ();
  ibs_err_if err_rd ();
  ibs_err_if err_stg ();
  ibs_err_if err_tree ();
  ibs_err_if err_out ();
  ibs_err_if err_int ();
  ibs_err_if err_wr ();
  ibs_err_if err_rf ();
  ibs_run_load_if #(.RUN_W(LEVELS)) rf_load_bus ();
  logic rf_tile;

  // No run former in this bench
  assign rf_load_bus.valid = 1'b0;
  assign rf_load_bus.run = '0;
  assign rf_load_bus.base = '0;
  assign rf_load_bus.length = '0;
  assign rf_load_bus.first = '0;
  assign rf_load_bus.arrived = '0;
  assign err_rf.err = '0;
  ibs_err_if err_ckpt ();
  ibs_rec_wr_if ckpt_rec_bus ();
  logic ckpt_write_req;
  logic ckpt_write_clear;
  logic [511:0] ckpt_desc;
  logic ckpt_write_done = 1'b0;
  logic ckpt_write_ok = 1'b0;
  int unsigned ckpt_requests = 0;
  int unsigned ckpt_clears = 0;
  err_t err_drive[ERR_PORTS];
  bit rd_fault_request = 1'b0;
  logic count_load_we;
  logic count_load_arrived;
  logic [COUNT_LINE_W-1:0] count_load_line;
  logic [15:0][31:0] count_load_data;
  logic count_lookup_re;
  logic [COUNT_LINE_W-1:0] count_lookup_line;
  logic count_lookup_valid;
  logic [COUNT_LINE_W-1:0] count_lookup_rline;
  logic [15:0][31:0] count_lookup_committed;
  logic [15:0][31:0] count_lookup_arrived;

  assign err_rd.err   = err_drive[PORT_RD];
  assign err_stg.err  = err_drive[PORT_STG];
  assign err_tree.err = err_drive[PORT_TREE];
  assign err_out.err  = err_drive[PORT_OUT];
  assign err_int.err  = err_drive[PORT_INT];
  assign err_wr.err   = err_drive[PORT_WR];
  assign err_ckpt.err = err_drive[PORT_CKPT];

  ibs_job_engine #(
      .LEVELS(LEVELS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .csr(csr_bus.engine),
      .job(job_bus.engine),
      .ctrl(ctrl_bus.engine),
      .load(load_bus.engine),
      .rf_load(rf_load_bus.rd),
      .rec(rec_bus.src),
      .err_rd(err_rd.dst),
      .err_stg(err_stg.dst),
      .err_tree(err_tree.dst),
      .err_out(err_out.dst),
      .err_int(err_int.dst),
      .err_wr(err_wr.dst),
      .err_rf(err_rf.dst),
      .rf_tile(rf_tile),
      .err_ckpt(err_ckpt.dst),
      .ckpt_rec(ckpt_rec_bus.wr),
      .ckpt_write_req(ckpt_write_req),
      .ckpt_write_clear(ckpt_write_clear),
      .ckpt_desc(ckpt_desc),
      .ckpt_write_done(ckpt_write_done),
      .ckpt_write_ok(ckpt_write_ok),
      .rf_tiles(),
      .rf_out_count(),
      .rf_out_sum(),
      .rf_in_count(),
      .rf_in_sum(),
      .out_sum_settled(job_bus.out_sum),
      .axi_response(1'b0),
      .count_load_we(count_load_we),
      .count_load_arrived(count_load_arrived),
      .count_load_line(count_load_line),
      .count_load_data(count_load_data),
      .count_lookup_re(count_lookup_re),
      .count_lookup_line(count_lookup_line),
      .count_lookup_valid(count_lookup_valid),
      .count_lookup_rline(count_lookup_rline),
      .count_lookup_committed(count_lookup_committed),
      .count_lookup_arrived(count_lookup_arrived)
  );

  always #1 clk = ~clk;

  // Memory in 64-byte lines
  logic [511:0] memory[longint unsigned];

  // Stand-in knobs
  int unsigned ctrl_ready_pct = 70;
  int unsigned ctrl_latency = 40;
  int unsigned ctrl_jitter = 30;
  int unsigned ctrl_err_at = 0;
  int unsigned ctrl_requests = 0;
  int unsigned load_ready_pct = 60;
  int unsigned rec_ready_pct = 50;
  bit rec_err_next = 1'b0;
  int unsigned stop_idle_delay = 20;
  int unsigned done_delay = 100;
  int unsigned sweep_cycles = 6;
  int unsigned table_sweep_cycles = 300;
  logic [63:0] plan_in_count;
  logic [63:0] plan_in_sum;
  logic [63:0] plan_out_count;
  logic [63:0] plan_out_sum;
  fault_t faults[$];
  int unsigned abort_delay = 0;
  int unsigned preempt_delay = 0;
  bit abort_after_done = 1'b0;
  int unsigned job_runs = 0;
  bit plan_stands = 1'b0;
  bit plan_resume = 1'b0;
  bit ckpt_check_loaded = 1'b0;
  bit ckpt_refuse = 1'b0;

  // Observations
  typedef struct {
    int unsigned run;
    logic [47:0] base;
    logic [29:0] length;
  } load_t;
  typedef struct {
    logic [47:0]  addr;
    logic [511:0] data;
  } record_t;
  load_t loads_seen[$];
  typedef struct {
    logic [RUN_LEN_W-1:0] first;
    logic [RUN_LEN_W-1:0] arrived;
  } load_counts_t;
  load_counts_t load_counts_seen[$];
  record_t records_seen[$];
  logic stands_at_record[$];
  int unsigned start_pulses = 0;
  bit table_sweep_on = 1'b0;
  int unsigned fetches_in_sweep = 0;
  int unsigned handed_in_sweep = 0;
  int unsigned job_start_pulses = 0;
  int unsigned flush_pulses = 0;
  int unsigned good_pulses = 0;
  int unsigned failed_pulses = 0;
  int unsigned cq_written_pulses = 0;
  int unsigned eq_written_pulses = 0;
  int unsigned eq_dropped_pulses = 0;
  int unsigned enable_clr_pulses = 0;
  int unsigned cq_wait_cycles = 0;
  int unsigned loading_cycles = 0;
  int unsigned ckpt_cycles_pulses = 0;
  logic [31:0] ckpt_cycles_seen;
  int unsigned since_start = 0;
  bit in_job = 1'b0;
  int unsigned loads_outside = 0;
  logic [31:0] ctrl_timeouts[$];

  task automatic check(input string what, input logic ok);
    checks++;
    if (!ok) begin
      $display("ERROR %s", what);
      errors++;
    end
  endtask

  task automatic check_eq(input string what, input logic [63:0] seen, input logic [63:0] expected);
    check($sformatf("%s: seen %h expected %h", what, seen, expected), seen === expected);
  endtask

  // Watchdog and pulse monitors
  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_job: watchdog at cycle %0d in state %s", cycle, u_dut.state.name());
      $fatal(1);
    end
    if (rst_n) begin
      if (job_bus.start) start_pulses++;
      if (csr_bus.job_start) job_start_pulses++;
      if (job_bus.flush) flush_pulses++;
      if (csr_bus.job_good) good_pulses++;
      if (csr_bus.job_failed) failed_pulses++;
      if (csr_bus.cq_written) cq_written_pulses++;
      if (csr_bus.eq_written) eq_written_pulses++;
      if (csr_bus.eq_dropped) eq_dropped_pulses++;
      if (csr_bus.cq_full_wait) cq_wait_cycles++;
      if (csr_bus.ckpt_info[2]) loading_cycles++;
      if (csr_bus.ckpt_cycles_valid) begin
        ckpt_cycles_pulses++;
        ckpt_cycles_seen = csr_bus.ckpt_cycles;
      end
      if (csr_bus.enable_clr) begin
        enable_clr_pulses++;
        csr_bus.enable = 1'b0;
      end
      if (job_bus.flush && ctrl_outstanding != 0) begin
        $display("ERROR flush with %0d control reads outstanding", ctrl_outstanding);
        errors++;
      end
      if (job_bus.start != csr_bus.job_start) begin
        $display("ERROR job_start differs from start");
        errors++;
      end
    end
  end

  // Control read stand-in for the read scheduler
  typedef struct {
    logic [47:0] addr;
    int unsigned beats;
    logic [CTRL_TAG_W-1:0] tag;
    longint unsigned due;
    bit fail;
  } ctrl_read_t;

  ctrl_read_t ctrl_queue[$];
  logic [CTRL_TAG_W-1:0] ctrl_expect_tag = '0;
  int unsigned ctrl_outstanding = 0;
  int unsigned ctrl_outstanding_max = 0;
  longint unsigned ctrl_last_due = 0;

  // Accept requests and schedule their return in request order
  initial begin
    ctrl_bus.req_ready = 1'b0;
    forever begin
      @(negedge clk);
      ctrl_bus.req_ready = rst_n && $urandom_range(99) < ctrl_ready_pct;
      #0.5;
      if (ctrl_bus.req_valid && ctrl_bus.req_ready) begin
        ctrl_read_t read;
        ctrl_requests++;
        read.addr  = ctrl_bus.req_addr;
        read.beats = ctrl_bus.req_beats;
        read.tag   = ctrl_bus.req_tag;
        read.due   = cycle + ctrl_latency + $urandom_range(ctrl_jitter);
        if (read.due <= ctrl_last_due) read.due = ctrl_last_due + 1;
        ctrl_last_due = read.due;
        read.fail = ctrl_requests == ctrl_err_at;
        ctrl_timeouts.push_back(job_bus.cfg.timeout);
        if (read.tag !== ctrl_expect_tag) begin
          $display("ERROR control read tag %0d, expected %0d", read.tag, ctrl_expect_tag);
          errors++;
        end
        ctrl_expect_tag++;
        ctrl_queue.push_back(read);
        ctrl_outstanding++;
        if (ctrl_outstanding > ctrl_outstanding_max) ctrl_outstanding_max = ctrl_outstanding;
        if (ctrl_outstanding > CTRL_TAGS) begin
          $display("ERROR %0d control reads outstanding", ctrl_outstanding);
          errors++;
        end
      end
    end
  end

  // The read scheduler reports busy from the cycle after it takes a control read until the
  // cycle after its last beat, and registers rd_idle once more
  logic rd_unit_idle;
  logic ctrl_idle_q;
  logic rd_ctrl_idle;
  logic rd_hold = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_idle_q  <= 1'b1;
      rd_ctrl_idle <= 1'b1;
    end else begin
      ctrl_idle_q  <= ctrl_outstanding == 0;
      rd_ctrl_idle <= ctrl_idle_q;
    end
  end

  assign job_bus.rd_idle = rd_unit_idle && rd_ctrl_idle && !rd_hold;

  // Return each read whole once it is due, beats back to back
  initial begin
    forever begin
      ctrl_bus.rsp_valid = 1'b0;
      ctrl_bus.rsp_err   = 1'b0;
      ctrl_bus.rsp_last  = 1'b0;
      ctrl_bus.rsp_tag   = '0;
      ctrl_bus.rsp_data  = '0;
      @(negedge clk);
      if (!rst_n) begin
        ctrl_queue.delete();
        ctrl_outstanding = 0;
        continue;
      end
      while (ctrl_queue.size() != 0 && ctrl_queue[0].due <= cycle) begin
        ctrl_read_t read;
        read = ctrl_queue.pop_front();
        if (read.fail) begin
          ctrl_bus.rsp_valid = 1'b1;
          ctrl_bus.rsp_err   = 1'b1;
          ctrl_bus.rsp_last  = 1'b1;
          ctrl_bus.rsp_tag   = read.tag;
          ctrl_bus.rsp_data  = {16{32'hDEAD_BEEF}};
          @(negedge clk);
          ctrl_bus.rsp_err = 1'b0;
          rd_fault_request = 1'b1;
        end else begin
          for (int b = 0; b < read.beats; b++) begin
            logic [47:0] line;
            line = read.addr + 48'(64 * b);
            ctrl_bus.rsp_valid = 1'b1;
            ctrl_bus.rsp_last = b == read.beats - 1;
            ctrl_bus.rsp_tag = read.tag;
            ctrl_bus.rsp_data = memory.exists(line >> 6) ? memory[line>>6] : '0;
            @(negedge clk);
          end
        end
        ctrl_outstanding--;
      end
    end
  end

  // Run-load stand-in
  initial begin
    load_bus.ready = 1'b0;
    forever begin
      @(negedge clk);
      load_bus.ready = rst_n && $urandom_range(99) < load_ready_pct;
      #0.5;
      if (rst_n && load_bus.valid && !in_job) loads_outside++;
      if (load_bus.valid && load_bus.ready) begin
        loads_seen.push_back('{int'(load_bus.run), load_bus.base, load_bus.length});
        load_counts_seen.push_back('{load_bus.first, load_bus.arrived});
      end
    end
  end

  // Checkpoint manager stand-in, idle and writing no bursts
  assign job_bus.ckpt_idle = 1'b1;
  assign job_bus.rf_idle = 1'b1;
  assign ckpt_rec_bus.valid = 1'b0;
  assign ckpt_rec_bus.addr = '0;
  assign ckpt_rec_bus.data = '0;
  assign ckpt_rec_bus.strb = '1;
  assign ckpt_rec_bus.beats = 3'd4;
  assign ckpt_rec_bus.last = 1'b0;

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && ckpt_write_req) begin
        ckpt_requests++;
        if (ckpt_write_clear) ckpt_clears++;
        check("checkpoint descriptor copy", ckpt_desc == 512'(u_dut.desc));
        if (ckpt_check_loaded) check_loaded_counts();
        repeat (CKPT_WRITE_CYCLES) @(negedge clk);
        ckpt_write_ok   = !ckpt_refuse;
        ckpt_write_done = 1'b1;
        @(negedge clk);
        ckpt_write_done = 1'b0;
      end
    end
  end

  // Count tables of the checkpoint manager stand-in. A lookup returns its line two cycles
  // after the request, as ibs_ckpt_table does.
  logic [15:0][31:0] count_committed[COUNT_LINES];
  logic [15:0][31:0] count_arrived[COUNT_LINES];
  logic count_read_pending;
  logic [COUNT_LINE_W-1:0] count_read_line;
  int unsigned count_reads = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_read_pending <= 1'b0;
      count_lookup_valid <= 1'b0;
    end else begin
      if (count_load_we && count_load_arrived) count_arrived[count_load_line] <= count_load_data;
      if (count_load_we && !count_load_arrived) count_committed[count_load_line] <= count_load_data;
      count_read_pending <= count_lookup_re;
      count_lookup_valid <= count_read_pending;
      if (count_lookup_re) begin
        count_read_line <= count_lookup_line;
        count_reads++;
      end
      if (count_read_pending) begin
        count_lookup_rline <= count_read_line;
        count_lookup_committed <= count_committed[count_read_line];
        count_lookup_arrived <= count_arrived[count_read_line];
      end
    end
  end

  // Record writer stand-in
  initial begin
    rec_bus.ready = 1'b0;
    rec_bus.done  = 1'b0;
    rec_bus.err   = 1'b0;
    forever begin
      @(negedge clk);
      rec_bus.ready = rst_n && $urandom_range(99) < rec_ready_pct;
      #0.5;
      if (rec_bus.valid && rec_bus.ready) begin
        // Keep ring records only, run-table beats go elsewhere
        if (rec_bus.addr < TABLE_BASE) begin
          records_seen.push_back('{rec_bus.addr, rec_bus.data});
          stands_at_record.push_back(csr_bus.ckpt_info[1]);
        end
        @(negedge clk);
        rec_bus.ready = 1'b0;
        repeat (5 + $urandom_range(20)) @(negedge clk);
        if (rec_err_next) begin
          rec_err_next = 1'b0;
          rec_bus.err  = 1'b1;
        end else begin
          rec_bus.done = 1'b1;
        end
        @(negedge clk);
        rec_bus.done = 1'b0;
        rec_bus.err  = 1'b0;
      end
    end
  end

  // Unit stand-ins: idle flags, totals, out_done, faults and commands
  initial begin
    int unsigned stop_count;
    int unsigned done_count;
    int unsigned sweep_count;
    int unsigned table_sweep_count;
    bit stopping;
    bit finishing;
    stop_count = 0;
    done_count = 0;
    sweep_count = 0;
    table_sweep_count = 0;
    stopping = 1'b0;
    finishing = 1'b0;
    {rd_unit_idle, job_bus.stg_idle, job_bus.tree_idle, job_bus.out_idle, job_bus.wr_idle} = '1;
    job_bus.out_done = 1'b0;
    job_bus.wr_ids_retired = 1'b0;
    job_bus.in_count = '0;
    job_bus.in_sum = '0;
    job_bus.out_count = '0;
    job_bus.out_sum = '0;
    for (int p = 0; p < ERR_PORTS; p++) err_drive[p] = '0;
    forever begin
      @(negedge clk);
      for (int p = 0; p < ERR_PORTS; p++) err_drive[p] = '0;
      if (rd_fault_request) begin
        rd_fault_request   = 1'b0;
        err_drive[PORT_RD] = '{1'b1, UNIT_READ, ERR_RD_DECERR, 32'd0, 32'd0};
      end
      csr_bus.abort   = 1'b0;
      csr_bus.preempt = 1'b0;
      if (!rst_n) begin
        in_job = 1'b0;
        job_bus.out_idle = 1'b0;
        table_sweep_count = table_sweep_cycles;
        table_sweep_on = 1'b1;
        continue;
      end
      // Units register start, so idle drops in the following cycle
      if (in_job && since_start == 0) begin
        {rd_unit_idle, job_bus.stg_idle, job_bus.tree_idle, job_bus.out_idle, job_bus.wr_idle} = '0;
      end
      if (job_bus.start) begin
        in_job = 1'b1;
        since_start = 0;
        stopping = 1'b0;
        finishing = 1'b0;
        job_bus.in_count = plan_in_count;
        job_bus.in_sum = plan_in_sum;
        job_bus.out_count = plan_out_count;
        job_bus.out_sum = plan_out_sum;
      end else if (in_job) begin
        since_start++;
      end

      // Faults and commands at their planned time
      if (in_job) begin
        foreach (faults[i]) begin
          if (faults[i].delay == since_start) err_drive[faults[i].port] = faults[i].report;
        end
        if (abort_delay != 0 && abort_delay == since_start) csr_bus.abort = 1'b1;
        if (preempt_delay != 0 && preempt_delay == since_start) csr_bus.preempt = 1'b1;
      end

      // Drain after stop
      if (in_job && job_bus.stop && !stopping) begin
        stopping   = 1'b1;
        stop_count = stop_idle_delay;
      end
      if (stopping && stop_count != 0) begin
        stop_count--;
        if (stop_count == 0) begin
          {rd_unit_idle, job_bus.stg_idle, job_bus.tree_idle, job_bus.out_idle,
           job_bus.wr_idle} = '1;
        end
      end

      // Finish the output once every run is loaded
      if (in_job && !stopping && !finishing && loads_seen.size() == job_runs) begin
        finishing  = 1'b1;
        done_count = done_delay;
      end
      if (finishing && done_count != 0) begin
        done_count--;
        if (done_count == 0) begin
          job_bus.out_done = 1'b1;
          {rd_unit_idle, job_bus.stg_idle, job_bus.tree_idle, job_bus.out_idle,
           job_bus.wr_idle} = '1;
        end
      end
      if (abort_after_done && job_bus.out_done) begin
        csr_bus.abort   = 1'b1;
        csr_bus.preempt = 1'b1;
      end

      // Flush ends the job, the read scheduler sweeps for a while
      if (job_bus.flush) begin
        in_job = 1'b0;
        stopping = 1'b0;
        finishing = 1'b0;
        job_bus.out_done = 1'b0;
        rd_unit_idle = 1'b0;
        sweep_count = sweep_cycles;
        job_bus.out_idle = 1'b0;
        table_sweep_count = table_sweep_cycles;
        table_sweep_on = 1'b1;
      end
      if (sweep_count != 0) begin
        sweep_count--;
        if (sweep_count == 0) rd_unit_idle = 1'b1;
      end

      // The output assembler clears its table after reset and after every flush
      if (table_sweep_count != 0) begin
        table_sweep_count--;
        if (table_sweep_count == 0) begin
          job_bus.out_idle = 1'b1;
          table_sweep_on = 1'b0;
        end
      end
    end
  end

  // Count fetches and hand-offs while the output table is swept
  always @(posedge clk) begin
    if (rst_n && table_sweep_on) begin
      if (u_dut.desc_fetch) begin
        fetches_in_sweep++;
      end
      if (job_bus.start || load_bus.valid || count_load_we || u_dut.raw_start) begin
        handed_in_sweep++;
      end
    end
  end

  // Memory access by byte address
  function automatic void write_line(input logic [47:0] addr, input logic [511:0] data);
    memory[addr>>6] = data;
  endfunction

  function automatic void write_bytes(input logic [47:0] addr, input logic [127:0] data,
                                      input int unsigned count);
    logic [511:0] line;
    int unsigned offset;
    line   = memory.exists(addr >> 6) ? memory[addr>>6] : '0;
    offset = int'(addr[5:0]);
    for (int i = 0; i < count; i++) line[8*(offset+i)+:8] = data[8*i+:8];
    memory[addr>>6] = line;
  endfunction

  // Descriptor built byte by byte from the memory format
  typedef struct {
    logic [7:0]  opcode;
    logic [7:0]  entry_size;
    logic [15:0] tag;
    logic [15:0] num_runs;
    logic [7:0]  num_cols;
    logic [7:0]  flags;
    logic [63:0] src_addr;
    logic [63:0] out_addr;
    logic [63:0] ckpt_addr;
    logic [31:0] cols[4];
    logic [63:0] num_entries;
    logic [63:0] table_out_addr;
  } desc_t;

  function automatic logic [511:0] pack_desc(input desc_t d);
    logic [511:0] line;
    line = '0;
    line[7:0] = d.opcode;
    line[15:8] = d.entry_size;
    line[31:16] = d.tag;
    line[47:32] = d.num_runs;
    line[55:48] = d.num_cols;
    line[63:56] = d.flags;
    line[64*1+:64] = d.src_addr;
    line[64*2+:64] = d.out_addr;
    line[64*3+:64] = d.ckpt_addr;
    for (int i = 0; i < 4; i++) line[256+32*i+:32] = d.cols[i];
    line[64*6+:64] = d.num_entries;
    line[64*7+:64] = d.table_out_addr;
    return line;
  endfunction

  // Column descriptor from its fields
  function automatic logic [31:0] column(
      input int unsigned offset, input int unsigned ctype, input int unsigned width,
      input int unsigned null_offset = 0, input bit null_en = 1'b0);
    logic [31:0] c;
    c = '0;
    c[5:0] = 6'(offset);
    c[8:6] = 3'(ctype);
    c[11:9] = 3'(width - 1);
    c[13] = null_en;
    c[20:15] = 6'(null_offset);
    return c;
  endfunction

  function automatic desc_t good_merge(input int unsigned runs, input logic [15:0] tag,
                                       input int unsigned esz = 2);
    desc_t d;
    d.opcode = 8'd1;
    d.entry_size = 8'(esz);
    d.tag = tag;
    d.num_runs = 16'(runs);
    d.num_cols = 8'd2;
    d.flags = '0;
    d.src_addr = 64'(TABLE_BASE);
    d.out_addr = 64'h0000_5000_0000;
    d.ckpt_addr = 64'h0000_6000_0100;
    d.cols[0] = column(0, COL_UINT, 8);
    d.cols[1] = column(8, COL_SINT, 4, 12, 1'b1);
    d.cols[2] = '0;
    d.cols[3] = '0;
    d.num_entries = '0;
    d.table_out_addr = '0;
    return d;
  endfunction

  function automatic desc_t good_runform(input int unsigned esz, input logic [15:0] tag);
    desc_t d;
    d = good_merge(0, tag, esz);
    d.opcode = 8'd2;
    d.src_addr = 64'h0000_7000_0000;
    d.num_entries = 64'd1000;
    d.table_out_addr = 64'h0000_5800_0000;
    return d;
  endfunction

  // Run table with random legal entries
  load_t table_expected[$];

  task automatic build_table(input int unsigned runs, input int unsigned esz);
    table_expected.delete();
    for (int r = 0; r < runs; r++) begin
      logic [63:0] base;
      logic [31:0] length;
      base   = 64'({4'h7, 20'($urandom), 24'($urandom)});
      base   = base & ~((64'd1 << (6 + esz)) - 64'd1);
      length = 32'($urandom_range(0, 1000));
      if (r % 17 == 3) length = 32'h3FFF_FFFF;
      if (r % 13 == 5) length = 0;
      write_bytes(TABLE_BASE + 48'(16 * r), {32'd0, length, base}, 16);
      table_expected.push_back('{r, base[47:0], length[29:0]});
    end
  endtask

  // Expected record, byte by byte from the record format
  function automatic logic [511:0] expected_record(input desc_t d, input expect_t e);
    logic [511:0] line;
    line = '0;
    line[15:0] = d.tag;
    line[23:16] = d.opcode;
    line[31:24] = e.status;
    line[39:32] = e.unit;
    line[47:40] = e.code;
    line[48] = expects_ckpt(e) && !ckpt_refuse;
    // A resume that ends without a start has not touched the checkpoint it loaded
    line[49] = (e.unit == UNIT_JOB && e.code == ERR_CKPT_BAD) || plan_stands
        || (plan_resume && e.status != ST_GOOD && !e.starts) || resume_check_failed(d, e)
        || refused_apart(d, e);
    line[95:64] = e.run;
    line[127:96] = e.offset;
    if (e.starts && !resume_check_failed(d, e)) begin
      line[191:128] = plan_out_count;
      line[255:192] = plan_out_sum;
      line[319:256] = plan_in_count;
      line[383:320] = plan_in_sum;
    end
    return line;
  endfunction

  // A resume whose checkpoint or run table fails its check reports no totals, also when the
  // run table changed after the check walk and the job had started
  function automatic bit resume_check_failed(input desc_t d, input expect_t e);
    return d.opcode == OP_RESUME && e.unit == UNIT_JOB
        && (e.code == ERR_CKPT_BAD || e.code == ERR_RUN_BAD);
  endfunction

  // A checkpoint follows every failed or stopped start without a bad entry, and a fault ahead
  // of the start of a merge whose table read has begun
  function automatic bit expects_ckpt(input expect_t e);
    return (e.starts && e.status != ST_GOOD && !(e.unit == UNIT_JOB && e.code == ERR_RUN_BAD))
        || e.cleared_ckpt;
  endfunction

  // A cleared checkpoint follows a merge fault ahead of the start and a failed end-of-job check
  function automatic bit expects_cleared(input expect_t e);
    return e.cleared_ckpt
        || (e.unit == UNIT_INTEGRITY && (e.code == ERR_COUNT || e.code == ERR_CHECKSUM));
  endfunction

  // Checkpoint areas overlap when each one begins below the end of the other
  function automatic bit areas_apart(input logic [63:0] first, input logic [63:0] second);
    return !(first < second + 64'(CKPT_AREA_BYTES) && second < first + 64'(CKPT_AREA_BYTES));
  endfunction

  // A started resume whose counts write fails outside the area it loaded leaves that
  // checkpoint standing. A write into that area, or a cleared one, leaves no checkpoint.
  function automatic bit refused_apart(input desc_t d, input expect_t e);
    return ckpt_refuse && d.opcode == OP_RESUME && expects_ckpt(e) && !expects_cleared(e)
        && areas_apart(d.src_addr, d.ckpt_addr);
  endfunction

  function automatic expect_t expect_good(input int runs);
    return '{ST_GOOD, 8'd0, 8'd0, 32'd0, 32'd0, 1'b1, runs, 1'b0, 1'b0, 1'b0, 1'b0};
  endfunction

  function automatic expect_t expect_fail(
      input logic [7:0] unit, input logic [7:0] code, input bit starts, input int loads = -1,
      input logic [31:0] run = 0, input logic [31:0] offset = 0);
    return '{ST_FAILED, unit, code, run, offset, starts, loads, 1'b1, 1'b0, 1'b0, 1'b0};
  endfunction

  function automatic expect_t expect_stopped(input logic [7:0] status, input logic [7:0] code,
                                             input bit starts);
    return '{status, UNIT_JOB, code, 32'd0, 32'd0, starts, -1, 1'b0, 1'b0, 1'b0, 1'b0};
  endfunction

  // Reset the stand-ins between jobs
  task automatic clear_plan();
    faults.delete();
    abort_delay = 0;
    preempt_delay = 0;
    abort_after_done = 1'b0;
    ctrl_err_at = 0;
    rec_err_next = 1'b0;
    ckpt_refuse = 1'b0;
    plan_stands = 1'b0;
    plan_resume = 1'b0;
    plan_in_count = {$urandom, $urandom};
    plan_in_sum = {$urandom, $urandom};
    plan_out_count = plan_in_count;
    plan_out_sum = plan_in_sum;
  endtask

  // Ring slot arithmetic
  function automatic logic [15:0] ring_next(input logic [15:0] index, input logic [3:0] size);
    return (index + 16'd1) & 16'((17'd1 << size) - 17'd1);
  endfunction

  // Wait for the next flush with a time limit
  task automatic wait_flush(input string name);
    int unsigned flushes;
    int unsigned waited;
    flushes = flush_pulses;
    waited  = 0;
    while (flush_pulses == flushes && waited < JOB_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    check($sformatf("%s finished, state %s", name, u_dut.state.name()),
          flush_pulses == flushes + 1);
    @(negedge clk);
  endtask

  // Ring slot a number of steps ahead
  function automatic logic [15:0] ring_next_n(input logic [15:0] index, input logic [3:0] size,
                                              input int unsigned steps);
    return (index + 16'(steps)) & 16'((17'd1 << size) - 17'd1);
  endfunction

  // Submit one descriptor, wait for its flush and check everything it produced
  task automatic run_job(input string name, input desc_t d, input expect_t e,
                         input bit desc_lost = 1'b0, input int runs = -1);
    int unsigned starts;
    int unsigned goods;
    int unsigned fails;
    int unsigned cq_writes;
    int unsigned eq_writes;
    int unsigned eq_drops;
    int unsigned record_index;
    logic [15:0] sq_slot;
    logic [15:0] cq_slot;
    logic [15:0] eq_slot;
    logic [511:0] expected;
    logic [511:0] cycles_mask;
    desc_t expected_desc;
    int unsigned ckpt_asked;
    int unsigned ckpt_cleared;
    int unsigned outside;
    $display("job %s at cycle %0d", name, cycle);
    outside = loads_outside;
    ckpt_asked   = ckpt_requests;
    ckpt_cleared = ckpt_clears;
    loads_seen.delete();
    load_counts_seen.delete();
    records_seen.delete();
    stands_at_record.delete();
    job_runs = runs >= 0 ? runs : int'(d.num_runs);
    cycles_mask = ~({64'd0, 64'hFFFF_FFFF_FFFF_FFFF, 384'd0});
    starts = start_pulses;
    goods = good_pulses;
    fails = failed_pulses;
    cq_writes = cq_written_pulses;
    eq_writes = eq_written_pulses;
    eq_drops = eq_dropped_pulses;
    sq_slot = csr_bus.sq_tail;
    cq_slot = csr_bus.cq_tail;
    eq_slot = csr_bus.eq_tail;
    write_line(SQ_BASE + 48'({sq_slot, 6'd0}), pack_desc(d));
    @(negedge clk);
    csr_bus.sq_tail = ring_next(csr_bus.sq_tail, csr_bus.sq_size);

    wait_flush(name);

    check_eq($sformatf("%s sq_head", name), 64'(csr_bus.sq_head), 64'(csr_bus.sq_tail));
    check_eq($sformatf("%s starts", name), 64'(start_pulses - starts), 64'(e.starts));
    check_eq($sformatf("%s checkpoint requests", name), 64'(ckpt_requests - ckpt_asked),
             64'(expects_ckpt(e)));
    check_eq($sformatf("%s cleared checkpoints", name), 64'(ckpt_clears - ckpt_cleared),
             64'(expects_cleared(e)));
    check_eq($sformatf("%s good pulse", name), 64'(good_pulses - goods), 64'(e.status == ST_GOOD));
    check_eq($sformatf("%s failed pulse", name), 64'(failed_pulses - fails),
             64'(e.status != ST_GOOD));
    if (e.loads >= 0) begin
      check_eq($sformatf("%s loads", name), 64'(loads_seen.size()), 64'(e.loads));
    end
    for (int i = 0; i < loads_seen.size() && i < table_expected.size(); i++) begin
      check($sformatf("%s load %0d", name, i),
            loads_seen[i].run == table_expected[i].run
            && loads_seen[i].base == table_expected[i].base
            && loads_seen[i].length == table_expected[i].length);
    end

    // Records in ring order
    record_index = 0;
    check_eq($sformatf("%s records", name), 64'(records_seen.size()),
             64'((e.error_record && !e.eq_drop) + 1));
    check_eq($sformatf("%s eq drops", name), 64'(eq_dropped_pulses - eq_drops), 64'(e.eq_drop));
    expected_desc = d;
    if (desc_lost) begin
      expected_desc.tag = '0;
      expected_desc.opcode = '0;
    end
    if (e.error_record && !e.eq_drop && records_seen.size() > 0) begin
      expected = expected_record(expected_desc, e);
      check_eq($sformatf("%s error record addr", name), 64'(records_seen[0].addr),
               64'(EQ_BASE + 48'({eq_slot, 6'd0})));
      for (int b = 0; b < 8; b++) begin
        check_eq($sformatf("%s error record word %0d", name, b),
                 records_seen[0].data[64*b+:64] & cycles_mask[64*b+:64], expected[64*b+:64]);
      end
      check_eq($sformatf("%s eq_tail", name), 64'(csr_bus.eq_tail), 64'(ring_next(
               eq_slot, csr_bus.eq_size)));
      check_eq($sformatf("%s eq_written", name), 64'(eq_written_pulses - eq_writes), 64'd1);
      record_index = 1;
    end else begin
      check_eq($sformatf("%s eq_tail kept", name), 64'(csr_bus.eq_tail), 64'(eq_slot));
    end
    if (records_seen.size() > record_index) begin
      expected = expected_record(expected_desc, e);
      check_eq($sformatf("%s completion addr", name), 64'(records_seen[record_index].addr),
               64'(CQ_BASE + 48'({cq_slot, 6'd0})));
      for (int b = 0; b < 8; b++) begin
        check_eq($sformatf("%s completion word %0d", name, b),
                 records_seen[record_index].data[64*b+:64] & cycles_mask[64*b+:64],
                 expected[64*b+:64]);
      end
      check($sformatf("%s cycles counted", name), records_seen[record_index].data[447:384] > 0);
    end
    check_eq($sformatf("%s cq_tail", name), 64'(csr_bus.cq_tail), 64'(ring_next(
             cq_slot, csr_bus.cq_size)));
    check_eq($sformatf("%s cq_written", name), 64'(cq_written_pulses - cq_writes), 64'd1);
    check($sformatf("%s idle after flush", name), !csr_bus.busy);
    check_eq($sformatf("%s CKPT_INFO.WRITTEN", name), 64'(csr_bus.ckpt_info[0]),
             64'(expected_record(expected_desc, e)[48]));
    check_eq($sformatf("%s CKPT_INFO.STANDS", name), 64'(csr_bus.ckpt_info[1]),
             64'(expected_record(expected_desc, e)[49]));
    foreach (stands_at_record[i]) begin
      check_eq($sformatf("%s CKPT_INFO.STANDS at record beat %0d", name, i),
               64'(stands_at_record[i]), 64'(expected_record(expected_desc, e)[49]));
    end
    check_eq($sformatf("%s cycles with a run load outside a started job", name),
             64'(loads_outside - outside), 64'd0);

    // Software takes the records
    csr_bus.cq_head = csr_bus.cq_tail;
    csr_bus.eq_head = csr_bus.eq_tail;
  endtask

  // Jobs
  task automatic test_good_merge();
    desc_t d;
    $display("checking good merge jobs");
    loading_cycles = 0;
    for (int k = 0; k < 4; k++) begin
      int unsigned runs;
      int unsigned esz;
      runs = k == 0 ? 37 : k == 1 ? 1 : k == 2 ? 4 : 4096;
      esz  = k % 3;
      clear_plan();
      build_table(runs, esz);
      ctrl_outstanding_max = 0;
      d = good_merge(runs, 16'(16'h100 + k), esz);
      run_job($sformatf("merge %0d runs", runs), d, expect_good(runs));
      $display("merge %0d runs: up to %0d control reads outstanding", runs, ctrl_outstanding_max);
      if (runs == 4096) begin
        check_eq("control reads outstanding", 64'(ctrl_outstanding_max), 64'(CTRL_TAGS));
      end
      check_eq("cfg opcode", 64'(job_bus.cfg.opcode), 64'(OP_MERGE));
      check_eq("cfg esz", 64'(job_bus.cfg.esz), 64'(esz));
      check_eq("cfg tag", 64'(job_bus.cfg.tag), 64'(d.tag));
      check_eq("cfg num_runs", 64'(job_bus.cfg.num_runs), 64'(runs));
      check_eq("cfg num_cols", 64'(job_bus.cfg.num_cols), 64'd2);
      check_eq("cfg col 1", 64'(job_bus.cfg.cols[1]), 64'(d.cols[1]));
      check_eq("cfg src", 64'(job_bus.cfg.src_addr), d.src_addr);
      check_eq("cfg out", 64'(job_bus.cfg.out_addr), d.out_addr);
      check_eq("cfg ckpt", 64'(job_bus.cfg.ckpt_addr), d.ckpt_addr);
      check_eq("cfg timeout", 64'(job_bus.cfg.timeout), 64'(csr_bus.timeout));
    end
    check("CKPT_INFO.LOADING clear in merge jobs", loading_cycles == 0);
  endtask

  // No descriptor is fetched while the write manager has no write ID left
  task automatic test_ids_retired();
    desc_t d;
    int unsigned starts;
    $display("checking that no job starts while every write ID is retired");
    clear_plan();
    build_table(5, 0);
    d = good_merge(5, 16'h1D5, 0);
    job_bus.wr_ids_retired = 1'b1;
    starts = start_pulses;
    fork
      run_job("after the write IDs return", d, expect_good(5));
      begin
        repeat (400) @(negedge clk);
        check_eq("starts while the IDs are retired", 64'(start_pulses - starts), 64'd0);
        check("sq_head kept while the IDs are retired", csr_bus.sq_head != csr_bus.sq_tail);
        check("busy clear while the IDs are retired", !csr_bus.busy);
        check("STATUS.WR_IDS_RETIRED follows the write manager", csr_bus.wr_ids_retired);
        job_bus.wr_ids_retired = 1'b0;
      end
    join
  endtask

  task automatic test_bad_descriptors();
    desc_t d;
    desc_t base;
    $display("checking bad descriptors");
    clear_plan();
    build_table(8, 2);
    base = good_merge(8, 16'h200);
    for (int k = 0; k < 29; k++) begin
      string what;
      d = base;
      d.tag = 16'(16'h200 + k);
      unique case (k)
        0: begin
          d.opcode = 8'd0;
          what = "opcode 0";
        end
        1: begin
          d.opcode = 8'd4;
          what = "opcode 4";
        end
        2: begin
          d.entry_size = 8'd3;
          what = "entry size 3";
        end
        3: begin
          d.num_runs = 16'd0;
          what = "no runs";
        end
        4: begin
          d.num_runs = 16'd4097;
          what = "too many runs";
        end
        5: begin
          d.num_cols = 8'd0;
          what = "no columns";
        end
        6: begin
          d.num_cols = 8'd5;
          what = "five columns";
        end
        7: begin
          d.flags = 8'h01;
          what = "flags";
        end
        8: begin
          d.src_addr[7] = 1'b1;
          what = "run table misaligned";
        end
        9: begin
          d.out_addr[6] = 1'b1;
          what = "output misaligned";
        end
        10: begin
          d.ckpt_addr[3] = 1'b1;
          what = "checkpoint misaligned";
        end
        11: begin
          d.src_addr[48] = 1'b1;
          what = "run table above 48 bits";
        end
        12: begin
          d.cols[2] = column(16, COL_UINT, 1);
          what = "column beyond num_cols";
        end
        13: begin
          d.cols[0][24] = 1'b1;
          what = "column reserved bits";
        end
        14: begin
          d.cols[0] = column(0, COL_UINT, 3);
          what = "integer width 3";
        end
        15: begin
          d.cols[0] = column(0, COL_F32, 8);
          what = "binary32 width 8";
        end
        16: begin
          d.cols[0] = column(60, COL_UINT, 8);
          what = "column past entry";
        end
        17: begin
          d.entry_size = 8'd0;
          d.cols[1] = column(8, COL_SINT, 4, 20, 1'b1);
          what = "null byte past entry";
        end
        18: begin
          d.num_cols = 8'd3;
          d.cols[2] = column(16, COL_BYTES, 8);
          d.cols[1] = column(8, COL_UINT, 8);
          what = "widths over 16 bytes";
        end
        19: begin
          d.cols[0] = column(0, 5, 8);
          what = "column type 5";
        end
        20: begin
          d.num_entries = 64'd5;
          what = "num_entries on merge";
        end
        21: begin
          d.table_out_addr = 64'h100;
          what = "table_out_addr on merge";
        end
        22: begin
          d.opcode = 8'd2;
          d.out_addr[2] = 1'b1;
          what = "run formation misaligned";
        end
        23: begin
          d.num_cols = 8'd4;
          for (int c = 0; c < 4; c++) d.cols[c] = column(8 * c, COL_UINT, 8);
          what = "four 8-byte columns";
        end
        24, 25, 26: begin
          d = good_runform(k - 24, 16'(16'h200 + k));
          d.src_addr = d.src_addr + (64'd16 << (k - 24));
          what = $sformatf("run-formation source on one entry of %0d bytes", 16 << (k - 24));
        end
        27: begin
          d = good_runform(0, 16'(16'h200 + k));
          d.num_entries = 64'(4096) * 64'(8192) + 64'd1;
          what = "run formation of more than 4,096 tiles";
        end
        default: begin
          d.opcode = 8'd3;
          d.src_addr[4] = 1'b1;
          what = "resume misaligned";
        end
      endcase
      run_job($sformatf("bad descriptor, %s", what), d, expect_fail(UNIT_JOB, ERR_DESC_BAD, 1'b0));
    end
  endtask

  // Source alignment of run formation, accepted and refused, on the check alone
  logic probe_capture = 1'b0;
  logic probe_check = 1'b0;
  logic [511:0] probe_data;
  ibs_job_pkg::desc_t probe_desc;
  logic probe_ok;

  ibs_job_desc #(
      .LEVELS(LEVELS)
  ) u_desc_probe (
      .clk    (clk),
      .capture(probe_capture),
      .clear  (!rst_n),
      .data   (probe_data),
      .check  (probe_check),
      .desc   (probe_desc),
      .desc_ok(probe_ok)
  );

  task automatic test_src_alignment();
    int unsigned offsets[6] = '{0, 16, 32, 64, 128, 192};
    $display("checking run-formation source alignment");
    for (int unsigned esz = 0; esz < 3; esz++) begin
      foreach (offsets[i]) begin
        desc_t d;
        bit expect_ok;
        d = good_runform(esz, 16'h280);
        d.src_addr = d.src_addr + 64'(offsets[i]);
        expect_ok = offsets[i] % (64 << esz) == 0;
        @(negedge clk);
        probe_data = pack_desc(d);
        probe_capture = 1'b1;
        @(negedge clk);
        probe_capture = 1'b0;
        probe_check   = 1'b1;
        @(negedge clk);
        probe_check = 1'b0;
        check($sformatf(
              "%0d-byte entries, source at chunk offset %0d %s",
              16 << esz,
              offsets[i],
              expect_ok ? "accepted" : "refused"
              ), probe_ok == expect_ok);
      end
    end
  endtask

  // Tile-boundary totals of a resumed run-formation job, on ibs_job_runform alone
  localparam int unsigned TILE_ENTRIES = 2 ** (LEVELS + 1);

  logic bnd_start = 1'b0;
  logic [39:0] bnd_entries = '0;
  logic [31:0] bnd_seed_tiles = '0;
  logic [63:0] bnd_seed_out_sum = '0;
  logic [63:0] bnd_seed_in_sum = '0;
  logic [63:0] bnd_out_count = '0;
  logic [63:0] bnd_out_sum = '0;
  logic [63:0] bnd_in_count = '0;
  logic [63:0] bnd_in_sum = '0;
  logic [31:0] bnd_tiles_done;
  logic bnd_commit;
  logic [63:0] bnd_out_count_q;
  logic [63:0] bnd_out_sum_q;
  logic [63:0] bnd_in_count_q;
  logic [63:0] bnd_in_sum_q;
  ibs_rec_wr_if bnd_rec ();

  assign bnd_rec.ready = 1'b0;
  assign bnd_rec.done  = 1'b0;
  assign bnd_rec.err   = 1'b0;

  /* verilator lint_off PINCONNECTEMPTY */
  ibs_job_runform #(
      .LEVELS(LEVELS)
  ) u_runform_probe (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (bnd_start),
      .flush             (1'b0),
      .esz               (2'd0),
      .num_entries       (bnd_entries),
      .out_addr          ('0),
      .table_addr        ('0),
      .seed_tiles        (bnd_seed_tiles),
      .seed_out_sum      (bnd_seed_out_sum),
      .seed_in_sum       (bnd_seed_in_sum),
      .out_count         (bnd_out_count),
      .out_sum           (bnd_out_sum),
      .in_count          (bnd_in_count),
      .in_sum            (bnd_in_sum),
      .tiles_done        (bnd_tiles_done),
      .tile_commit       (bnd_commit),
      .boundary_out_count(bnd_out_count_q),
      .boundary_out_sum  (bnd_out_sum_q),
      .boundary_in_count (bnd_in_count_q),
      .boundary_in_sum   (bnd_in_sum_q),
      .table_request     (1'b0),
      .table_done        (),
      .table_err         (),
      .rec               (bnd_rec.src)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Checksum term of one entry, the same on both sides because a tile is a permutation
  function automatic logic [63:0] entry_sum(input longint unsigned pos);
    return 64'(pos * 64'h9E37_79B9_7F4A_7C15);
  endfunction

  task automatic check_boundary(inout int unsigned commits, input int unsigned seed,
                                input logic [63:0] in_prefix[$]);
    if (bnd_commit) begin
      commits++;
      check_eq("tiles done", 64'(bnd_tiles_done), 64'(seed + commits));
      check_eq("boundary in sum", bnd_in_sum_q, in_prefix[commits]);
      check_eq("boundary out sum", bnd_out_sum_q, in_prefix[commits]);
      check_eq("boundary in count", bnd_in_count_q, bnd_out_count_q);
      check_eq("boundary out count", bnd_out_count_q,
               64'(seed + commits) * TILE_ENTRIES <
               64'(bnd_entries) ? 64'(seed + commits) * TILE_ENTRIES : 64'(bnd_entries));
    end
  endtask

  task automatic test_runform_boundaries();
    int unsigned tiles = 3;
    int unsigned seed = 2;
    longint unsigned total = longint'((seed + tiles) * TILE_ENTRIES - 100);
    longint unsigned in_pos;
    longint unsigned out_pos;
    logic [63:0] in_prefix[$];
    logic [63:0] running;
    int unsigned commits = 0;
    $display("checking tile-boundary totals of a run-formation job resumed at tile %0d", seed);

    // Expected sums at every boundary from the seed on
    running = 64'h1234_5678;
    in_prefix.push_back(running);
    for (longint unsigned p = longint'(seed) * TILE_ENTRIES; p < total; p++) begin
      running += entry_sum(p);
      if ((p + 1) % TILE_ENTRIES == 0 || p + 1 == total) in_prefix.push_back(running);
    end

    @(negedge clk);
    bnd_entries = 40'(total);
    bnd_seed_tiles = 32'(seed);
    bnd_seed_in_sum = in_prefix[0];
    bnd_seed_out_sum = in_prefix[0];
    bnd_in_count = 64'(seed * TILE_ENTRIES);
    bnd_in_sum = in_prefix[0];
    bnd_out_count = 64'(seed * TILE_ENTRIES);
    bnd_out_sum = in_prefix[0];
    bnd_start = 1'b1;
    @(negedge clk);
    bnd_start = 1'b0;
    @(negedge clk);
    check_eq("boundary out count from the seed", bnd_out_count_q, 64'(seed * TILE_ENTRIES));
    check_eq("boundary in sum from the seed", bnd_in_sum_q, in_prefix[0]);

    // Input runs a tile ahead in chunks of four, output follows in bursts of sixteen
    in_pos  = longint'(seed) * TILE_ENTRIES;
    out_pos = in_pos;
    while (out_pos < total) begin
      if (in_pos < total && in_pos < out_pos + TILE_ENTRIES + 64) begin
        for (int i = 0; i < 4 && in_pos < total; i++) begin
          bnd_in_sum += entry_sum(in_pos);
          in_pos++;
        end
        bnd_in_count = 64'(in_pos);
      end
      if (out_pos < in_pos && (out_pos + 16 <= in_pos || in_pos == total) && $urandom_range(
              3
          ) == 0) begin
        for (int i = 0; i < 16 && out_pos < total; i++) begin
          bnd_out_sum += entry_sum(out_pos);
          out_pos++;
        end
        bnd_out_count = 64'(out_pos);
      end
      @(negedge clk);
      check_boundary(commits, seed, in_prefix);
    end
    repeat (4) begin
      @(negedge clk);
      check_boundary(commits, seed, in_prefix);
    end
    check_eq("tile commits", 64'(commits), 64'(tiles));
    check_eq("last boundary count", bnd_out_count_q, 64'(total));

    // Start again from a seed with every tile done, whose last tile is short
    $display("checking tile-boundary totals of a resume with every tile done");
    @(negedge clk);
    bnd_seed_tiles = 32'(seed + tiles);
    bnd_seed_in_sum = running;
    bnd_seed_out_sum = running;
    bnd_start = 1'b1;
    @(negedge clk);
    bnd_start = 1'b0;
    repeat (8) begin
      @(negedge clk);
      check("no commit with every tile done", !bnd_commit);
    end
    check_eq("tiles done with every tile done", 64'(bnd_tiles_done), 64'(seed + tiles));
    check_eq("boundary out count with every tile done", bnd_out_count_q, 64'(total));
    check_eq("boundary in count with every tile done", bnd_in_count_q, 64'(total));
    check_eq("boundary in sum with every tile done", bnd_in_sum_q, running);
  endtask

  task automatic test_unsupported();
    desc_t d;
    $display("checking a resume of an empty checkpoint area");
    clear_plan();
    // Resume takes every other field from the checkpoint, so they must be 0
    d = good_merge(8, 16'h301);
    d.opcode = 8'd3;
    d.src_addr = 64'h0000_6000_0000;
    d.entry_size = '0;
    d.num_runs = '0;
    d.num_cols = '0;
    d.out_addr = '0;
    for (int c = 0; c < MAX_COLS; c++) d.cols[c] = '0;
    loading_cycles = 0;
    run_job("resume of an empty area", d, expect_fail(UNIT_JOB, ERR_CKPT_BAD, 1'b0, 0));
    check("CKPT_INFO.LOADING set while the empty area loads", loading_cycles > 0);
    d.num_cols = 8'd1;
    loading_cycles = 0;
    run_job("resume with a column count", d, expect_fail(UNIT_JOB, ERR_DESC_BAD, 1'b0));
    check("CKPT_INFO.LOADING clear when the resume descriptor fails its check",
          loading_cycles == 0);
  endtask

  // Run-formation checkpoint image of tiles_done finished tiles out of num_entries entries
  task automatic build_tile_ckpt(input logic [47:0] area, input desc_t copy,
                                 input int unsigned tiles_done, input int unsigned wrong_tile,
                                 input logic [31:0] wrong_value,
                                 input logic [63:0] in_count_error = '0,
                                 input logic [63:0] in_sum_error = '0);
    logic [511:0] line;
    int unsigned tile_count;
    longint unsigned boundary;
    tile_count = int'((copy.num_entries + 8191) / 8192);
    boundary = tiles_done >= tile_count ? longint'(copy.num_entries) : 8192 * tiles_done;
    for (int l = 0; l < 4 + 2 * 256; l++) write_line(area + 48'(64 * l), '0);
    write_line(area, pack_desc(copy));
    line = '0;
    line[31:0] = CKPT_MAGIC;
    line[32] = 1'b1;
    line[33] = tiles_done != 0;
    line[127:64] = 64'(boundary);
    line[191:128] = 64'h1234_5678_9abc_def0;
    line[255:192] = 64'(boundary) + in_count_error;
    line[319:256] = 64'h1234_5678_9abc_def0 ^ in_sum_error;
    line[351:320] = tiles_done != 0 ? 32'(tiles_done - 1) : '0;
    line[383:352] = 32'(tiles_done);
    write_line(area + 48'd64, line);
    for (int t = 0; t < 4096; t++) begin
      logic [31:0] count;
      count = 0;
      if (t < tiles_done) count = t == tile_count - 1 ? 32'(copy.num_entries - 8192 * t) : 8192;
      write_bytes(area + 48'(256 + 4 * t), 128'(count), 4);
      if (t == wrong_tile) count = wrong_value;
      write_bytes(area + 48'(256 + 4 * 4096 + 4 * t), 128'(count), 4);
    end
  endtask

  // RF_STATUS as seen while a resumed run formation runs
  bit rf_status_watch = 1'b0;
  int rf_status_active;
  int rf_status_first_tiles;

  always @(posedge clk) begin
    if (rf_status_watch && csr_bus.rf_active) begin
      rf_status_active++;
      if (rf_status_first_tiles < 0) rf_status_first_tiles = int'(csr_bus.rf_tiles);
    end
  end

  // Resume of a run-formation checkpoint: the tile counts decide, and a good one starts
  task automatic test_runform_resume();
    desc_t copy;
    desc_t d;
    logic [47:0] area;
    $display("checking resumes of run-formation checkpoints");
    area = 48'h0000_6100_0000;
    copy = good_merge(0, 16'h0B00, 0);
    copy.opcode = 8'd2;
    copy.src_addr = 64'h0000_7000_0000;
    copy.num_entries = 64'(3 * 8192 + 100);
    copy.table_out_addr = 64'h0000_5800_0000;
    d = good_merge(0, 16'h0B01);
    d.opcode = 8'd3;
    d.src_addr = 64'(area);
    d.entry_size = '0;
    d.num_cols = '0;
    d.out_addr = '0;
    for (int c = 0; c < MAX_COLS; c++) d.cols[c] = '0;

    clear_plan();
    build_tile_ckpt(area, copy, 2, 2, 32'd256);
    run_job("run-formation checkpoint with arrived counts past its tiles", d,
            expect_fail(UNIT_JOB, ERR_CKPT_BAD, 1'b0, 0));

    clear_plan();
    build_tile_ckpt(area, copy, 5, 4096, 0);
    d.tag = 16'h0B02;
    run_job("run-formation checkpoint past the last tile", d,
            expect_fail(UNIT_JOB, ERR_CKPT_BAD, 1'b0, 0));

    clear_plan();
    build_tile_ckpt(area, copy, 2, 4096, 0, 64'd1);
    d.tag = 16'h0B04;
    run_job("run-formation checkpoint with an input count one above its output count", d,
            expect_fail(UNIT_JOB, ERR_CKPT_BAD, 1'b0, 0));

    clear_plan();
    build_tile_ckpt(area, copy, 2, 4096, 0, 64'd0, 64'h0000_0100_0000_0000);
    d.tag = 16'h0B05;
    run_job("run-formation checkpoint with a wrong input sum", d,
            expect_fail(UNIT_JOB, ERR_CKPT_BAD, 1'b0, 0));

    clear_plan();
    build_tile_ckpt(area, copy, 2, 4096, 0);
    preempt_delay = 20;
    d.tag = 16'h0B03;
    rf_status_watch = 1'b1;
    rf_status_active = 0;
    rf_status_first_tiles = -1;
    run_job("run-formation checkpoint of two tiles, then a preempt", d,
            expect_stopped(ST_PREEMPTED, ERR_PREEMPTED, 1'b1));
    rf_status_watch = 1'b0;
    check("RF_STATUS.ACTIVE while the resumed job forms tiles", rf_status_active > 0);
    check_eq("RF_STATUS tiles when the resumed job starts", 64'(rf_status_first_tiles), 64'd2);
    check_eq("resumed cfg opcode", 64'(job_bus.cfg.opcode), 64'(OP_RUNFORM));
    check_eq("resumed tiles_done seed", 64'(job_bus.seed.tiles_done), 64'd2);
    check_eq("resumed out_count seed", job_bus.seed.out_count, 64'(2 * 8192));
    check_eq("resumed ckpt_addr", 64'(job_bus.cfg.ckpt_addr), d.ckpt_addr);
  endtask

  // Merge checkpoint image whose counts fit the run table in table_expected
  logic [31:0] resume_committed[$];
  logic [31:0] resume_arrived[$];

  task automatic build_merge_ckpt(input logic [47:0] area, input desc_t copy);
    logic [511:0] line;
    logic [63:0] committed_total;
    resume_committed.delete();
    resume_arrived.delete();
    committed_total = 0;
    for (int l = 0; l < 4 + 2 * COUNT_LINES; l++) write_line(area + 48'(64 * l), '0);
    for (int r = 0; r < table_expected.size(); r++) begin
      logic [31:0] length;
      logic [31:0] arrived;
      logic [31:0] committed;
      length = 32'(table_expected[r].length);
      arrived = 32'($urandom_range(0, length > 3000 ? 3000 : int'(length)));
      committed = 32'($urandom_range(0, int'(arrived)));
      if (r % 11 == 4) committed = arrived;
      resume_committed.push_back(committed);
      resume_arrived.push_back(arrived);
      committed_total += 64'(committed);
      write_bytes(area + 48'(256 + 4 * r), 128'(committed), 4);
      write_bytes(area + 48'(256 + 4 * (2 ** LEVELS) + 4 * r), 128'(arrived), 4);
    end
    write_line(area, pack_desc(copy));
    line = '0;
    line[31:0] = CKPT_MAGIC;
    line[32] = 1'b1;
    line[33] = 1'b1;
    line[127:64] = committed_total;
    line[191:128] = {$urandom, $urandom};
    line[255:192] = committed_total + 64'd17;
    line[319:256] = {$urandom, $urandom};
    line[351:320] = 32'(table_expected.size() - 1);
    line[383:352] = '0;
    line[511:384] = {$urandom, $urandom, $urandom, $urandom};
    write_line(area + 48'd64, line);
  endtask

  // Resume merges and check each load's counts. A count line is read once per walk of the
  // run table (doc/checkpoint.rst, Loading a checkpoint), so a resume of n runs makes
  // 2 x ceil(n / 16) line reads over its check walk and its load walk.
  task automatic test_merge_resume();
    desc_t copy;
    desc_t d;
    logic [47:0] area;
    int unsigned sizes[3] = '{37, 16, 300};
    $display("checking resumes of merge checkpoints");
    area = 48'h0000_6200_0000;
    foreach (sizes[k]) begin
      int unsigned runs;
      int unsigned reads;
      int unsigned mismatches;
      int unsigned flushes;
      runs = sizes[k];
      clear_plan();
      build_table(runs, k % 3);
      copy = good_merge(runs, 16'(16'h0D00 + k), k % 3);
      build_merge_ckpt(area, copy);
      d = good_merge(0, 16'(16'h0D10 + k));
      d.opcode = 8'd3;
      d.src_addr = 64'(area);
      d.entry_size = '0;
      d.num_cols = '0;
      d.out_addr = '0;
      for (int c = 0; c < MAX_COLS; c++) d.cols[c] = '0;
      reads = count_reads;
      flushes = flush_pulses;
      run_job($sformatf("resume of a %0d-run merge", runs), d, expect_good(runs), 1'b0, runs);

      // Stop here if the resume hangs, because every later job would wait behind it
      if (flush_pulses == flushes) begin
        $display("FAIL tb_job: resume of %0d runs hangs in state %s after %0d count-line reads",
                 runs, u_dut.state.name(), count_reads - reads);
        $fatal(1);
      end

      // Compare each load's counts with the image
      mismatches = 0;
      for (int i = 0; i < load_counts_seen.size() && i < runs; i++) begin
        if (load_counts_seen[i].first !== RUN_LEN_W'(resume_committed[i])
            || load_counts_seen[i].arrived !== RUN_LEN_W'(resume_arrived[i])) begin
          if (mismatches < 4) begin
            $display("ERROR resume of %0d runs, load %0d: first %0d arrived %0d, expected %0d %0d",
                     runs, i, load_counts_seen[i].first, load_counts_seen[i].arrived,
                     resume_committed[i], resume_arrived[i]);
          end
          mismatches++;
        end
      end
      check_eq($sformatf("resume of %0d runs, loads with wrong counts", runs), 64'(mismatches),
               64'd0);
      $display("resume of %0d runs: %0d count-line reads", runs, count_reads - reads);
      check_eq($sformatf("resume of %0d runs, count-line reads", runs), 64'(count_reads - reads),
               64'(2 * ((runs + 15) / 16)));
      check_eq("resumed cfg opcode", 64'(job_bus.cfg.opcode), 64'(OP_MERGE));
      check_eq("resumed cfg num_runs", 64'(job_bus.cfg.num_runs), 64'(runs));
      check_eq("resumed out_count seed", job_bus.seed.out_count,
               memory[(area + 48'd64) >> 6][127:64]);
      check_eq("resumed last_run seed", 64'(job_bus.seed.last_run), 64'(runs - 1));
    end
  endtask

  // Resume descriptor of the checkpoint at area
  function automatic desc_t good_resume(input logic [47:0] area, input logic [15:0] tag);
    desc_t d;
    d = good_merge(0, tag);
    d.opcode = 8'd3;
    d.src_addr = 64'(area);
    d.entry_size = '0;
    d.num_cols = '0;
    d.out_addr = '0;
    for (int c = 0; c < MAX_COLS; c++) d.cols[c] = '0;
    return d;
  endfunction

  // Raise abort or preempt for one cycle, from just after a falling edge
  task automatic command_now(input bit abort);
    #0.5;
    if (abort) csr_bus.abort = 1'b1;
    else csr_bus.preempt = 1'b1;
  endtask

  // Points at which a resume is stopped before its checkpoint loads
  typedef enum {
    STOP_IN_FETCH,
    STOP_IN_SWEEP
  } stop_point_e;

  // Stop a resume at a point before its load and check that its checkpoint still stands
  task automatic stop_resume(input string name, input desc_t d, input stop_point_e point,
                             input int unsigned delay, input bit abort);
    expect_t e;
    fork
      begin
        if (point == STOP_IN_SWEEP) begin
          while (u_dut.state != ibs_job_pkg::S_DECIDE) @(negedge clk);
        end else begin
          while (!(csr_bus.busy && !csr_bus.draining)) @(negedge clk);
        end
        repeat (delay) @(negedge clk);
        if (point == STOP_IN_SWEEP) begin
          check("resume waits for the table sweep", u_dut.state == ibs_job_pkg::S_DECIDE);
        end
        command_now(abort);
      end
    join_none
    e = abort ? expect_stopped(ST_ABORTED, ERR_ABORTED, 1'b0)
        : expect_stopped(ST_PREEMPTED, ERR_PREEMPTED, 1'b0);
    e.loads = 0;
    loading_cycles = 0;
    run_job(name, d, e);
    check_eq($sformatf("%s, CKPT_INFO.LOADING cycles", name), 64'(loading_cycles), 64'd0);
    csr_bus.enable = 1'b1;
  endtask

  // Resumes stopped before their checkpoint loads still report that it stands
  task automatic test_resume_early_stops();
    desc_t d;
    $display("checking resumes stopped during the fetch and the table sweeps");
    for (int k = 0; k < 3; k++) begin
      clear_plan();
      ctrl_latency = 60;
      d = good_resume(48'h0000_6400_0000, 16'(16'h0E00 + k));
      if (k == 2) d.num_cols = 8'd1;
      plan_stands = k != 2;
      stop_resume($sformatf("resume stopped during its fetch, case %0d", k), d, STOP_IN_FETCH,
                  5 + 20 * k, k != 1);
      ctrl_latency = 40;
    end

    // Keep the output table sweeping after a merge, so the resume behind it waits in S_DECIDE
    for (int k = 0; k < 2; k++) begin
      clear_plan();
      build_table(4, 2);
      table_sweep_cycles = 1500;
      run_job($sformatf("merge ahead of a resume, case %0d", k), good_merge(4, 16'(16'h0E10 + k)),
              expect_good(4));
      table_sweep_cycles = 300;
      clear_plan();
      d = good_resume(48'h0000_6400_0000, 16'(16'h0E20 + k));
      plan_stands = 1'b1;
      stop_resume($sformatf("resume stopped during the table sweep, case %0d", k), d,
                  STOP_IN_SWEEP, 10, k == 0);
    end
  endtask

  // Set up a merge of the given number of runs with two key columns and its checkpoint in
  // area, with the control port taking every access at once
  task automatic stand_merge_ckpt(input logic [47:0] area, input int unsigned runs,
                                  input logic [15:0] tag, output desc_t copy);
    ctrl_jitter = 0;
    ctrl_ready_pct = 100;
    clear_plan();
    build_table(runs, 2);
    copy = good_merge(runs, tag, 2);
    build_merge_ckpt(area, copy);
  endtask

  // The check walk of a resume hands no load to the read scheduler, also when it stops
  task automatic test_resume_walk_stops();
    localparam int unsigned RUNS = 37;
    desc_t copy;
    desc_t d;
    expect_t e;
    logic [47:0] area;
    int unsigned reads;
    $display("checking resumes stopped during their check walk");
    area = 48'h0000_6600_0000;

    // Bad reserved word in entry 1, while the load of run 0 waits for its counts
    clear_plan();
    build_table(RUNS, 1);
    copy = good_merge(RUNS, 16'h0F00, 1);
    build_merge_ckpt(area, copy);
    write_bytes(TABLE_BASE + 48'(16 + 12), 128'h1, 4);
    plan_stands = 1'b1;
    d = good_resume(area, 16'h0F01);
    run_job("resume with a bad reserved word in entry 1", d,
            expect_fail(UNIT_JOB, ERR_RUN_BAD, 1'b0, 0, 32'd1, 32'd0), 1'b0, RUNS);
    write_bytes(TABLE_BASE + 48'(16 + 12), 128'h0, 4);

    // Stops at several points of the walk, with a load waiting or not
    for (int k = 0; k < 6; k++) begin
      clear_plan();
      plan_stands = 1'b1;
      d = good_resume(area, 16'(16'h0F10 + k));
      reads = count_reads;
      fork
        begin
          while (u_dut.state != ibs_job_pkg::S_VERIFY) @(negedge clk);
          if (k > 0) begin
            while (!u_dut.load_pending) @(negedge clk);
            repeat (3 * (k - 1)) @(negedge clk);
          end
          check("stop during the check walk", u_dut.state == ibs_job_pkg::S_VERIFY);
          command_now(k % 2 == 0);
        end
      join_none
      e = k % 2 == 0 ? expect_stopped(ST_ABORTED, ERR_ABORTED, 1'b0)
          : expect_stopped(ST_PREEMPTED, ERR_PREEMPTED, 1'b0);
      e.loads = 0;
      run_job($sformatf("resume stopped in its check walk, case %0d", k), d, e, 1'b0, RUNS);
      if (k > 0) check("check walk looked up counts before the stop", count_reads > reads);
      csr_bus.enable = 1'b1;
    end

    // The checkpoint still resumes after the stops
    clear_plan();
    d = good_resume(area, 16'h0F20);
    run_job("resume after the stopped walks", d, expect_good(RUNS), 1'b0, RUNS);
  endtask

  // Stops that the resume watcher raises
  typedef enum {
    STOP_NONE,
    STOP_ABORT,
    STOP_PREEMPT,
    STOP_FAULT,
    STOP_READ_ERROR
  } stop_kind_e;

  // Cycles of one resume counted from its first S_VERIFY cycle, and where its stop was taken
  int watch_walk_end;
  int watch_start_entry;
  int watch_start;
  ibs_job_pkg::state_e watch_stop_state;
  bit watch_stop_begun;

  // Follow a resume from its check walk to its flush, raise the stop at cycle stop_at and keep
  // the read scheduler busy from hold_from to hold_to
  task automatic watch_resume(input stop_kind_e kind, input int stop_at, input int hold_from,
                              input int hold_to);
    int unsigned flushes;
    bit stop_seen;
    int t;
    flushes = flush_pulses;
    watch_walk_end = -1;
    watch_start_entry = -1;
    watch_start = -1;
    watch_stop_state = ibs_job_pkg::S_IDLE;
    watch_stop_begun = 1'b0;
    stop_seen = 1'b0;
    while (u_dut.state != ibs_job_pkg::S_VERIFY && flush_pulses == flushes) @(negedge clk);
    t = 0;
    while (flush_pulses == flushes) begin
      #0.5;

      // Note the walk, the start and the state that takes the stop
      if (u_dut.state == ibs_job_pkg::S_VERIFY && ctrl_bus.rsp_valid) watch_walk_end = t;
      if (u_dut.state == ibs_job_pkg::S_START && watch_start_entry < 0) watch_start_entry = t;
      if (job_bus.start) watch_start = t;
      if (!stop_seen && (u_dut.capture || u_dut.stop_pending
                         || (t == stop_at && kind inside {STOP_ABORT, STOP_PREEMPT}))) begin
        stop_seen = 1'b1;
        watch_stop_state = u_dut.state;
        watch_stop_begun = u_dut.table_begun;
      end

      // Hold the read scheduler busy
      rd_hold = t >= hold_from && t < hold_to;

      // Raise the stop for one cycle
      if (t == stop_at) begin
        unique case (kind)
          STOP_ABORT: csr_bus.abort = 1'b1;
          STOP_PREEMPT: csr_bus.preempt = 1'b1;
          STOP_FAULT: err_drive[PORT_STG] = '{1'b1, UNIT_STAGING, ERR_PAY_ECC, 32'd2, 32'd5};
          STOP_READ_ERROR: ctrl_err_at = ctrl_requests + 1;
          default: begin
          end
        endcase
      end
      @(negedge clk);
      t++;
    end
    rd_hold = 1'b0;
  endtask

  // The count tables and the seed still hold the loaded checkpoint when it is written again
  logic [511:0] loaded_header;

  task automatic check_loaded_counts();
    int unsigned wrong;
    wrong = 0;
    for (int r = 0; r < resume_committed.size(); r++) begin
      if (count_committed[r/16][r%16] !== resume_committed[r]
          || count_arrived[r/16][r%16] !== resume_arrived[r]) begin
        wrong++;
      end
    end
    check_eq("runs whose counts differ from the loaded checkpoint", 64'(wrong), 64'd0);
    check_eq("seed out_count", job_bus.seed.out_count, loaded_header[127:64]);
    check_eq("seed out_sum", job_bus.seed.out_sum, loaded_header[191:128]);
    check_eq("seed in_count", job_bus.seed.in_count, loaded_header[255:192]);
    check_eq("seed in_sum", job_bus.seed.in_sum, loaded_header[319:256]);
  endtask

  // A stopped resume reports the totals it loaded, because no unit moved any entry
  task automatic plan_loaded_resume();
    clear_plan();
    plan_resume = 1'b1;
    plan_out_count = loaded_header[127:64];
    plan_out_sum = loaded_header[191:128];
    plan_in_count = loaded_header[255:192];
    plan_in_sum = loaded_header[319:256];
  endtask

  // Every record of a stopped or failed resume names a checkpoint that stands
  task automatic check_resume_records(input string name);
    foreach (records_seen[i]) begin
      check($sformatf("%s record %0d carries flag [0] or flag [1]", name, i),
            records_seen[i].data[48] || records_seen[i].data[49]);
    end
    if (records_seen.size() > 0) begin
      check_eq($sformatf("%s CKPT_INFO.STANDS against the record", name),
               64'(csr_bus.ckpt_info[1]), 64'(records_seen[records_seen.size()-1].data[49]));
    end
  endtask

  // Tally the state in which a stop was taken
  task automatic count_landing(input string name, inout int unsigned landed[4]);
    unique case (watch_stop_state)
      ibs_job_pkg::S_VERIFY: landed[0]++;
      ibs_job_pkg::S_START: landed[watch_stop_begun ? 2 : 1]++;
      ibs_job_pkg::S_RUN: landed[3]++;
      default: check($sformatf("%s taken in %s", name, watch_stop_state.name()), 1'b0);
    endcase
  endtask

  // Stop a resume at every cycle from the end of its check walk to just after its start. One
  // that started writes its own checkpoint with the loaded counts, and one that did not keeps
  // the loaded checkpoint standing.
  task automatic test_resume_start_stops();
    localparam int unsigned RUNS = 24;
    desc_t copy;
    desc_t d;
    expect_t e;
    logic [47:0] area;
    int walk_end;
    int start_entry;
    int start_at;
    int hold_from;
    int hold_to;
    string variant;
    $display("checking resumes stopped around their start");
    area = 48'h0000_6800_0000;
    stand_merge_ckpt(area, RUNS, 16'h1000, copy);
    loaded_header = memory[(area + 48'd64) >> 6];
    hold_from = -1;
    hold_to = -1;

    // Every unit is idle when the walk passes, so S_START lasts one cycle. With the read
    // scheduler held busy into S_START, the run-table read goes out before the start.
    for (int hold = 0; hold < 2; hold++) begin
      int unsigned landed[2][4];
      int unsigned fault_landed[4];
      variant = hold == 0 ? "units idle" : "read scheduler busy";

      // Time a good resume of the checkpoint
      clear_plan();
      fork
        run_job($sformatf("resume timed for the stop sweep, %s", variant),
                good_resume(area, 16'(16'h1001 + hold)), expect_good(RUNS), 1'b0, RUNS);
        watch_resume(STOP_NONE, -1, hold_from, hold_to);
      join
      walk_end = watch_walk_end;
      start_entry = watch_start_entry;
      start_at = watch_start;
      $display("resume of %0d runs, %s: last walk beat at cycle %0d, S_START at %0d, start at %0d",
               RUNS, variant, walk_end, start_entry, start_at);
      check("resume timing found",
            walk_end >= 0 && start_entry > walk_end && start_at > start_entry);

      // Sweep abort and preempt
      landed = '{default: 0};
      for (int command = 0; command < 2; command++) begin
        string command_name;
        command_name = command == 0 ? "abort" : "preempt";
        for (int at = walk_end - 4; at <= start_at + 4; at++) begin
          string name;
          bit starts;
          name = $sformatf("resume with %s at cycle %0d, %s", command_name, at, variant);
          plan_loaded_resume();
          starts = at >= start_at;
          e = command == 0 ? expect_stopped(ST_ABORTED, ERR_ABORTED, starts)
              : expect_stopped(ST_PREEMPTED, ERR_PREEMPTED, starts);
          e.loads = starts ? -1 : 0;
          d = good_resume(area, 16'(16'h1100 + 16'h200 * hold + 16'h100 * command + at));
          ckpt_check_loaded = 1'b1;
          fork
            run_job(name, d, e, 1'b0, RUNS);
            watch_resume(command == 0 ? STOP_ABORT : STOP_PREEMPT, at, hold_from, hold_to);
          join
          ckpt_check_loaded = 1'b0;
          check_resume_records(name);
          if (at >= walk_end) begin
            check_eq($sformatf("%s, last walk beat", name), 64'(watch_walk_end), 64'(walk_end));
          end
          count_landing(name, landed[command]);
          csr_bus.enable = 1'b1;
        end
        $display("%s, %s: stops in S_VERIFY %0d, S_START before the table read %0d, after it %0d, S_RUN %0d",
                 command_name, variant, landed[command][0], landed[command][1],
                 landed[command][2], landed[command][3]);
        check("stops in S_VERIFY", landed[command][0] > 0);
        check("stops in S_START before the table read", landed[command][1] > 0);
        check("stops in S_RUN", landed[command][3] > 0);
        if (hold == 1) begin
          check("stops in S_START after the table read began", landed[command][2] > 0);
        end
      end

      // A report is taken two cycles after it is raised. A resume that fails before its
      // run-table read begins is not started, and one that fails later is started and stopped.
      fault_landed = '{default: 0};
      for (int at = start_entry - 5; at <= start_entry + 3; at++) begin
        string name;
        bit starts;
        name = $sformatf("resume with a staging fault at cycle %0d, %s", at, variant);
        plan_loaded_resume();
        starts = at + 2 > start_entry;
        e = expect_fail(UNIT_STAGING, ERR_PAY_ECC, starts, starts ? -1 : 0, 32'd2, 32'd5);
        d = good_resume(area, 16'(16'h1500 + 16'h100 * hold + at));
        ckpt_check_loaded = 1'b1;
        fork
          run_job(name, d, e, 1'b0, RUNS);
          watch_resume(STOP_FAULT, at, hold_from, hold_to);
        join
        ckpt_check_loaded = 1'b0;
        check_resume_records(name);
        count_landing(name, fault_landed);
      end
      $display("fault, %s: stops in S_VERIFY %0d, S_START before the table read %0d, after it %0d, S_RUN %0d",
               variant, fault_landed[0], fault_landed[1], fault_landed[2], fault_landed[3]);
      check("faults in S_START before the table read", fault_landed[1] > 0);
      if (hold == 1) begin
        check("faults in S_START after the table read began", fault_landed[2] > 0);
      end

      // Hold the read scheduler busy from the walk's end to ten cycles into S_START
      hold_from = walk_end + 1;
      hold_to = start_entry + 10;
    end

    // Fail the first run-table read after the walk, while S_START waits for it
    plan_loaded_resume();
    ckpt_check_loaded = 1'b1;
    fork
      run_job("resume whose first run-table read fails", good_resume(area, 16'h1800),
              expect_fail(UNIT_READ, ERR_RD_DECERR, 1'b1), 1'b0, RUNS);
      watch_resume(STOP_READ_ERROR, start_entry, hold_from, hold_to);
    join
    ckpt_check_loaded = 1'b0;
    check_resume_records("resume whose first run-table read fails");
    check("read fault taken in S_START after the table read began",
          watch_stop_state == ibs_job_pkg::S_START && watch_stop_begun);

    // The checkpoint still resumes
    clear_plan();
    run_job("resume after the stops around the start", good_resume(area, 16'h1801),
            expect_good(RUNS), 1'b0, RUNS);
    ctrl_jitter = 30;
    ctrl_ready_pct = 70;
  endtask

  // Write a run-table entry once the check walk has passed, and note the states in which the
  // second walk requests the line that holds it and the stop is taken. With hold set, the read
  // scheduler stays busy from the walk to ten cycles into S_START, so the second walk reads the
  // whole table there.
  ibs_job_pkg::state_e changed_read_state;
  ibs_job_pkg::state_e changed_stop_state;

  task automatic change_entry_after_walk(input int unsigned run, input logic [127:0] entry,
                                         input bit hold);
    int unsigned flushes;
    logic [47:0] addr;
    int in_start;
    flushes = flush_pulses;
    addr = TABLE_BASE + 48'(16 * run);
    changed_read_state = ibs_job_pkg::S_IDLE;
    changed_stop_state = ibs_job_pkg::S_IDLE;
    in_start = -1;
    while (u_dut.state != ibs_job_pkg::S_VERIFY && flush_pulses == flushes) @(negedge clk);
    rd_hold = hold;
    while (u_dut.state == ibs_job_pkg::S_VERIFY) @(negedge clk);
    check("check walk passed before the table change", u_dut.state == ibs_job_pkg::S_START);

    // Change the entry before any beat of the second walk returns
    write_bytes(addr, entry, 16);
    while (flush_pulses == flushes) begin
      #0.5;
      if (u_dut.state == ibs_job_pkg::S_START) in_start++;
      if (in_start >= 10) rd_hold = 1'b0;
      if (ctrl_bus.req_valid && ctrl_bus.req_ready && addr >= ctrl_bus.req_addr
          && addr < ctrl_bus.req_addr + 48'(64 * ctrl_bus.req_beats)) begin
        changed_read_state = u_dut.state;
      end
      if (u_dut.capture && changed_stop_state == ibs_job_pkg::S_IDLE) begin
        changed_stop_state = u_dut.state;
      end
      @(negedge clk);
    end
    rd_hold = 1'b0;
  endtask

  // A started resume whose run table changed after its check walk fails RUN_BAD on its second
  // walk. It writes no checkpoint and reports no totals, and the loaded checkpoint still stands.
  task automatic test_resume_table_change();
    localparam int unsigned RUNS = 24;
    desc_t copy;
    logic [47:0] area;
    string kinds[3] = '{"reserved word", "length", "address"};
    $display("checking resumes whose run table changes after the check walk");
    area = 48'h0000_6A00_0000;
    stand_merge_ckpt(area, RUNS, 16'h1900, copy);

    for (int hold = 0; hold < 2; hold++) begin
      for (int kind = 0; kind < 3; kind++) begin
        int unsigned bad_run;
        logic [127:0] good_entry;
        logic [127:0] bad_entry;
        ibs_job_pkg::state_e read_state;
        string name;

        // Spoil an entry of the second burst, or of the first with the table read in S_START
        bad_run = hold == 1 ? 6 + kind : 17 + 2 * kind;
        read_state = hold == 1 ? ibs_job_pkg::S_START : ibs_job_pkg::S_RUN;
        good_entry = {32'd0, 2'd0, table_expected[bad_run].length, 16'd0,
                      table_expected[bad_run].base};
        bad_entry = good_entry;
        unique case (kind)
          0: bad_entry[127:96] = 32'h0000_0100;
          1: bad_entry[64+30] = 1'b1;
          default: bad_entry[7] = 1'b1;
        endcase
        name = $sformatf("resume with a bad %s in entry %0d after the walk, read in %s",
                         kinds[kind], bad_run, read_state.name());

        // Fail the resume on its second walk
        clear_plan();
        fork
          run_job(name, good_resume(area, 16'(16'h1910 + 16'h10 * hold + kind)),
                  expect_fail(UNIT_JOB, ERR_RUN_BAD, 1'b1, bad_run, bad_run), 1'b0, RUNS);
          change_entry_after_walk(bad_run, bad_entry, hold == 1);
        join
        check_eq($sformatf("%s, state of the entry's read", name), 64'(changed_read_state),
                 64'(read_state));
        check_eq($sformatf("%s, state taking the stop", name), 64'(changed_stop_state),
                 64'(ibs_job_pkg::S_RUN));
        check_resume_records(name);

        // Restore the entry and resume the same checkpoint to its end
        write_bytes(TABLE_BASE + 48'(16 * bad_run), good_entry, 16);
        clear_plan();
        run_job($sformatf("resume after the bad %s in entry %0d", kinds[kind], bad_run),
                good_resume(area, 16'(16'h1940 + 16'h10 * hold + kind)), expect_good(RUNS),
                1'b0, RUNS);
        check_eq($sformatf("resume after the bad %s, loads with wrong counts", kinds[kind]),
                 64'(loads_off_checkpoint(RUNS)), 64'd0);
      end
    end
    ctrl_jitter = 30;
    ctrl_ready_pct = 70;
  endtask

  // Own checkpoint areas of a resume around the loaded area at base, and whether each lies
  // apart from it
  typedef struct {
    string name;
    logic [63:0] addr;
    bit apart;
  } placement_t;

  function automatic void own_areas(input logic [47:0] base, output placement_t places[6]);
    logic [63:0] area;
    logic [63:0] size;
    area = 64'(base);
    size = 64'(CKPT_AREA_BYTES);
    places[0] = '{"apart", area + 64'h10_0000, 1'b1};
    places[1] = '{"equal", area, 1'b0};
    places[2] = '{"overlapping its last block", area + size - 64'h100, 1'b0};
    places[3] = '{"overlapping its first block", area - size + 64'h100, 1'b0};
    places[4] = '{"touching its end", area + size, 1'b1};
    places[5] = '{"touching its start", area - size, 1'b1};
  endfunction

  // Count the loads of the last job whose counts differ from the loaded checkpoint
  function automatic int unsigned loads_off_checkpoint(input int unsigned runs);
    int unsigned mismatches;
    mismatches = 0;
    for (int i = 0; i < load_counts_seen.size() && i < runs; i++) begin
      if (load_counts_seen[i].first !== RUN_LEN_W'(resume_committed[i])
          || load_counts_seen[i].arrived !== RUN_LEN_W'(resume_arrived[i])) begin
        mismatches++;
      end
    end
    return mismatches;
  endfunction

  // A started resume whose own checkpoint write the checkpoint manager refuses leaves the loaded
  // checkpoint standing when its own area lies apart from the loaded one, and sets no flag when
  // the two share a byte. A refused cleared checkpoint sets no flag either.
  task automatic test_resume_ckpt_refused();
    localparam int unsigned RUNS = 24;
    desc_t copy;
    desc_t d;
    desc_t rf_copy;
    expect_t e;
    placement_t places[6];
    logic [47:0] area;
    logic [47:0] rf_area;
    int walk_end;
    int start_entry;
    int hold_from;
    int hold_to;
    string name;
    $display("checking started resumes whose own checkpoint write is refused");
    area = 48'h0000_6C00_0000;
    stand_merge_ckpt(area, RUNS, 16'h1A00, copy);
    own_areas(area, places);

    // Preempt in S_RUN, for every placement of the own area
    foreach (places[k]) begin
      clear_plan();
      ckpt_refuse = 1'b1;
      preempt_delay = 20;
      d = good_resume(area, 16'(16'h1A10 + k));
      d.ckpt_addr = places[k].addr;
      name = $sformatf("preempted resume, own area %s, write refused", places[k].name);
      run_job(name, d, expect_stopped(ST_PREEMPTED, ERR_PREEMPTED, 1'b1), 1'b0, RUNS);
      check_eq($sformatf("%s, flag [1]", name), 64'(records_seen[records_seen.size()-1].data[49]),
               64'(places[k].apart));
    end

    // Abort and a staging fault in S_RUN, own area apart and equal
    for (int k = 0; k < 2; k++) begin
      clear_plan();
      ckpt_refuse = 1'b1;
      abort_delay = 25;
      d = good_resume(area, 16'(16'h1A20 + k));
      d.ckpt_addr = places[k].addr;
      run_job($sformatf("aborted resume, own area %s, write refused", places[k].name), d,
              expect_stopped(ST_ABORTED, ERR_ABORTED, 1'b1), 1'b0, RUNS);
      csr_bus.enable = 1'b1;

      clear_plan();
      ckpt_refuse = 1'b1;
      faults.push_back('{PORT_STG, 30, '{1'b1, UNIT_STAGING, ERR_PAY_ECC, 32'd4, 32'd9}});
      d = good_resume(area, 16'(16'h1A30 + k));
      d.ckpt_addr = places[k].addr;
      run_job($sformatf("resume with a staging fault, own area %s, write refused",
                        places[k].name), d,
              expect_fail(UNIT_STAGING, ERR_PAY_ECC, 1'b1, -1, 32'd4, 32'd9), 1'b0, RUNS);
    end

    // Time the resume with the units idle, then with the read scheduler held busy from the
    // end of the walk to ten cycles into S_START
    clear_plan();
    fork
      run_job("resume timed with the units idle", good_resume(area, 16'h1A40), expect_good(RUNS),
              1'b0, RUNS);
      watch_resume(STOP_NONE, -1, -1, -1);
    join
    hold_from = watch_walk_end + 1;
    hold_to = watch_start_entry + 10;
    clear_plan();
    fork
      run_job("resume timed with the read scheduler busy", good_resume(area, 16'h1A41),
              expect_good(RUNS), 1'b0, RUNS);
      watch_resume(STOP_NONE, -1, hold_from, hold_to);
    join
    walk_end = watch_walk_end;
    start_entry = watch_start_entry;
    $display("resume of %0d runs, read scheduler busy: last walk beat at cycle %0d, S_START at %0d",
             RUNS, walk_end, start_entry);
    check("resume timing found with the read scheduler busy", start_entry > walk_end);

    // A fault or a failed run-table read taken in S_START once the table read has begun still
    // starts the resume, which then stops
    for (int k = 0; k < 2; k++) begin
      for (int at = start_entry; at <= start_entry + 2; at++) begin
        clear_plan();
        ckpt_refuse = 1'b1;
        d = good_resume(area, 16'(16'h1A50 + 16'h10 * k + at));
        d.ckpt_addr = places[k].addr;
        name = $sformatf("resume with a staging fault at cycle %0d in S_START, own area %s, write refused",
                         at, places[k].name);
        fork
          run_job(name, d, expect_fail(UNIT_STAGING, ERR_PAY_ECC, 1'b1, -1, 32'd2, 32'd5), 1'b0,
                  RUNS);
          watch_resume(STOP_FAULT, at, hold_from, hold_to);
        join
        check($sformatf("%s, taken in S_START after the table read began", name),
              watch_stop_state == ibs_job_pkg::S_START && watch_stop_begun);
      end
      clear_plan();
      ckpt_refuse = 1'b1;
      d = good_resume(area, 16'(16'h1A70 + k));
      d.ckpt_addr = places[k].addr;
      name = $sformatf("resume whose first run-table read fails, own area %s, write refused",
                       places[k].name);
      fork
        run_job(name, d, expect_fail(UNIT_READ, ERR_RD_DECERR, 1'b1), 1'b0, RUNS);
        watch_resume(STOP_READ_ERROR, start_entry, hold_from, hold_to);
      join
      check($sformatf("%s, taken in S_START after the table read began", name),
            watch_stop_state == ibs_job_pkg::S_START && watch_stop_begun);
    end

    // A refused cleared checkpoint after a failed end-of-job count, own area apart
    clear_plan();
    ckpt_refuse = 1'b1;
    plan_out_count = plan_in_count + 1;
    d = good_resume(area, 16'h1A80);
    d.ckpt_addr = places[0].addr;
    run_job("resume with a count mismatch, cleared write refused", d,
            expect_fail(UNIT_INTEGRITY, ERR_COUNT, 1'b1, RUNS), 1'b0, RUNS);

    // The loaded checkpoint still resumes to the end
    clear_plan();
    run_job("resume after the refused writes", good_resume(area, 16'h1A81), expect_good(RUNS),
            1'b0, RUNS);
    check_eq("resume after the refused writes, loads with wrong counts",
             64'(loads_off_checkpoint(RUNS)), 64'd0);

    // A refused cleared checkpoint of a merge whose run-table read fails ahead of its start
    clear_plan();
    ckpt_refuse = 1'b1;
    build_table(64, 2);
    ctrl_err_at = ctrl_requests + 3;
    e = expect_fail(UNIT_READ, ERR_RD_DECERR, 1'b0, 0);
    e.cleared_ckpt = 1'b1;
    run_job("merge with a run-table read fault, cleared write refused", good_merge(64, 16'h1A82),
            e);

    // A run-formation resume whose run-table write fails checkpoints its tiles, and that write
    // is refused
    rf_area = 48'h0000_6E00_0000;
    rf_copy = good_runform(0, 16'h1A90);
    rf_copy.num_entries = 64'(3 * 8192 + 100);
    build_tile_ckpt(rf_area, rf_copy, 2, 4096, 0);
    own_areas(rf_area, places);
    for (int k = 0; k < 2; k++) begin
      clear_plan();
      ckpt_refuse = 1'b1;
      rec_err_next = 1'b1;
      d = good_resume(rf_area, 16'(16'h1A91 + k));
      d.ckpt_addr = places[k].addr;
      run_job($sformatf("run-formation resume whose run-table write fails, own area %s, write refused",
                        places[k].name), d, expect_fail(UNIT_WRITE, ERR_WR_RESP, 1'b1, 0));
    end
    clear_plan();
    run_job("run-formation resume after the refused writes", good_resume(rf_area, 16'h1A93),
            expect_good(0));
    ctrl_jitter = 30;
    ctrl_ready_pct = 70;
  endtask

  // A job runs with the TIMEOUT value of its descriptor fetch
  task automatic test_timeout_load();
    desc_t d;
    int unsigned stale;
    $display("checking the timeout taken at the descriptor fetch");
    clear_plan();
    build_table(64, 2);
    csr_bus.timeout = 32'h0000_1234;
    fork
      begin
        while (!csr_bus.busy) @(negedge clk);
        repeat (3) @(negedge clk);
        csr_bus.timeout = 32'h0000_5678;
      end
    join_none
    ctrl_timeouts.delete();
    run_job("merge with TIMEOUT written after its fetch", good_merge(64, 16'h0740),
            expect_good(64));
    stale = 0;
    foreach (ctrl_timeouts[i]) if (ctrl_timeouts[i] !== 32'h0000_1234) stale++;
    check_eq("control reads timed with another TIMEOUT", 64'(stale), 64'd0);
    check_eq("control reads of the job", 64'(ctrl_timeouts.size()), 64'd5);
    check_eq("job timeout after the job", 64'(job_bus.cfg.timeout), 64'h0000_1234);

    clear_plan();
    csr_bus.timeout = 32'h0000_9ABC;
    ctrl_err_at = ctrl_requests + 1;
    ctrl_timeouts.delete();
    d = good_merge(8, 16'h0741);
    run_job("descriptor read fault with a new TIMEOUT", d,
            expect_fail(UNIT_READ, ERR_RD_DECERR, 1'b0, 0), 1'b1);
    check_eq("descriptor read timed with its own TIMEOUT", 64'(ctrl_timeouts[0]),
             64'h0000_9ABC);
    csr_bus.timeout = 32'h0000_4321;
  endtask

  // A run-table write that fails still checkpoints the committed tiles
  task automatic test_table_error();
    desc_t d;
    $display("checking a failed run-table write");
    clear_plan();
    d = good_runform(0, 16'h0C00);
    rec_err_next = 1'b1;
    run_job("run formation whose run-table write fails", d,
            expect_fail(UNIT_WRITE, ERR_WR_RESP, 1'b1, 0));
  endtask

  // A time-out restarts the stop timer as a response would
  task automatic test_stop_timing();
    desc_t d;
    logic [7:0] port_units[2] = '{UNIT_READ, UNIT_WRITE};
    logic [7:0] port_codes[2] = '{ERR_RD_TIMEOUT, ERR_WR_TIMEOUT};
    int unsigned ports[2] = '{PORT_RD, PORT_WR};
    $display("checking CKPT_CYCLES after a response time-out");
    for (int i = 0; i < 2; i++) begin
      clear_plan();
      build_table(16, 2);
      faults.push_back('{ports[i], 2000, '{1'b1, port_units[i], port_codes[i], 32'd3, 32'd8}});
      d = good_merge(16, 16'(16'h700 + i));
      done_delay = 4000;
      ckpt_cycles_pulses = 0;
      run_job($sformatf("time-out on port %0d", ports[i]), d,
              expect_fail(port_units[i], port_codes[i], 1'b1, -1, 32'd3, 32'd8));
      done_delay = 100;
      check("CKPT_CYCLES written once", ckpt_cycles_pulses == 1);
      check($sformatf("CKPT_CYCLES %0d counts from the time-out", ckpt_cycles_seen),
            ckpt_cycles_seen > 32'(stop_idle_delay + CKPT_WRITE_CYCLES)
            && ckpt_cycles_seen < 32'(stop_idle_delay + CKPT_WRITE_CYCLES + 400));
    end
  endtask

  task automatic test_bad_runs();
    desc_t d;
    $display("checking bad run-table entries");
    for (int k = 0; k < 5; k++) begin
      int unsigned bad_run;
      logic [127:0] entry;
      clear_plan();
      build_table(40, k == 4 ? 2 : 1);
      bad_run = k == 0 ? 0 : 3 + 7 * k;
      entry   = {32'd0, 2'd0, table_expected[bad_run].length, 16'd0, table_expected[bad_run].base};
      unique case (k)
        0: entry[5] = 1'b1;
        1: entry[64+30] = 1'b1;
        2: entry[96] = 1'b1;
        3: entry[48] = 1'b1;
        default: entry[6] = 1'b1;
      endcase
      write_bytes(TABLE_BASE + 48'(16 * bad_run), entry, 16);
      d = good_merge(40, 16'(16'h400 + k), k == 4 ? 2 : 1);
      run_job($sformatf("bad run %0d kind %0d", bad_run, k), d, expect_fail(
              UNIT_JOB, ERR_RUN_BAD, 1'b1, bad_run, bad_run));
    end
  endtask

  task automatic test_unit_errors();
    desc_t d;
    expect_t e;
    logic [7:0] unit_codes[ERR_PORTS] = '{
        UNIT_READ,
        UNIT_STAGING,
        UNIT_TREE,
        UNIT_OUT,
        UNIT_INTEGRITY,
        UNIT_WRITE,
        UNIT_CKPT
    };
    logic [7:0] error_codes[ERR_PORTS] = '{
        ERR_RD_TIMEOUT,
        ERR_PAY_ECC,
        ERR_TREE_PARITY,
        8'h60,
        ERR_IN_ORDER,
        ERR_WR_RESP,
        ERR_CKPT_ECC
    };
    $display("checking unit errors");
    for (int p = 0; p < ERR_PORTS; p++) begin
      clear_plan();
      build_table(24, 2);
      faults.push_back('{p, 30, '{1'b1, unit_codes[p], error_codes[p], 32'(p + 7), 32'(4 * p + 1)}
                       });
      faults.push_back('{(p + 1) % ERR_PORTS, 40, '{1'b1, UNIT_READ, ERR_RD_DECERR, 32'd1, 32'd1}});
      d = good_merge(24, 16'(16'h500 + p));
      e = expect_fail(unit_codes[p], error_codes[p], 1'b1, -1, 32'(p + 7), 32'(4 * p + 1));
      run_job($sformatf("error on port %0d", p), d, e);
    end

    // Two faults in one cycle, the lower unit code wins
    clear_plan();
    build_table(24, 2);
    faults.push_back('{PORT_TREE, 25, '{1'b1, UNIT_TREE, ERR_KEY_ECC, 32'd9, 32'd2}});
    faults.push_back('{PORT_STG, 25, '{1'b1, UNIT_STAGING, ERR_PAY_ECC, 32'd5, 32'd3}});
    faults.push_back('{PORT_INT, 25, '{1'b1, UNIT_INTEGRITY, ERR_OUT_ORDER, 32'd1, 32'd0}});
    d = good_merge(24, 16'h510);
    run_job("two faults in one cycle", d, expect_fail(UNIT_STAGING, ERR_PAY_ECC, 1'b1, -1, 5, 3));
    clear_plan();
    faults.push_back('{PORT_INT, 25, '{1'b1, UNIT_INTEGRITY, ERR_OUT_ORDER, 32'd1, 32'd0}});
    faults.push_back('{PORT_WR, 25, '{1'b1, UNIT_WRITE, ERR_WR_TIMEOUT, 32'd0, 32'd0}});
    d = good_merge(24, 16'h511);
    run_job("write before integrity", d, expect_fail(UNIT_WRITE, ERR_WR_TIMEOUT, 1'b1));

    // Read fault on the descriptor
    clear_plan();
    ctrl_err_at = ctrl_requests + 1;
    d = good_merge(64, 16'h513);
    run_job("descriptor read fault", d, expect_fail(UNIT_READ, ERR_RD_DECERR, 1'b0, 0), 1'b1);

    // Read fault on a run-table burst ahead of the start
    clear_plan();
    build_table(64, 2);
    ctrl_err_at = ctrl_requests + 3;
    d = good_merge(64, 16'h512);
    e = expect_fail(UNIT_READ, ERR_RD_DECERR, 1'b0, 0);
    e.cleared_ckpt = 1'b1;
    run_job("run-table read fault", d, e);

    // Read fault with many table reads in flight behind it
    clear_plan();
    build_table(4096, 1);
    ctrl_err_at = ctrl_requests + 10;
    ctrl_outstanding_max = 0;
    d = good_merge(4096, 16'h514, 1);
    run_job("run-table read fault in flight", d, e);
    check("reads in flight behind the fault", ctrl_outstanding_max > 8);
    check("no load past the failed read", loads_seen.size() <= 8 * 16);
  endtask

  // A run-table read that fails while the units still sweep their tables ends the job without
  // a start and without waiting for the sweeps
  task automatic test_early_fault();
    desc_t d;
    expect_t e;
    longint unsigned failed_at;
    longint unsigned idle_at;
    bit sweep_ended;
    $display("checking a run-table read fault during the table sweeps");
    clear_plan();
    build_table(8, 2);
    table_sweep_cycles = 4100;
    d = good_merge(8, 16'h518);
    run_job("merge ahead of a long sweep", d, expect_good(8));

    clear_plan();
    build_table(8, 2);
    ctrl_latency = TABLE_LATENCY;
    ctrl_jitter = 0;
    ctrl_err_at = ctrl_requests + 2;
    failed_at = 0;
    idle_at = 0;
    sweep_ended = 1'b0;
    fork
      begin
        while (!(ctrl_bus.rsp_valid && ctrl_bus.rsp_err)) @(negedge clk);
        failed_at = cycle;
        sweep_ended = !table_sweep_on;
        while (!job_bus.flush) begin
          if (!table_sweep_on) sweep_ended = 1'b1;
          @(negedge clk);
        end
        while (csr_bus.busy) @(negedge clk);
        idle_at = cycle;
      end
    join_none
    d = good_merge(8, 16'h519);
    e = expect_fail(UNIT_READ, ERR_RD_DECERR, 1'b0, 0);
    e.cleared_ckpt = 1'b1;
    run_job("run-table read fault during the sweeps", d, e);
    $display("MEASURE job_early_fault_idle_cycles %0d cycles (target <= 4096)",
             idle_at - failed_at);
    check("fault seen before idle", failed_at != 0 && idle_at > failed_at);
    check("records written while the tables are swept", !sweep_ended);
    check("idle within the fault budget", idle_at - failed_at <= 4096);
    ctrl_latency = 40;
    ctrl_jitter = 30;
    table_sweep_cycles = 300;
  endtask

  // Ring the doorbell at every cycle offset that puts the first run-table read next to the end
  // of the output table sweep, where all_idle rises
  task automatic test_start_window();
    desc_t d;
    $display("checking starts next to the end of a table sweep");
    ctrl_latency = 40;
    ctrl_jitter = 0;
    ctrl_ready_pct = 100;
    for (int delay = 200; delay < 280; delay++) begin
      clear_plan();
      build_table(4, 2);
      repeat (delay) @(negedge clk);
      d = good_merge(4, 16'(16'hA00 + delay), 2);
      run_job($sformatf("doorbell %0d cycles after the flush", delay), d, expect_good(4));
    end
    ctrl_jitter = 30;
    ctrl_ready_pct = 70;
  endtask

  task automatic test_commands();
    desc_t   d;
    expect_t e;
    $display("checking abort and preempt");
    enable_clr_pulses = 0;
    clear_plan();
    build_table(300, 2);
    abort_delay = 40;
    d = good_merge(300, 16'h600);
    e = expect_stopped(ST_ABORTED, ERR_ABORTED, 1'b1);
    run_job("abort", d, e);
    check("abort cleared enable", !csr_bus.enable);
    check_eq("enable_clr pulses", 64'(enable_clr_pulses), 64'd1);

    // No fetch while disabled
    clear_plan();
    d = good_merge(8, 16'h601);
    write_line(SQ_BASE + 48'({csr_bus.sq_tail, 6'd0}), pack_desc(d));
    csr_bus.sq_tail = ring_next(csr_bus.sq_tail, csr_bus.sq_size);
    repeat (200) @(negedge clk);
    check("no fetch while disabled", csr_bus.sq_head != csr_bus.sq_tail && !csr_bus.busy);
    csr_bus.enable = 1'b1;
    build_table(8, 2);
    job_runs = 8;
    loads_seen.delete();
    records_seen.delete();
    wait_flush("queued job");
    check("queued job ran after enable", csr_bus.sq_head == csr_bus.sq_tail);
    csr_bus.cq_head = csr_bus.cq_tail;
    csr_bus.eq_head = csr_bus.eq_tail;

    clear_plan();
    build_table(300, 2);
    preempt_delay = 35;
    d = good_merge(300, 16'h602);
    e = expect_stopped(ST_PREEMPTED, ERR_PREEMPTED, 1'b1);
    run_job("preempt", d, e);
    check("preempt kept enable", csr_bus.enable);
    check_eq("enable_clr pulses after preempt", 64'(enable_clr_pulses), 64'd1);

    clear_plan();
    abort_delay = 30;
    preempt_delay = 30;
    d = good_merge(300, 16'h603);
    e = expect_stopped(ST_ABORTED, ERR_ABORTED, 1'b1);
    run_job("abort and preempt together", d, e);
    check("abort with preempt cleared enable", !csr_bus.enable);
    csr_bus.enable = 1'b1;

    clear_plan();
    build_table(12, 2);
    abort_after_done = 1'b1;
    d = good_merge(12, 16'h604);
    run_job("abort after out_done", d, expect_good(12));
    check("late abort kept enable", csr_bus.enable);

    // Abort while the descriptor is fetched
    clear_plan();
    build_table(12, 2);
    ctrl_latency = 60;
    fork
      begin
        while (!(csr_bus.busy && !csr_bus.draining)) @(negedge clk);
        repeat (5) @(negedge clk);
        #0.5 csr_bus.abort = 1'b1;
      end
    join_none
    d = good_merge(12, 16'h605);
    e = expect_stopped(ST_ABORTED, ERR_ABORTED, 1'b0);
    run_job("abort during fetch", d, e);
    ctrl_latency   = 40;
    csr_bus.enable = 1'b1;
  endtask

  // Table fetch time at a read latency close to the AXI port's
  task automatic test_table_rate();
    desc_t d;
    longint unsigned started;
    longint unsigned loaded;
    $display("checking run-table fetch rate");
    clear_plan();
    build_table(4096, 2);
    ctrl_latency = TABLE_LATENCY;
    ctrl_jitter = 8;
    ctrl_ready_pct = 100;
    load_ready_pct = 100;
    started = 0;
    loaded = 0;
    fork
      begin
        while (!job_bus.start) @(negedge clk);
        started = cycle;
        while (loads_seen.size() < 4096) @(negedge clk);
        loaded = cycle;
      end
    join_none
    d = good_merge(4096, 16'h900, 2);
    run_job("table fetch rate", d, expect_good(4096));
    $display("MEASURE job_table_load_cycles %0d cycles (target < %0d)", loaded - started,
             TABLE_LOAD_TARGET);
    check("4096-run table loaded in time",
          loaded > started && loaded - started < TABLE_LOAD_TARGET);
    ctrl_latency = 40;
    ctrl_jitter = 30;
    ctrl_ready_pct = 70;
    load_ready_pct = 60;
  endtask

  task automatic test_integrity();
    desc_t d;
    $display("checking end-of-job totals");
    clear_plan();
    build_table(9, 0);
    plan_out_count = plan_in_count + 1;
    d = good_merge(9, 16'h700, 0);
    run_job("count mismatch", d, expect_fail(UNIT_INTEGRITY, ERR_COUNT, 1'b1, 9));
    clear_plan();
    plan_out_sum = plan_in_sum ^ 64'h10;
    d = good_merge(9, 16'h701, 0);
    run_job("checksum mismatch", d, expect_fail(UNIT_INTEGRITY, ERR_CHECKSUM, 1'b1, 9));
  endtask

  task automatic test_rings();
    desc_t d;
    expect_t e;
    logic [15:0] head;
    $display("checking full rings");

    // Completion ring full, the record waits for a free slot
    clear_plan();
    build_table(10, 2);
    head = ring_next(csr_bus.cq_tail, csr_bus.cq_size);
    csr_bus.cq_head = head;
    cq_wait_cycles = 0;
    fork
      begin
        while (cq_wait_cycles < 300) @(negedge clk);
        check("no completion record while full", records_seen.size() == 0);
        csr_bus.cq_head = ring_next(head, csr_bus.cq_size);
      end
    join_none
    d = good_merge(10, 16'h800);
    run_job("completion ring full", d, expect_good(10));
    check("completion waited", cq_wait_cycles >= 300);

    // Error ring full, the record is dropped
    clear_plan();
    build_table(10, 2);
    csr_bus.eq_head = ring_next(csr_bus.eq_tail, csr_bus.eq_size);
    faults.push_back('{PORT_TREE, 20, '{1'b1, UNIT_TREE, ERR_TREE_PARITY, 32'd3, 32'd0}});
    d = good_merge(10, 16'h801);
    e = expect_fail(UNIT_TREE, ERR_TREE_PARITY, 1'b1, -1, 3, 0);
    e.eq_drop = 1'b1;
    run_job("error ring full", d, e);
    csr_bus.eq_head = csr_bus.eq_tail;

    // A failed record write leaves the tail
    clear_plan();
    build_table(10, 2);
    rec_err_next = 1'b1;
    d = good_merge(10, 16'h802);
    begin
      logic [15:0] tail;
      tail = csr_bus.cq_tail;
      job_runs = 10;
      write_line(SQ_BASE + 48'({csr_bus.sq_tail, 6'd0}), pack_desc(d));
      loads_seen.delete();
      records_seen.delete();
      csr_bus.sq_tail = ring_next(csr_bus.sq_tail, csr_bus.sq_size);
      wait_flush("failed record write");
      check_eq("cq_tail after failed write", 64'(csr_bus.cq_tail), 64'(tail));
      check_eq("one record attempt", 64'(records_seen.size()), 64'd1);
    end

    // Three descriptors behind one doorbell run in ring order
    clear_plan();
    build_table(6, 0);
    loads_seen.delete();
    records_seen.delete();
    job_runs = 6;
    for (int k = 0; k < 3; k++) begin
      d = good_merge(6, 16'(16'h820 + k), 0);
      write_line(SQ_BASE + 48'({ring_next_n(csr_bus.sq_tail, csr_bus.sq_size, k), 6'd0}), pack_desc(
                 d));
    end
    @(negedge clk);
    csr_bus.sq_tail = ring_next_n(csr_bus.sq_tail, csr_bus.sq_size, 3);
    for (int k = 0; k < 3; k++) begin
      wait_flush($sformatf("queued job %0d", k));
      loads_seen.delete();
    end
    check_eq("queued records", 64'(records_seen.size()), 64'd3);
    for (int k = 0; k < 3 && k < records_seen.size(); k++) begin
      check_eq($sformatf("queued record %0d tag", k), 64'(records_seen[k].data[15:0]),
               64'(16'h820 + k));
      check_eq($sformatf("queued record %0d status", k), 64'(records_seen[k].data[31:24]),
               64'(ST_GOOD));
    end
    check_eq("sq_head after queue", 64'(csr_bus.sq_head), 64'(csr_bus.sq_tail));
    csr_bus.cq_head = csr_bus.cq_tail;

    // Many jobs around a small ring
    for (int k = 0; k < 6; k++) begin
      clear_plan();
      build_table(5, 1);
      d = good_merge(5, 16'(16'h810 + k), 1);
      run_job($sformatf("wrap %0d", k), d, expect_good(5));
      csr_bus.cq_head = csr_bus.cq_tail;
    end
  endtask

  // Descriptors are fetched during the output table sweep, and nothing is started before its end
  task automatic test_sweep_overlap();
    $display("checking the fetch overlap with table sweeps: %0d fetches in a sweep",
             fetches_in_sweep);
    check("descriptor fetched during a table sweep", fetches_in_sweep > 0);
    check_eq("starts, run loads and checkpoint loads during a table sweep",
             64'(handed_in_sweep), 64'd0);
  endtask

  initial begin
    csr_bus.enable  = 1'b0;
    csr_bus.abort   = 1'b0;
    csr_bus.preempt = 1'b0;
    csr_bus.timeout = 32'h0000_4321;
    csr_bus.sq_base = SQ_BASE;
    csr_bus.sq_size = 4'd2;
    csr_bus.sq_tail = '0;
    csr_bus.cq_base = CQ_BASE;
    csr_bus.cq_size = 4'd2;
    csr_bus.cq_head = '0;
    csr_bus.eq_base = EQ_BASE;
    csr_bus.eq_size = 4'd3;
    csr_bus.eq_head = '0;
    void'($urandom(32'h1B5_0001));
    $display("tb_job: reset");
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check_eq("job timeout after reset", 64'(job_bus.cfg.timeout), 64'(TIMEOUT_RESET));
    check_eq("job opcode after reset", 64'(job_bus.cfg.opcode), 64'd0);
    csr_bus.enable = 1'b1;
    test_good_merge();
    test_bad_descriptors();
    test_src_alignment();
    test_runform_boundaries();
    test_unsupported();
    test_runform_resume();
    test_merge_resume();
    test_resume_early_stops();
    test_resume_walk_stops();
    test_resume_start_stops();
    test_resume_table_change();
    test_timeout_load();
    test_bad_runs();
    test_unit_errors();
    test_early_fault();
    test_start_window();
    test_stop_timing();
    test_table_error();
    test_commands();
    test_table_rate();
    test_integrity();
    test_rings();
    test_ids_retired();
    test_sweep_overlap();
    test_resume_ckpt_refused();
    repeat (10) @(negedge clk);
    if (errors == 0 && checks > 0) begin
      $display("PASS tb_job: %0d checks", checks);
      $finish;
    end else begin
      $display("FAIL tb_job: %0d errors in %0d checks", errors, checks);
      $fatal(1);
    end
  end

endmodule
