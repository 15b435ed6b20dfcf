// Job engine

module ibs_job_engine #(
    parameter int unsigned LEVELS = 12
) (
    input logic clk,
    input logic rst_n,
    ibs_csr_if.engine csr,
    ibs_job_if.engine job,
    ibs_ctrl_rd_if.engine ctrl,
    ibs_run_load_if.engine load,
    ibs_rec_wr_if.src rec,
    ibs_err_if.dst err_rd,
    ibs_err_if.dst err_stg,
    ibs_err_if.dst err_tree,
    ibs_err_if.dst err_out,
    ibs_err_if.dst err_int,
    ibs_err_if.dst err_wr
);
  import ibs_pkg::*;

  localparam int unsigned RUN_W = LEVELS;
  localparam int unsigned RUN_COUNT_W = LEVELS + 1;
  localparam int unsigned RUNS_PER_BEAT = 4;
  localparam int unsigned TABLE_BURST_BEATS = 4;
  localparam int unsigned TABLE_BURST_BYTES = TABLE_BURST_BEATS * BEAT_BYTES;
  localparam int unsigned BEAT_BUF_DEPTH = CTRL_TAGS * TABLE_BURST_BEATS;
  localparam int unsigned BEAT_BUF_ADDR_W = $clog2(BEAT_BUF_DEPTH);
  localparam int unsigned BEAT_BUF_CNT_W = $clog2(BEAT_BUF_DEPTH + 1);
  localparam int unsigned CTRL_PENDING_W = $clog2(CTRL_TAGS + 1);
  localparam int unsigned RING_IDX_W = 16;
  localparam int unsigned ERR_PORTS = 6;
  localparam logic [15:0] MAX_RUNS = 16'(1 << LEVELS);

  typedef enum logic [4:0] {
    S_IDLE,
    S_FETCH,
    S_FETCH_WAIT,
    S_CHECK,
    S_DECIDE,
    S_START,
    S_RUN,
    S_DRAIN,
    S_COMPARE,
    S_VERDICT,
    S_EQ_SLOT,
    S_EQ_WRITE,
    S_EQ_WAIT,
    S_CQ_SLOT,
    S_CQ_WRITE,
    S_CQ_WAIT,
    S_FLUSH
  } state_e;

  // Descriptor as laid out in memory, byte 0 in the low bits
  typedef struct packed {
    logic [63:0] table_out_addr;
    logic [63:0] num_entries;
    col_t [MAX_COLS-1:0] cols;
    logic [63:0] ckpt_addr;
    logic [63:0] out_addr;
    logic [63:0] src_addr;
    logic [7:0] flags;
    logic [7:0] num_cols;
    logic [15:0] num_runs;
    logic [15:0] tag;
    logic [7:0] entry_size;
    logic [7:0] opcode;
  } desc_t;

  // Run-table entry as laid out in memory
  typedef struct packed {
    logic [31:0] reserved;
    logic [31:0] length;
    logic [63:0] base;
  } table_entry_t;

  // Checked run-table entry as buffered
  typedef struct packed {
    logic bad;
    logic [AXI_ADDR_W-1:0] base;
    logic [RUN_LEN_W-1:0] length;
  } run_entry_t;

  typedef run_entry_t [RUNS_PER_BEAT-1:0] run_beat_t;

  // Completion and error record
  typedef struct packed {
    logic [63:0] reserved_hi;
    logic [63:0] cycles;
    logic [63:0] in_sum;
    logic [63:0] in_count;
    logic [63:0] out_sum;
    logic [63:0] out_count;
    logic [31:0] offset;
    logic [31:0] run;
    logic [7:0]  reserved_lo;
    logic [7:0]  flags;
    logic [7:0]  code;
    logic [7:0]  unit;
    logic [7:0]  status;
    logic [7:0]  opcode;
    logic [15:0] tag;
  } record_t;

  // Outcome of a job that did not end good
  typedef struct packed {
    logic valid;
    logic [7:0] status;
    logic [7:0] unit;
    logic [7:0] code;
    logic [31:0] run;
    logic [31:0] offset;
  } reason_t;

  state_e state;

  // Ring indices
  logic [RING_IDX_W-1:0] sq_head;
  logic [RING_IDX_W-1:0] cq_tail;
  logic [RING_IDX_W-1:0] eq_tail;
  logic [RING_IDX_W-1:0] sq_mask;
  logic [RING_IDX_W-1:0] cq_mask;
  logic [RING_IDX_W-1:0] eq_mask;
  logic sq_pending;
  logic cq_full;
  logic eq_full;

  // Descriptor and its checks
  desc_t desc;
  logic key_ok;
  logic src_entry_aligned;
  logic opcode_ok;
  logic common_ok;
  logic merge_ok;
  logic runform_ok;
  logic resume_ok;
  logic desc_ok;

  // Control reads
  logic ctrl_req_valid;
  logic [AXI_ADDR_W-1:0] ctrl_req_addr;
  logic [2:0] ctrl_req_beats;
  logic [CTRL_TAG_W-1:0] ctrl_req_tag;
  logic [CTRL_TAG_W-1:0] ctrl_next_tag;
  logic [CTRL_PENDING_W-1:0] ctrl_pending;
  logic ctrl_raise;
  logic desc_fetch;
  logic ctrl_last;

  // Run-table fetch and load
  logic [AXI_ADDR_W-1:0] table_addr;
  logic [RUN_COUNT_W-1:0] table_beats_left;
  logic [2:0] table_next_beats;
  logic table_issue;
  run_beat_t parsed_beat;
  run_beat_t head_beat;
  run_entry_t head_entry;
  logic beat_push;
  logic beat_pop;
  logic beat_empty;
  logic beat_read;
  logic beat_clear;
  logic head_valid;
  logic [BEAT_BUF_ADDR_W-1:0] beat_waddr;
  logic [BEAT_BUF_ADDR_W-1:0] beat_raddr;
  logic [BEAT_BUF_CNT_W-1:0] beat_stored;
  logic [BEAT_BUF_CNT_W-1:0] beat_reserved;
  logic [1:0] load_slot;
  logic [RUN_COUNT_W-1:0] load_run;
  logic load_valid;
  logic load_advance;
  logic loads_done;

  // Stop capture
  err_t err_in[ERR_PORTS];
  err_t err_q[ERR_PORTS];
  err_t pair_pick[3];
  err_t pair_join;
  err_t err_pick;
  err_t err_first;
  reason_t reason;
  reason_t own_event;
  logic started;
  logic read_failed;
  logic stop_pending;
  logic cmd_window;
  logic err_window;
  logic capture;
  logic capture_abort;
  logic all_idle;
  logic [1:0] out_done_q;
  logic [3:0] drain_age;

  // End-of-job compare and records
  logic count_eq;
  logic sum_eq;
  logic [63:0] cycles;
  logic rec_valid;
  logic [AXI_ADDR_W-1:0] rec_addr;
  record_t rec_data;
  record_t record;
  logic job_failed_end;

  // Ring masks and occupancy
  assign sq_mask = RING_IDX_W'((17'd1 << csr.sq_size) - 17'd1);
  assign cq_mask = RING_IDX_W'((17'd1 << csr.cq_size) - 17'd1);
  assign eq_mask = RING_IDX_W'((17'd1 << csr.eq_size) - 17'd1);
  assign sq_pending = (csr.sq_tail & sq_mask) != sq_head;
  assign cq_full = ((cq_tail + 1'b1) & cq_mask) == (csr.cq_head & cq_mask);
  assign eq_full = ((eq_tail + 1'b1) & eq_mask) == (csr.eq_head & eq_mask);

  // Key column check
  ibs_key_check u_key_check (
      .cols(desc.cols),
      .num_cols(desc.num_cols[2:0]),
      .esz(desc.entry_size[1:0]),
      .ok(key_ok)
  );

  // Run-formation input is aligned to one entry
  always_comb begin
    unique case (desc.entry_size[1:0])
      ESZ_16:  src_entry_aligned = desc.src_addr[3:0] == '0;
      ESZ_32:  src_entry_aligned = desc.src_addr[4:0] == '0;
      default: src_entry_aligned = desc.src_addr[5:0] == '0;
    endcase
  end

  // Register the descriptor checks
  always_ff @(posedge clk) begin
    if (state == S_CHECK) begin
      opcode_ok <= desc.opcode inside {OP_MERGE, OP_RUNFORM, OP_RESUME};
      common_ok <= desc.entry_size <= 8'(ESZ_64)
          && desc.num_cols >= 8'd1 && desc.num_cols <= 8'(MAX_COLS)
          && desc.flags == '0
          && key_ok
          && desc.out_addr[63:AXI_ADDR_W] == '0 && desc.out_addr[7:0] == '0
          && desc.ckpt_addr[63:AXI_ADDR_W] == '0 && desc.ckpt_addr[7:0] == '0;
      merge_ok <= desc.num_runs >= 16'd1 && desc.num_runs <= MAX_RUNS
          && desc.src_addr[63:AXI_ADDR_W] == '0 && desc.src_addr[7:0] == '0
          && desc.num_entries == '0
          && desc.table_out_addr == '0;
      runform_ok <= desc.num_runs == '0
          && desc.src_addr[63:AXI_ADDR_W] == '0 && src_entry_aligned
          && desc.table_out_addr[63:AXI_ADDR_W] == '0 && desc.table_out_addr[7:0] == '0
          && desc.num_entries[63:40] == '0;
      resume_ok <= desc.src_addr[63:AXI_ADDR_W] == '0 && desc.src_addr[7:0] == '0
          && desc.ckpt_addr[63:AXI_ADDR_W] == '0 && desc.ckpt_addr[7:0] == '0
          && desc.entry_size == '0 && desc.num_runs == '0 && desc.num_cols == '0
          && desc.flags == '0 && desc.out_addr == '0 && desc.cols == '0
          && desc.num_entries == '0 && desc.table_out_addr == '0;
    end
  end

  always_comb begin
    unique case (desc.opcode)
      OP_MERGE: desc_ok = opcode_ok && common_ok && merge_ok;
      OP_RUNFORM: desc_ok = opcode_ok && common_ok && runform_ok;
      OP_RESUME: desc_ok = opcode_ok && resume_ok;
      default: desc_ok = 1'b0;
    endcase
  end

  // Check run-table entries as they arrive
  always_comb begin
    for (int i = 0; i < RUNS_PER_BEAT; i++) begin
      table_entry_t entry;
      logic misaligned;
      entry = ctrl.rsp_data[128*i+:128];
      unique case (job.cfg.esz)
        ESZ_16:  misaligned = entry.base[5:0] != '0;
        ESZ_32:  misaligned = entry.base[6:0] != '0;
        default: misaligned = entry.base[7:0] != '0;
      endcase
      parsed_beat[i].bad = misaligned || entry.base[63:AXI_ADDR_W] != '0
          || entry.length[31:RUN_LEN_W] != '0 || entry.reserved != '0;
      parsed_beat[i].base = entry.base[AXI_ADDR_W-1:0];
      parsed_beat[i].length = entry.length[RUN_LEN_W-1:0];
    end
  end

  // Buffer run-table beats
  ibs_ram_1r1w #(
      .WIDTH($bits(run_beat_t)),
      .DEPTH(BEAT_BUF_DEPTH)
  ) u_beat_buf (
      .clk  (clk),
      .we   (beat_push),
      .waddr(beat_waddr),
      .wdata(parsed_beat),
      .re   (beat_read),
      .raddr(beat_raddr),
      .rdata(head_beat)
  );

  // The RAM output register is the head of the buffer. It holds between reads, so the next
  // word is read only when the head is empty or leaves in this cycle.
  assign beat_push = state == S_RUN && !stop_pending && ctrl.rsp_valid && !ctrl.rsp_err;
  assign beat_read = beat_stored != '0 && (!head_valid || beat_pop);
  assign beat_empty = !head_valid;
  assign beat_clear = state == S_FLUSH;
  assign head_entry = head_beat[load_slot];
  assign ctrl_last = ctrl.rsp_valid && ctrl.rsp_last;
  assign table_next_beats = table_beats_left >= RUN_COUNT_W'(TABLE_BURST_BEATS) ?
      3'(TABLE_BURST_BEATS) : 3'(table_beats_left);

  // Raise the next table burst while a tag is free and the buffer can take every beat of the
  // bursts in flight, counted from issue.
  assign table_issue = state == S_RUN && !stop_pending && table_beats_left != '0
      && (!ctrl_req_valid || ctrl.req_ready)
      && ctrl_pending < CTRL_PENDING_W'(CTRL_TAGS)
      && BEAT_BUF_CNT_W'(BEAT_BUF_DEPTH) - beat_reserved >= BEAT_BUF_CNT_W'(table_next_beats);
  assign desc_fetch = state == S_IDLE && csr.enable && sq_pending && all_idle;
  assign ctrl_raise = table_issue || desc_fetch;

  assign load_advance = state == S_RUN && !stop_pending && !beat_empty
      && !head_entry.bad && load_run < RUN_COUNT_W'(job.cfg.num_runs)
      && (!load_valid || load.ready);
  assign beat_pop = load_advance && (load_slot == 2'(RUNS_PER_BEAT - 1)
      || load_run + 1'b1 == RUN_COUNT_W'(job.cfg.num_runs));
  assign loads_done = load_run == RUN_COUNT_W'(job.cfg.num_runs) && !load_valid;

  // Gather error reports
  assign err_in[0] = err_rd.err;
  assign err_in[1] = err_stg.err;
  assign err_in[2] = err_tree.err;
  assign err_in[3] = err_out.err;
  assign err_in[4] = err_wr.err;
  assign err_in[5] = err_int.err;

  always_ff @(posedge clk) begin
    for (int i = 0; i < ERR_PORTS; i++) begin
      if (!rst_n) begin
        err_q[i] <= '0;
      end else begin
        err_q[i] <= err_in[i];
      end
    end
  end

  // Pick the lowest unit code over two register stages
  always_comb begin
    for (int i = 0; i < 3; i++) begin
      if (err_q[2*i].valid && (!err_q[2*i+1].valid || err_q[2*i].unit <= err_q[2*i+1].unit)) begin
        pair_pick[i] = err_q[2*i];
      end else begin
        pair_pick[i] = err_q[2*i+1];
      end
    end
    if (pair_pick[0].valid && (!pair_pick[1].valid || pair_pick[0].unit <= pair_pick[1].unit)) begin
      pair_join = pair_pick[0];
    end else begin
      pair_join = pair_pick[1];
    end
    if (pair_join.valid && (!pair_pick[2].valid || pair_join.unit <= pair_pick[2].unit)) begin
      err_pick = pair_join;
    end else begin
      err_pick = pair_pick[2];
    end
  end

  // Own faults and commands, unit 1 beats every other unit
  always_comb begin
    own_event = '0;
    capture_abort = 1'b0;
    if (state == S_DECIDE && !desc_ok) begin
      own_event = '{1'b1, ST_FAILED, UNIT_JOB, ERR_DESC_BAD, 32'd0, 32'd0};
    end else if (state == S_DECIDE && desc.opcode != OP_MERGE) begin
      own_event = '{1'b1, ST_FAILED, UNIT_JOB, ERR_UNSUPPORTED, 32'd0, 32'd0};
    end else if (state == S_RUN && !stop_pending && !beat_empty && head_entry.bad
        && load_run < RUN_COUNT_W'(job.cfg.num_runs)) begin
      own_event = '{1'b1, ST_FAILED, UNIT_JOB, ERR_RUN_BAD, 32'(load_run), 32'd0};
    end else if (cmd_window && csr.abort) begin
      own_event = '{1'b1, ST_ABORTED, UNIT_JOB, ERR_ABORTED, 32'd0, 32'd0};
      capture_abort = 1'b1;
    end else if (cmd_window && csr.preempt) begin
      own_event = '{1'b1, ST_PREEMPTED, UNIT_JOB, ERR_PREEMPTED, 32'd0, 32'd0};
    end
  end

  // Commands count until the last output burst is acknowledged. Errors are compared with
  // out_done delayed by the same two register stages as the reports.
  assign stop_pending = reason.valid || read_failed;
  assign cmd_window = !stop_pending && !job.out_done
      && state inside {S_FETCH, S_FETCH_WAIT, S_CHECK, S_DECIDE, S_START, S_RUN};
  assign err_window = !reason.valid
      && ((state inside {S_FETCH, S_FETCH_WAIT, S_CHECK, S_DECIDE, S_START, S_RUN} && !out_done_q[1])
          || state == S_DRAIN);
  assign capture = !reason.valid && (own_event.valid || (err_window && err_first.valid));

  // Record contents
  always_comb begin
    record = '0;
    record.tag = desc.tag;
    record.opcode = desc.opcode;
    record.status = reason.valid ? reason.status : ST_GOOD;
    record.unit = reason.unit;
    record.code = reason.code;
    record.run = reason.run;
    record.offset = reason.offset;
    record.cycles = cycles;
    if (started) begin
      record.out_count = job.out_count;
      record.out_sum = job.out_sum;
      record.in_count = job.in_count;
      record.in_sum = job.in_sum;
    end
  end

  assign job_failed_end = reason.valid;
  assign job.seed = '0;

  // Main sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
      sq_head <= '0;
      cq_tail <= '0;
      eq_tail <= '0;
      ctrl_req_valid <= 1'b0;
      ctrl_next_tag <= '0;
      ctrl_pending <= '0;
      head_valid <= 1'b0;
      beat_waddr <= '0;
      beat_raddr <= '0;
      beat_stored <= '0;
      beat_reserved <= '0;
      table_beats_left <= '0;
      load_slot <= '0;
      load_run <= '0;
      load_valid <= 1'b0;
      reason <= '0;
      started <= 1'b0;
      read_failed <= 1'b0;
      all_idle <= 1'b0;
      out_done_q <= '0;
      err_first <= '0;
      drain_age <= '0;
      rec_valid <= 1'b0;
      job.start <= 1'b0;
      job.stop <= 1'b0;
      job.flush <= 1'b0;
      csr.job_start <= 1'b0;
      csr.enable_clr <= 1'b0;
      csr.cq_written <= 1'b0;
      csr.eq_written <= 1'b0;
      csr.eq_dropped <= 1'b0;
      csr.job_good <= 1'b0;
      csr.job_failed <= 1'b0;
      csr.cur_opcode <= '0;
      csr.cur_tag <= '0;
    end else begin
      job.start <= 1'b0;
      job.flush <= 1'b0;
      csr.job_start <= 1'b0;
      csr.enable_clr <= 1'b0;
      csr.cq_written <= 1'b0;
      csr.eq_written <= 1'b0;
      csr.eq_dropped <= 1'b0;
      csr.job_good <= 1'b0;
      csr.job_failed <= 1'b0;

      all_idle <= job.rd_idle && job.stg_idle && job.tree_idle && job.out_idle && job.wr_idle;
      out_done_q <= {out_done_q[0], job.out_done};
      err_first <= err_pick;
      drain_age <= state == S_DRAIN ? {drain_age[2:0], 1'b1} : '0;

      // Capture the first stop reason
      if (capture) begin
        reason <= own_event.valid ? own_event : '{
            1'b1,
            ST_FAILED,
            err_first.unit,
            err_first.code,
            err_first.run,
            err_first.offset
        };
      end
      if (capture && capture_abort) begin
        csr.enable_clr <= 1'b1;
      end

      // Count control reads from raise to last response
      if (ctrl.req_valid && ctrl.req_ready) begin
        ctrl_req_valid <= 1'b0;
      end
      if (ctrl_raise) begin
        ctrl_req_tag  <= ctrl_next_tag;
        ctrl_next_tag <= ctrl_next_tag + 1'b1;
      end
      ctrl_pending <= ctrl_pending + CTRL_PENDING_W'(ctrl_raise) - CTRL_PENDING_W'(ctrl_last);

      // Issue run-table bursts
      if (table_issue) begin
        ctrl_req_valid <= 1'b1;
        ctrl_req_addr <= table_addr;
        ctrl_req_beats <= table_next_beats;
        table_addr <= table_addr + AXI_ADDR_W'(TABLE_BURST_BYTES);
        table_beats_left <= table_beats_left - RUN_COUNT_W'(table_next_beats);
      end

      // Track buffer words and reserved beats
      if (beat_clear) begin
        head_valid <= 1'b0;
        beat_waddr <= '0;
        beat_raddr <= '0;
        beat_stored <= '0;
        beat_reserved <= '0;
      end else begin
        if (beat_push) begin
          beat_waddr <= beat_waddr + 1'b1;
        end
        if (beat_read) begin
          beat_raddr <= beat_raddr + 1'b1;
          head_valid <= 1'b1;
        end else if (beat_pop) begin
          head_valid <= 1'b0;
        end
        beat_stored <= beat_stored + BEAT_BUF_CNT_W'(beat_push) - BEAT_BUF_CNT_W'(beat_read);
        beat_reserved <= beat_reserved
            + (table_issue ? BEAT_BUF_CNT_W'(table_next_beats) : '0)
            - BEAT_BUF_CNT_W'(beat_pop);
      end
      if (state == S_RUN && ctrl.rsp_valid && ctrl.rsp_err) begin
        read_failed <= 1'b1;
      end

      // Send runs to the read scheduler
      if (load.valid && load.ready) begin
        load_valid <= 1'b0;
      end
      if (load_advance) begin
        load_valid <= 1'b1;
        load.run <= RUN_W'(load_run);
        load.base <= head_entry.base;
        load.length <= head_entry.length;
        load_run <= load_run + 1'b1;
        load_slot <= load_slot + 1'b1;
      end

      unique case (state)
        S_IDLE: begin
          if (desc_fetch) begin
            ctrl_req_valid <= 1'b1;
            ctrl_req_addr <= csr.sq_base + AXI_ADDR_W'({sq_head, 6'd0});
            ctrl_req_beats <= 3'd1;
            cycles <= '0;
            state <= S_FETCH;
          end
        end

        S_FETCH: begin
          if (ctrl.req_ready) begin
            state <= S_FETCH_WAIT;
          end
        end

        S_FETCH_WAIT: begin
          if (ctrl.rsp_valid) begin
            sq_head <= (sq_head + 1'b1) & sq_mask;
            if (ctrl.rsp_err) begin
              desc <= '0;
              read_failed <= 1'b1;
              state <= S_DRAIN;
            end else begin
              desc  <= ctrl.rsp_data;
              state <= S_CHECK;
            end
          end
        end

        S_CHECK: begin
          csr.cur_opcode <= desc.opcode;
          csr.cur_tag <= desc.tag;
          state <= S_DECIDE;
        end

        S_DECIDE: begin
          job.cfg.opcode <= desc.opcode;
          job.cfg.esz <= desc.entry_size[1:0];
          job.cfg.tag <= desc.tag;
          job.cfg.num_runs <= desc.num_runs[12:0];
          job.cfg.num_cols <= desc.num_cols[2:0];
          job.cfg.cols <= desc.cols;
          job.cfg.src_addr <= desc.src_addr[AXI_ADDR_W-1:0];
          job.cfg.out_addr <= desc.out_addr[AXI_ADDR_W-1:0];
          job.cfg.ckpt_addr <= desc.ckpt_addr[AXI_ADDR_W-1:0];
          job.cfg.num_entries <= desc.num_entries[39:0];
          job.cfg.table_out_addr <= desc.table_out_addr[AXI_ADDR_W-1:0];
          job.cfg.timeout <= csr.timeout;
          if (stop_pending || capture) begin
            state <= S_DRAIN;
          end else begin
            state <= S_START;
          end
        end

        S_START: begin
          if (stop_pending || capture) begin
            state <= S_DRAIN;
          end else if (all_idle) begin
            job.start <= 1'b1;
            csr.job_start <= 1'b1;
            started <= 1'b1;
            table_addr <= job.cfg.src_addr;
            table_beats_left <= RUN_COUNT_W'((job.cfg.num_runs + 13'd3) >> 2);
            load_run <= '0;
            load_slot <= '0;
            state <= S_RUN;
          end
        end

        S_RUN: begin
          if (stop_pending) begin
            job.stop <= 1'b1;
            state <= S_DRAIN;
          end else if (!capture && out_done_q[1] && loads_done && ctrl_pending == '0
              && table_beats_left == '0) begin
            state <= S_COMPARE;
          end
        end

        // Stay at least four cycles, so the units see stop before idle is trusted and a
        // late read-fault report still arrives. Every control read in flight must return first,
        // because its tag is reused by the next job.
        S_DRAIN: begin
          if (drain_age[3] && all_idle && ctrl_pending == '0 && !load_valid) begin
            if (!reason.valid && !capture) begin
              reason <= '{1'b1, ST_FAILED, UNIT_READ, ERR_NONE, 32'd0, 32'd0};
            end
            state <= S_EQ_SLOT;
          end
        end

        S_COMPARE: begin
          count_eq <= job.in_count == job.out_count;
          sum_eq <= job.in_sum == job.out_sum;
          state <= S_VERDICT;
        end

        S_VERDICT: begin
          if (!count_eq) begin
            reason <= '{1'b1, ST_FAILED, UNIT_INTEGRITY, ERR_COUNT, 32'd0, 32'd0};
          end else if (!sum_eq) begin
            reason <= '{1'b1, ST_FAILED, UNIT_INTEGRITY, ERR_CHECKSUM, 32'd0, 32'd0};
          end
          state <= S_EQ_SLOT;
        end

        S_EQ_SLOT: begin
          if (reason.status != ST_FAILED) begin
            state <= S_CQ_SLOT;
          end else if (eq_full) begin
            csr.eq_dropped <= 1'b1;
            state <= S_CQ_SLOT;
          end else begin
            rec_valid <= 1'b1;
            rec_addr <= csr.eq_base + AXI_ADDR_W'({eq_tail, 6'd0});
            rec_data <= record;
            state <= S_EQ_WRITE;
          end
        end

        S_EQ_WRITE: begin
          if (rec.ready) begin
            rec_valid <= 1'b0;
            state <= S_EQ_WAIT;
          end
        end

        S_EQ_WAIT: begin
          if (rec.done) begin
            eq_tail <= (eq_tail + 1'b1) & eq_mask;
            csr.eq_written <= 1'b1;
            state <= S_CQ_SLOT;
          end else if (rec.err) begin
            state <= S_CQ_SLOT;
          end
        end

        S_CQ_SLOT: begin
          if (!cq_full) begin
            rec_valid <= 1'b1;
            rec_addr <= csr.cq_base + AXI_ADDR_W'({cq_tail, 6'd0});
            rec_data <= record;
            state <= S_CQ_WRITE;
          end
        end

        S_CQ_WRITE: begin
          if (rec.ready) begin
            rec_valid <= 1'b0;
            state <= S_CQ_WAIT;
          end
        end

        S_CQ_WAIT: begin
          if (rec.done || rec.err) begin
            if (rec.done) begin
              cq_tail <= (cq_tail + 1'b1) & cq_mask;
              csr.cq_written <= 1'b1;
            end
            csr.job_good <= !job_failed_end;
            csr.job_failed <= job_failed_end;
            job.flush <= 1'b1;
            state <= S_FLUSH;
          end
        end

        S_FLUSH: begin
          job.stop <= 1'b0;
          started <= 1'b0;
          read_failed <= 1'b0;
          reason <= '0;
          load_run <= '0;
          table_beats_left <= '0;
          csr.cur_opcode <= '0;
          csr.cur_tag <= '0;
          state <= S_IDLE;
        end

        default: state <= S_IDLE;
      endcase

      if (state != S_IDLE) begin
        cycles <= cycles + 64'd1;
      end
    end
  end

  // Interface outputs
  assign ctrl.req_valid = ctrl_req_valid;
  assign ctrl.req_addr = ctrl_req_addr;
  assign ctrl.req_beats = ctrl_req_beats;
  assign ctrl.req_tag = ctrl_req_tag;
  assign load.valid = load_valid;
  assign load.first = '0;
  assign load.arrived = '0;
  assign rec.valid = rec_valid;
  assign rec.addr = rec_addr;
  assign rec.data = rec_data;
  assign rec.beats = 3'd1;
  assign rec.last = 1'b1;
  assign csr.busy = state != S_IDLE;
  assign csr.draining = state == S_DRAIN;
  assign csr.cq_full_wait = state == S_CQ_SLOT && cq_full;
  assign csr.sq_head = sq_head;
  assign csr.cq_tail = cq_tail;
  assign csr.eq_tail = eq_tail;

endmodule
