// Job engine

module ibs_job_engine
  import ibs_pkg::*;
  import ibs_job_pkg::*;
#(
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
    ibs_err_if.dst err_wr,
    ibs_err_if.dst err_ckpt,

    // Checkpoint writes
    ibs_rec_wr_if.wr ckpt_rec,
    output logic ckpt_write_req,
    output logic ckpt_write_clear,
    output logic [AXI_DATA_W-1:0] ckpt_desc,
    input logic ckpt_write_done,
    input logic ckpt_write_ok
);

  localparam int unsigned RUN_COUNT_W = LEVELS + 1;
  localparam int unsigned CTRL_PENDING_W = $clog2(CTRL_TAGS + 1);
  localparam int unsigned ERR_PORTS = 7;
  localparam int unsigned ERR_PICK = 8;

  typedef enum logic [3:0] {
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
    S_CKPT,
    S_RECORD,
    S_FLUSH
  } state_e;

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

  // Descriptor, whose flags only the check reads
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic desc_ok;
  logic desc_capture;
  logic desc_clear;

  // Control reads and run loads
  logic desc_fetch;
  logic load_active;
  logic table_start;
  logic [CTRL_PENDING_W-1:0] ctrl_pending;
  logic table_done;
  logic loads_done;
  logic load_pending;
  logic run_bad;
  logic [RUN_COUNT_W-1:0] run_bad_index;

  // Stop capture
  err_t err_in[ERR_PORTS];
  err_t err_q[ERR_PORTS];
  err_t err_padded[ERR_PICK];
  err_t pair_pick[ERR_PICK/2];
  err_t pair_join[ERR_PICK/4];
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
  logic table_failed;

  // Checkpoint
  logic ckpt_written;
  logic stop_timing;
  logic [31:0] stop_cycles;
  ibs_rec_wr_if record_rec ();

  // End-of-job compare and records
  logic count_eq;
  logic sum_eq;
  logic [63:0] cycles;
  logic job_failed_end;
  logic eq_advance;
  logic eq_drop;
  logic cq_advance;
  logic cq_wait;
  logic records_done;

  // Ring masks and occupancy
  assign sq_mask = RING_IDX_W'((17'd1 << csr.sq_size) - 17'd1);
  assign cq_mask = RING_IDX_W'((17'd1 << csr.cq_size) - 17'd1);
  assign eq_mask = RING_IDX_W'((17'd1 << csr.eq_size) - 17'd1);
  assign sq_pending = (csr.sq_tail & sq_mask) != sq_head;
  assign cq_full = ((cq_tail + 1'b1) & cq_mask) == (csr.cq_head & cq_mask);
  assign eq_full = ((eq_tail + 1'b1) & eq_mask) == (csr.eq_head & eq_mask);

  // Descriptor decode and check
  assign desc_capture = state == S_FETCH_WAIT && ctrl.rsp_valid && !ctrl.rsp_err;
  assign desc_clear = state == S_FETCH_WAIT && ctrl.rsp_valid && ctrl.rsp_err;

  ibs_job_desc #(
      .LEVELS(LEVELS)
  ) u_desc (
      .clk(clk),
      .capture(desc_capture),
      .clear(desc_clear),
      .data(ctrl.rsp_data),
      .check(state == S_CHECK),
      .desc(desc),
      .desc_ok(desc_ok)
  );

  // Control reads and run loads
  assign desc_fetch  = state == S_IDLE && csr.enable && sq_pending && all_idle;
  assign load_active = state == S_RUN && !stop_pending;
  assign table_start = state == S_START && !stop_pending && !capture && all_idle;

  ibs_job_loader #(
      .LEVELS(LEVELS)
  ) u_loader (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl),
      .load(load),
      .fetch(desc_fetch),
      .fetch_addr(csr.sq_base + AXI_ADDR_W'({sq_head, 6'd0})),
      .esz(job.cfg.esz),
      .num_runs(job.cfg.num_runs[LEVELS:0]),
      .table_base(job.cfg.src_addr),
      .table_start(table_start),
      .active(load_active),
      .flush(state == S_FLUSH),
      .ctrl_pending(ctrl_pending),
      .table_done(table_done),
      .loads_done(loads_done),
      .load_pending(load_pending),
      .run_bad(run_bad),
      .run_bad_index(run_bad_index)
  );

  // Gather error reports
  assign err_in[0] = err_rd.err;
  assign err_in[1] = err_stg.err;
  assign err_in[2] = err_tree.err;
  assign err_in[3] = err_out.err;
  assign err_in[4] = err_wr.err;
  assign err_in[5] = err_int.err;
  assign err_in[6] = err_ckpt.err;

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
    for (int i = 0; i < ERR_PICK; i++) begin
      err_padded[i] = i < ERR_PORTS ? err_q[i] : '0;
    end
    for (int i = 0; i < ERR_PICK / 2; i++) begin
      if (err_padded[2*i].valid && (!err_padded[2*i+1].valid
          || err_padded[2*i].unit <= err_padded[2*i+1].unit)) begin
        pair_pick[i] = err_padded[2*i];
      end else begin
        pair_pick[i] = err_padded[2*i+1];
      end
    end
    for (int i = 0; i < ERR_PICK / 4; i++) begin
      if (pair_pick[2*i].valid && (!pair_pick[2*i+1].valid
          || pair_pick[2*i].unit <= pair_pick[2*i+1].unit)) begin
        pair_join[i] = pair_pick[2*i];
      end else begin
        pair_join[i] = pair_pick[2*i+1];
      end
    end
    if (pair_join[0].valid && (!pair_join[1].valid || pair_join[0].unit <= pair_join[1].unit)) begin
      err_pick = pair_join[0];
    end else begin
      err_pick = pair_join[1];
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
    end else if (state == S_RUN && !stop_pending && run_bad) begin
      own_event = '{1'b1, ST_FAILED, UNIT_JOB, ERR_RUN_BAD, 32'(run_bad_index), 32'd0};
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

  // Completion and error records
  ibs_job_record u_record (
      .clk(clk),
      .rst_n(rst_n),
      .rec(record_rec.src),
      .request(state == S_RECORD),
      .reason(reason),
      .flags({6'd0, 1'b0, ckpt_written}),
      .tag(desc.tag),
      .opcode(desc.opcode),
      .cycles(cycles),
      .started(started),
      .in_count(job.in_count),
      .in_sum(job.in_sum),
      .out_count(job.out_count),
      .out_sum(job.out_sum),
      .eq_full(eq_full),
      .eq_addr(csr.eq_base + AXI_ADDR_W'({eq_tail, 6'd0})),
      .cq_full(cq_full),
      .cq_addr(csr.cq_base + AXI_ADDR_W'({cq_tail, 6'd0})),
      .eq_advance(eq_advance),
      .eq_drop(eq_drop),
      .cq_advance(cq_advance),
      .cq_wait(cq_wait),
      .finish(records_done)
  );

  assign job_failed_end = reason.valid;
  assign job.seed = '0;

  // Hand the record port to the checkpoint writer while it runs
  assign rec.valid = state == S_CKPT ? ckpt_rec.valid : record_rec.valid;
  assign rec.addr = state == S_CKPT ? ckpt_rec.addr : record_rec.addr;
  assign rec.data = state == S_CKPT ? ckpt_rec.data : record_rec.data;
  assign rec.beats = state == S_CKPT ? ckpt_rec.beats : record_rec.beats;
  assign rec.last = state == S_CKPT ? ckpt_rec.last : record_rec.last;
  assign ckpt_rec.ready = state == S_CKPT && rec.ready;
  assign ckpt_rec.done = state == S_CKPT && rec.done;
  assign ckpt_rec.err = state == S_CKPT && rec.err;
  assign record_rec.ready = state != S_CKPT && rec.ready;
  assign record_rec.done = state != S_CKPT && rec.done;
  assign record_rec.err = state != S_CKPT && rec.err;
  assign ckpt_desc = AXI_DATA_W'(desc);

  // Main sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
      sq_head <= '0;
      cq_tail <= '0;
      eq_tail <= '0;
      reason <= '0;
      started <= 1'b0;
      read_failed <= 1'b0;
      all_idle <= 1'b0;
      out_done_q <= '0;
      err_first <= '0;
      drain_age <= '0;
      table_failed <= 1'b0;
      ckpt_written <= 1'b0;
      ckpt_write_req <= 1'b0;
      ckpt_write_clear <= 1'b0;
      stop_timing <= 1'b0;
      stop_cycles <= '0;
      csr.ckpt_cycles_valid <= 1'b0;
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
      csr.ckpt_cycles_valid <= 1'b0;
      ckpt_write_req <= 1'b0;

      all_idle <= job.rd_idle && job.stg_idle && job.tree_idle && job.out_idle && job.wr_idle
          && job.ckpt_idle;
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
      if (capture && own_event.valid && own_event.code == ERR_RUN_BAD) begin
        table_failed <= 1'b1;
      end

      // Time a stop from the first cycle with every unit idle to the last record
      if (state == S_DRAIN && (!all_idle || !stop_timing)) begin
        stop_timing <= 1'b1;
        stop_cycles <= '0;
      end else if (stop_timing) begin
        stop_cycles <= stop_cycles + 32'd1;
      end

      if (state == S_RUN && ctrl.rsp_valid && ctrl.rsp_err) begin
        read_failed <= 1'b1;
      end

      // Advance the result rings
      if (eq_advance) begin
        eq_tail <= (eq_tail + 1'b1) & eq_mask;
        csr.eq_written <= 1'b1;
      end
      if (cq_advance) begin
        cq_tail <= (cq_tail + 1'b1) & cq_mask;
        csr.cq_written <= 1'b1;
      end
      if (eq_drop) begin
        csr.eq_dropped <= 1'b1;
      end

      unique case (state)
        S_IDLE: begin
          if (desc_fetch) begin
            ckpt_written <= 1'b0;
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
              read_failed <= 1'b1;
              state <= S_DRAIN;
            end else begin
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
            state <= S_RUN;
          end
        end

        S_RUN: begin
          if (stop_pending) begin
            job.stop <= 1'b1;
            state <= S_DRAIN;
          end else if (!capture && out_done_q[1] && loads_done && ctrl_pending == '0
              && table_done) begin
            state <= S_COMPARE;
          end
        end

        // Stay at least four cycles, so the units see stop before idle is trusted and a
        // late read-fault report still arrives. Every control read in flight must return first,
        // because its tag is reused by the next job.
        S_DRAIN: begin
          if (drain_age[3] && all_idle && ctrl_pending == '0 && !load_pending) begin
            if (!reason.valid && !capture) begin
              reason <= '{1'b1, ST_FAILED, UNIT_READ, ERR_NONE, 32'd0, 32'd0};
            end
            if (started && !table_failed) begin
              ckpt_write_req <= 1'b1;
              ckpt_write_clear <= 1'b0;
              state <= S_CKPT;
            end else begin
              state <= S_RECORD;
            end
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
          if (!count_eq || !sum_eq) begin
            ckpt_write_req <= 1'b1;
            ckpt_write_clear <= 1'b1;
            state <= S_CKPT;
          end else begin
            state <= S_RECORD;
          end
        end

        S_CKPT: begin
          if (ckpt_write_done) begin
            ckpt_written <= ckpt_write_ok;
            state <= S_RECORD;
          end
        end

        S_RECORD: begin
          if (records_done) begin
            stop_timing <= 1'b0;
            csr.ckpt_cycles_valid <= stop_timing;
            csr.ckpt_cycles <= stop_cycles + 32'd1;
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
          table_failed <= 1'b0;
          reason <= '0;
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

  // Register outputs
  assign csr.busy = state != S_IDLE;
  assign csr.draining = state == S_DRAIN;
  assign csr.cq_full_wait = cq_wait;
  assign csr.ckpt_info = {state == S_CKPT, 1'b0, 1'b0, ckpt_written};
  assign csr.sq_head = sq_head;
  assign csr.cq_tail = cq_tail;
  assign csr.eq_tail = eq_tail;

endmodule
