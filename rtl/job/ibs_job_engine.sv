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
    output logic [31:0] rf_tiles,
    output logic [CNT_W-1:0] rf_out_count,
    output logic [CRC_W-1:0] rf_out_sum,
    output logic [CNT_W-1:0] rf_in_count,
    output logic [CRC_W-1:0] rf_in_sum,
    input logic ckpt_write_done,
    input logic ckpt_write_ok,
    input logic [CRC_W-1:0] out_sum_settled,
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

  state_e state;

  // Ring index
  logic [RING_IDX_W-1:0] sq_head;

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
  logic table_fill;
  logic table_begun;
  logic command_stop;
  logic table_start;
  logic [CTRL_PENDING_W-1:0] ctrl_pending;
  logic table_done;
  logic loads_done;
  logic load_pending;
  logic run_bad;
  logic [RUN_COUNT_W-1:0] run_bad_index;

  // Stop capture
  reason_t reason;
  logic started;
  logic stop_pending;
  logic capture;
  logic capture_abort;
  logic all_idle;
  logic out_done_late;
  logic drain_exit;
  logic table_failed;
  logic verdict_bad;

  // Resume
  logic resume_job;
  logic resume_loaded;
  logic ckpt_passed;
  logic ckpt_stands;
  logic loaded_stands;
  logic verify_started;
  logic verify_end;
  logic [15:0] resume_tag;
  logic [7:0] resume_opcode;
  logic raw_start;
  logic raw_valid;
  logic copy_beat;
  logic ckpt_loaded;
  logic counts_ok;
  logic rf_resume;
  logic lookup_active;
  logic resume_header_bad;
  logic runform;

  // Checkpoint
  logic ckpt_written;
  ibs_rec_wr_if record_rec ();

  // Records
  logic [63:0] cycles;
  logic cq_wait;
  logic records_done;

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

  assign load_active = state inside {S_RUN, S_LOAD, S_VERIFY} && !stop_pending;

  // The run table is read into the loader's buffer while the units finish their sweeps. No
  // run leaves the loader before the start.
  assign table_fill = load_active || (state == S_START && !stop_pending);
  assign table_start = (state == S_START && !table_begun && !stop_pending && !capture &&
      desc.opcode == OP_MERGE) || (state == S_VERIFY && !verify_started && !stop_pending
      && !rf_resume);

  assign command_stop = reason.valid && reason.status != ST_FAILED;

  // A checkpoint load writes the checkpoint manager's count tables, so it waits for its sweep
  assign raw_start = state == S_DECIDE && !resume_loaded && desc.opcode == OP_RESUME && desc_ok
      && !stop_pending && !capture && all_idle;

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
      .fill(table_fill),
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
  assign runform = job.cfg.opcode == OP_RUNFORM;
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
      .num_entries(desc.num_entries[39:0]),
      .copy_beat(copy_beat),
      .loaded(ckpt_loaded),
      .desc_ok(desc_ok),
      .opcode(desc.opcode),
      .header_bad(resume_header_bad),
      .arm(resume_job && resume_loaded),
      .seed(job.seed),
      .load_we(count_load_we),
      .load_arrived(count_load_arrived),
      .load_line(count_load_line),
      .load_data(count_load_data),
      .lookup_active(lookup_active),
      .check_bounds(state == S_VERIFY),
      .check_open(resume_job && !ckpt_passed),
      .runform(runform),
      .table_load(merge_load),
      .rf_load(rf_load),
      .load(load),
      .counts_ok(counts_ok),
      .lookup_re(count_lookup_re),
      .lookup_line(count_lookup_line),
      .lookup_valid(count_lookup_valid),
      .lookup_rline(count_lookup_rline),
      .lookup_committed(count_lookup_committed),
      .lookup_arrived(count_lookup_arrived)
  );

  // A run-formation checkpoint has no run table to walk, so its check ends at once
  assign rf_resume = desc.opcode == OP_RUNFORM;
  assign verify_end = state == S_VERIFY && ctrl_pending == '0
      && (rf_resume || (verify_started && loads_done && table_done));

  // Commit tiles and write the formed run table
  ibs_rec_wr_if table_rec ();
  logic table_done_rf;
  logic table_err;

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
      .out_sum(out_sum_settled),
      .in_count(job.in_count),
      .in_sum(job.in_sum),
      .boundary_out_count(rf_out_count),
      .boundary_out_sum(rf_out_sum),
      .boundary_in_count(rf_in_count),
      .boundary_in_sum(rf_in_sum),
      .tiles_done(rf_tiles),
      .tile_commit(rf_tile),
      .table_request(state == S_TABLE),
      .table_done(table_done_rf),
      .table_err(table_err),
      .rec(table_rec)
  );

  // Stop reason and end-of-job verdict
  ibs_job_fault #(
      .LEVELS(LEVELS)
  ) u_fault (
      .clk(clk),
      .rst_n(rst_n),
      .state(state),
      .err_rd(err_rd),
      .err_stg(err_stg),
      .err_tree(err_tree),
      .err_out(err_out),
      .err_int(err_int),
      .err_wr(err_wr),
      .err_ckpt(err_ckpt),
      .err_rf(err_rf),
      .desc_ok(desc_ok),
      .opcode(desc.opcode),
      .resume_loaded(resume_loaded),
      .resume_header_bad(resume_header_bad),
      .run_bad(run_bad),
      .run_bad_index(run_bad_index),
      .verify_end(verify_end),
      .counts_ok(counts_ok),
      .abort(csr.abort),
      .preempt(csr.preempt),
      .out_done(job.out_done),
      .ctrl_fail(ctrl.rsp_valid && ctrl.rsp_err),
      .drain_exit(drain_exit),
      .table_fail(table_done_rf && table_err),
      .in_count(job.in_count),
      .in_sum(job.in_sum),
      .out_count(job.out_count),
      .out_sum(job.out_sum),
      .axi_response(axi_response),
      .records_done(records_done),
      .ckpt_cycles_valid(csr.ckpt_cycles_valid),
      .ckpt_cycles(csr.ckpt_cycles),
      .reason(reason),
      .stop_pending(stop_pending),
      .capture(capture),
      .capture_abort(capture_abort),
      .table_failed(table_failed),
      .out_done_late(out_done_late),
      .verdict_bad(verdict_bad)
  );

  // Completion and error records. A started resume that a bad run-table entry ended reports no
  // totals, like a resume that never started.
  ibs_job_record u_record (
      .clk(clk),
      .rst_n(rst_n),
      .rec(record_rec.src),
      .request(state == S_RECORD),
      .reason(reason),
      .flags({6'd0, loaded_stands, ckpt_written}),
      .tag(resume_job ? resume_tag : desc.tag),
      .opcode(resume_job ? resume_opcode : desc.opcode),
      .cycles(cycles),
      .started(started && !(resume_job && table_failed)),
      .in_count(job.in_count),
      .in_sum(job.in_sum),
      .out_count(job.out_count),
      .out_sum(job.out_sum),
      .eq_base(csr.eq_base),
      .eq_size(csr.eq_size),
      .eq_head(csr.eq_head),
      .cq_base(csr.cq_base),
      .cq_size(csr.cq_size),
      .cq_head(csr.cq_head),
      .eq_tail(csr.eq_tail),
      .cq_tail(csr.cq_tail),
      .eq_written(csr.eq_written),
      .eq_dropped(csr.eq_dropped),
      .cq_written(csr.cq_written),
      .cq_wait(cq_wait),
      .finish(records_done)
  );

  // Share the record port
  ibs_job_rec_mux u_rec_mux (
      .ckpt_sel(state == S_CKPT),
      .table_sel(state == S_TABLE),
      .rec(rec),
      .record_rec(record_rec),
      .ckpt_rec(ckpt_rec),
      .table_rec(table_rec)
  );
  assign ckpt_desc = AXI_DATA_W'(desc);

  // Main sequence
  ibs_job_seq #(
      .LEVELS(LEVELS)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .csr_enable(csr.enable),
      .csr_timeout(csr.timeout),
      .csr_sq_size(csr.sq_size),
      .csr_sq_tail(csr.sq_tail),
      .csr_cur_opcode(csr.cur_opcode),
      .csr_cur_tag(csr.cur_tag),
      .csr_job_start(csr.job_start),
      .csr_enable_clr(csr.enable_clr),
      .csr_job_good(csr.job_good),
      .csr_job_failed(csr.job_failed),
      .job_start(job.start),
      .job_stop(job.stop),
      .job_flush(job.flush),
      .job_cfg(job.cfg),
      .job_rd_idle(job.rd_idle),
      .job_stg_idle(job.stg_idle),
      .job_tree_idle(job.tree_idle),
      .job_out_idle(job.out_idle),
      .job_wr_idle(job.wr_idle),
      .job_wr_ids_retired(job.wr_ids_retired),
      .job_ckpt_idle(job.ckpt_idle),
      .job_rf_idle(job.rf_idle),
      .ctrl_req_ready(ctrl.req_ready),
      .ctrl_rsp_valid(ctrl.rsp_valid),
      .ctrl_rsp_err(ctrl.rsp_err),
      .ctrl_idle(ctrl_pending == '0),
      .desc(desc),
      .desc_ok(desc_ok),
      .stop_pending(stop_pending),
      .capture(capture),
      .capture_abort(capture_abort),
      .table_start(table_start),
      .command_stop(command_stop),
      .ckpt_loaded(ckpt_loaded),
      .verify_end(verify_end),
      .runform(runform),
      .out_done_late(out_done_late),
      .loads_done(loads_done),
      .table_done(table_done),
      .load_pending(load_pending),
      .table_failed(table_failed),
      .verdict_bad(verdict_bad),
      .table_done_rf(table_done_rf),
      .table_err(table_err),
      .ckpt_write_done(ckpt_write_done),
      .ckpt_write_ok(ckpt_write_ok),
      .records_done(records_done),
      .job_failed_end(reason.valid),
      .state(state),
      .desc_fetch(desc_fetch),
      .sq_head(sq_head),
      .started(started),
      .all_idle(all_idle),
      .drain_exit(drain_exit),
      .resume_job(resume_job),
      .resume_loaded(resume_loaded),
      .verify_started(verify_started),
      .table_begun(table_begun),
      .ckpt_passed(ckpt_passed),
      .ckpt_stands(ckpt_stands),
      .loaded_stands(loaded_stands),
      .ckpt_written(ckpt_written),
      .ckpt_write_req(ckpt_write_req),
      .ckpt_write_clear(ckpt_write_clear),
      .cycles(cycles),
      .resume_tag(resume_tag),
      .resume_opcode(resume_opcode)
  );

  // Register outputs
  assign csr.busy = state != S_IDLE;
  assign csr.draining = state == S_DRAIN;
  assign csr.cq_full_wait = cq_wait;
  assign csr.wr_ids_retired = job.wr_ids_retired;
  assign csr.ckpt_info = {
    state == S_CKPT,
    resume_job && !ckpt_passed
      && (state == S_LOAD || (resume_loaded && state inside {S_CHECK, S_DECIDE, S_VERIFY})),
    ckpt_stands,
    ckpt_written
  };
  assign csr.sq_head = sq_head;
  // The tile count takes the seed of a resumed job on the edge after its start
  assign csr.rf_active = state == S_RUN && runform && !stop_pending && !job.start;
  assign csr.rf_tiles = rf_tiles[15:0];

endmodule
