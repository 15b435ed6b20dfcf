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
    ibs_run_load_if.rd rf_load,
    ibs_rec_wr_if.src rec,
    ibs_err_if.dst err_rd,
    ibs_err_if.dst err_stg,
    ibs_err_if.dst err_tree,
    ibs_err_if.dst err_out,
    ibs_err_if.dst err_int,
    ibs_err_if.dst err_wr,
    ibs_err_if.dst err_ckpt,
    ibs_err_if.dst err_rf,
    output logic rf_tile,

    // Checkpoint writes
    ibs_rec_wr_if.wr ckpt_rec,
    output logic ckpt_write_req,
    output logic ckpt_write_clear,
    output logic [AXI_DATA_W-1:0] ckpt_desc,
    input logic ckpt_write_done,
    input logic ckpt_write_ok,
    input logic axi_response,

    // Loaded counts in the checkpoint manager's tables
    output logic count_load_we,
    output logic count_load_arrived,
    output logic [LEVELS-5:0] count_load_line,
    output logic [15:0][31:0] count_load_data,
    output logic count_lookup_re,
    output logic [LEVELS-5:0] count_lookup_line,
    input logic count_lookup_valid,
    input logic [LEVELS-5:0] count_lookup_rline,
    input logic [15:0][31:0] count_lookup_committed,
    input logic [15:0][31:0] count_lookup_arrived
);

  localparam int unsigned RUN_COUNT_W = LEVELS + 1;
  localparam int unsigned CTRL_PENDING_W = $clog2(CTRL_TAGS + 1);
  localparam int unsigned ERR_PORTS = 8;
  localparam int unsigned ERR_PICK = 8;

  typedef enum logic [4:0] {
    S_IDLE,
    S_FETCH,
    S_FETCH_WAIT,
    S_CHECK,
    S_DECIDE,
    S_LOAD,
    S_VERIFY,
    S_START,
    S_RUN,
    S_DRAIN,
    S_COMPARE,
    S_VERDICT,
    S_CKPT,
    S_TABLE,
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

  // Resume
  logic resume_job;
  logic resume_loaded;
  logic ckpt_passed;
  logic ckpt_stands;
  logic verify_started;
  logic verify_end;
  logic [15:0] resume_tag;
  logic [7:0] resume_opcode;
  logic [AXI_ADDR_W-1:0] resume_ckpt_addr;
  logic raw_start;
  logic raw_valid;
  logic copy_beat;
  logic ckpt_loaded;
  logic header_ok;
  logic sum_ok;
  logic extra_ok;
  logic bounds_ok;
  logic lookup_active;
  logic count_ready;
  logic [RUN_LEN_W-1:0] count_first;
  logic [RUN_LEN_W-1:0] count_arrived;
  logic resume_header_bad;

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
  assign desc_capture = (state == S_FETCH_WAIT && ctrl.rsp_valid && !ctrl.rsp_err) || copy_beat;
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
  ibs_run_load_if #(.RUN_W(LEVELS)) merge_load ();

  assign desc_fetch  = state == S_IDLE && csr.enable && sq_pending && all_idle;
  assign load_active = state inside {S_RUN, S_LOAD, S_VERIFY} && !stop_pending;
  assign table_start = (state == S_START && !stop_pending && !capture && all_idle &&
      desc.opcode == OP_MERGE) || (state == S_VERIFY && !verify_started && !stop_pending);
  assign raw_start = state == S_DECIDE && !resume_loaded && desc.opcode == OP_RESUME && desc_ok
      && !stop_pending && !capture;

  ibs_job_loader #(
      .LEVELS(LEVELS)
  ) u_loader (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl),
      .load(merge_load),
      .fetch(desc_fetch),
      .fetch_addr(csr.sq_base + AXI_ADDR_W'({sq_head, 6'd0})),
      .esz(job.cfg.esz),
      .num_runs(job.cfg.num_runs[LEVELS:0]),
      .table_base(job.cfg.src_addr),
      .table_start(table_start),
      .active(load_active),
      .raw_start(raw_start),
      .raw_base(desc.src_addr[AXI_ADDR_W-1:0]),
      .raw_beats((LEVELS + 1)'(CKPT_HDR_BYTES / BEAT_BYTES + 2 * (2 ** LEVELS) / 16)),
      .raw_valid(raw_valid),
      .flush(state == S_FLUSH),
      .ctrl_pending(ctrl_pending),
      .table_done(table_done),
      .loads_done(loads_done),
      .load_pending(load_pending),
      .run_bad(run_bad),
      .run_bad_index(run_bad_index)
  );

  // Load and check a checkpoint, then look up each run's counts
  assign lookup_active = resume_job && resume_loaded && state inside {S_VERIFY, S_RUN};

  ibs_job_resume #(
      .LEVELS(LEVELS)
  ) u_resume (
      .clk(clk),
      .rst_n(rst_n),
      .clear(desc_fetch),
      .raw_valid(raw_valid),
      .raw_data(ctrl.rsp_data),
      .num_runs(desc.num_runs[LEVELS:0]),
      .copy_beat(copy_beat),
      .loaded(ckpt_loaded),
      .header_ok(header_ok),
      .sum_ok(sum_ok),
      .extra_ok(extra_ok),
      .arm(resume_job && resume_loaded),
      .seed(job.seed),
      .load_we(count_load_we),
      .load_arrived(count_load_arrived),
      .load_line(count_load_line),
      .load_data(count_load_data),
      .lookup_active(lookup_active),
      .check_bounds(state == S_VERIFY),
      .run_valid(merge_load.valid),
      .run(merge_load.run),
      .length(merge_load.length),
      .count_ready(count_ready),
      .first(count_first),
      .arrived(count_arrived),
      .bounds_ok(bounds_ok),
      .lookup_re(count_lookup_re),
      .lookup_line(count_lookup_line),
      .lookup_valid(count_lookup_valid),
      .lookup_rline(count_lookup_rline),
      .lookup_committed(count_lookup_committed),
      .lookup_arrived(count_lookup_arrived)
  );

  assign resume_header_bad = !header_ok || !sum_ok || !desc_ok
      || !(desc.opcode inside {OP_MERGE, OP_RUNFORM});
  assign verify_end = state == S_VERIFY && verify_started && loads_done && table_done
      && ctrl_pending == '0;

  // The run former issues the loads of a run-formation job. A resumed merge holds each load
  // until its counts are read, and the check pass consumes the loads itself.
  logic runform;
  logic resume_hold;

  assign runform = job.cfg.opcode == OP_RUNFORM;
  assign resume_hold = lookup_active && !count_ready;
  assign load.valid = runform ? rf_load.valid
      : merge_load.valid && !resume_hold && state != S_VERIFY;
  assign load.run = runform ? rf_load.run : merge_load.run;
  assign load.base = runform ? rf_load.base : merge_load.base;
  assign load.length = runform ? rf_load.length : merge_load.length;
  assign load.first = runform ? rf_load.first : lookup_active ? count_first : merge_load.first;
  assign load.arrived = runform ? rf_load.arrived
      : lookup_active ? count_arrived : merge_load.arrived;
  assign merge_load.ready = state == S_VERIFY ? count_ready
      : load.ready && !runform && !resume_hold;
  assign rf_load.ready = load.ready && runform;

  // Commit tiles and write the formed run table
  ibs_rec_wr_if table_rec ();
  logic table_done_rf;
  logic table_err;
  logic [31:0] rf_tiles;

  // The tile-boundary totals are left open until the checkpoint manager takes them.
  /* verilator lint_off PINCONNECTEMPTY */
  ibs_job_runform #(
      .LEVELS(LEVELS)
  ) u_runform (
      .clk(clk),
      .rst_n(rst_n),
      .start(job.start && runform),
      .flush(job.flush),
      .esz(job.cfg.esz),
      .num_entries(job.cfg.num_entries),
      .out_addr(job.cfg.out_addr),
      .table_addr(job.cfg.table_out_addr),
      .seed_tiles(job.seed.tiles_done),
      .seed_out_sum(job.seed.out_sum),
      .seed_in_sum(job.seed.in_sum),
      .out_count(job.out_count),
      .out_sum(job.out_sum),
      .in_count(job.in_count),
      .in_sum(job.in_sum),
      .tiles_done(rf_tiles),
      .tile_commit(rf_tile),
      .boundary_out_count(),
      .boundary_out_sum(),
      .boundary_in_count(),
      .boundary_in_sum(),
      .table_request(state == S_TABLE),
      .table_done(table_done_rf),
      .table_err(table_err),
      .rec(table_rec)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Gather error reports
  assign err_in[0] = err_rd.err;
  assign err_in[1] = err_stg.err;
  assign err_in[2] = err_tree.err;
  assign err_in[3] = err_out.err;
  assign err_in[4] = err_wr.err;
  assign err_in[5] = err_int.err;
  assign err_in[6] = err_ckpt.err;
  assign err_in[7] = err_rf.err;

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
    if (state == S_DECIDE && !resume_loaded && !desc_ok) begin
      own_event = '{1'b1, ST_FAILED, UNIT_JOB, ERR_DESC_BAD, 32'd0, 32'd0};
    end else if (state == S_DECIDE && resume_loaded && resume_header_bad) begin
      own_event = '{1'b1, ST_FAILED, UNIT_JOB, ERR_CKPT_BAD, 32'd0, 32'd0};
    end else if (state == S_DECIDE && resume_loaded && desc.opcode == OP_RUNFORM) begin
      // Run-formation resume is not built
      own_event = '{1'b1, ST_FAILED, UNIT_JOB, ERR_UNSUPPORTED, 32'd0, 32'd0};
    end else if (state == S_DECIDE && !(desc.opcode inside {OP_MERGE, OP_RUNFORM, OP_RESUME})) begin
      own_event = '{1'b1, ST_FAILED, UNIT_JOB, ERR_UNSUPPORTED, 32'd0, 32'd0};
    end else if (state inside {S_RUN, S_VERIFY} && !stop_pending && run_bad) begin
      own_event = '{1'b1, ST_FAILED, UNIT_JOB, ERR_RUN_BAD, 32'(run_bad_index), 32'd0};
    end else if (verify_end && !stop_pending && !(bounds_ok && extra_ok)) begin
      own_event = '{1'b1, ST_FAILED, UNIT_JOB, ERR_CKPT_BAD, 32'd0, 32'd0};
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
      && state inside {S_FETCH, S_FETCH_WAIT, S_CHECK, S_DECIDE, S_LOAD, S_VERIFY, S_START, S_RUN};
  assign err_window = !reason.valid
      && ((state inside {S_FETCH, S_FETCH_WAIT, S_CHECK, S_DECIDE, S_LOAD, S_VERIFY, S_START, S_RUN}
          && !out_done_q[1])
          || state == S_DRAIN);
  assign capture = !reason.valid && (own_event.valid || (err_window && err_first.valid));

  // Completion and error records
  ibs_job_record u_record (
      .clk(clk),
      .rst_n(rst_n),
      .rec(record_rec.src),
      .request(state == S_RECORD),
      .reason(reason),
      .flags({6'd0, resume_job && !ckpt_passed, ckpt_written}),
      .tag(resume_job ? resume_tag : desc.tag),
      .opcode(resume_job ? resume_opcode : desc.opcode),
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

  // Hand the record port to the checkpoint writer or the run table while they run
  always_comb begin
    rec.valid = record_rec.valid;
    rec.addr = record_rec.addr;
    rec.data = record_rec.data;
    rec.strb = record_rec.strb;
    rec.beats = record_rec.beats;
    rec.last = record_rec.last;
    if (state == S_CKPT) begin
      rec.valid = ckpt_rec.valid;
      rec.addr = ckpt_rec.addr;
      rec.data = ckpt_rec.data;
      rec.strb = ckpt_rec.strb;
      rec.beats = ckpt_rec.beats;
      rec.last = ckpt_rec.last;
    end else if (state == S_TABLE) begin
      rec.valid = table_rec.valid;
      rec.addr = table_rec.addr;
      rec.data = table_rec.data;
      rec.strb = table_rec.strb;
      rec.beats = table_rec.beats;
      rec.last = table_rec.last;
    end
  end

  assign ckpt_rec.ready = state == S_CKPT && rec.ready;
  assign ckpt_rec.done = state == S_CKPT && rec.done;
  assign ckpt_rec.err = state == S_CKPT && rec.err;
  assign table_rec.ready = state == S_TABLE && rec.ready;
  assign table_rec.done = state == S_TABLE && rec.done;
  assign table_rec.err = state == S_TABLE && rec.err;
  assign record_rec.ready = !(state inside {S_CKPT, S_TABLE}) && rec.ready;
  assign record_rec.done = !(state inside {S_CKPT, S_TABLE}) && rec.done;
  assign record_rec.err = !(state inside {S_CKPT, S_TABLE}) && rec.err;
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
      ckpt_stands <= 1'b0;
      resume_job <= 1'b0;
      resume_loaded <= 1'b0;
      ckpt_passed <= 1'b0;
      verify_started <= 1'b0;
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
          && job.ckpt_idle && job.rf_idle;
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

      // Time a stop from the last AXI response of the job to its last record. The
      // checkpoint and record responses are the engine's own, so they do not restart it.
      if (axi_response && !(state inside {S_CKPT, S_RECORD})) begin
        stop_cycles <= '0;
      end else begin
        stop_cycles <= stop_cycles + 32'd1;
      end
      if (state == S_DRAIN) begin
        stop_timing <= 1'b1;
      end

      if (state inside {S_RUN, S_LOAD, S_VERIFY} && ctrl.rsp_valid && ctrl.rsp_err) begin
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
            ckpt_stands <= 1'b0;
            resume_job <= 1'b0;
            resume_loaded <= 1'b0;
            ckpt_passed <= 1'b0;
            verify_started <= 1'b0;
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
          if (!resume_loaded) begin
            csr.cur_opcode <= desc.opcode;
            csr.cur_tag <= desc.tag;
          end
          state <= S_DECIDE;
        end

        S_DECIDE: begin
          job.cfg.opcode <= desc.opcode;
          job.cfg.esz <= desc.entry_size[1:0];
          job.cfg.tag <= desc.tag;
          job.cfg.num_runs <= desc.opcode == OP_RUNFORM ? 13'(2 ** LEVELS) : desc.num_runs[12:0];
          job.cfg.num_cols <= desc.num_cols[2:0];
          job.cfg.cols <= desc.cols;
          job.cfg.src_addr <= desc.src_addr[AXI_ADDR_W-1:0];
          job.cfg.out_addr <= desc.out_addr[AXI_ADDR_W-1:0];
          job.cfg.ckpt_addr <= resume_loaded ? resume_ckpt_addr : desc.ckpt_addr[AXI_ADDR_W-1:0];
          job.cfg.num_entries <= desc.num_entries[39:0];
          job.cfg.table_out_addr <= desc.table_out_addr[AXI_ADDR_W-1:0];
          job.cfg.timeout <= csr.timeout;
          if (stop_pending || capture) begin
            state <= S_DRAIN;
          end else if (resume_loaded) begin
            state <= S_VERIFY;
          end else if (desc.opcode == OP_RESUME) begin
            resume_job <= 1'b1;
            resume_tag <= desc.tag;
            resume_opcode <= desc.opcode;
            resume_ckpt_addr <= desc.ckpt_addr[AXI_ADDR_W-1:0];
            state <= S_LOAD;
          end else begin
            state <= S_START;
          end
        end

        // Read the whole checkpoint image, then check the descriptor copy
        S_LOAD: begin
          if (stop_pending || capture) begin
            state <= S_DRAIN;
          end else if (ckpt_loaded && ctrl_pending == '0) begin
            resume_loaded <= 1'b1;
            state <= S_CHECK;
          end
        end

        // Walk the run table once to check the counts before any run is loaded
        S_VERIFY: begin
          if (table_start) begin
            verify_started <= 1'b1;
          end
          if (stop_pending || capture) begin
            state <= S_DRAIN;
          end else if (verify_end) begin
            ckpt_passed <= 1'b1;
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
          end else if (!capture && out_done_q[1] && ctrl_pending == '0
              && (runform || (loads_done && table_done))) begin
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
            state <= runform ? S_TABLE : S_RECORD;
          end
        end

        S_TABLE: begin
          if (table_done_rf) begin
            if (table_err) begin
              reason <= '{1'b1, ST_FAILED, UNIT_WRITE, ERR_WR_RESP, 32'd0, 32'd0};
            end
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
          ckpt_stands <= resume_job && !ckpt_passed;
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
  assign csr.ckpt_info = {
    state == S_CKPT,
    resume_job && !ckpt_passed && state inside {S_CHECK, S_DECIDE, S_LOAD, S_VERIFY},
    ckpt_stands,
    ckpt_written
  };
  assign csr.sq_head = sq_head;
  assign csr.cq_tail = cq_tail;
  assign csr.eq_tail = eq_tail;
  assign csr.rf_active = state == S_RUN && runform && !stop_pending;
  assign csr.rf_tiles = rf_tiles[15:0];

  // RF_STATUS holds the low half of the tile count
  logic unused_tiles;
  assign unused_tiles = ^rf_tiles[31:16];

endmodule
