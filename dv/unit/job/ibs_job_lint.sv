// Job engine lint top

module ibs_job_lint
  import ibs_pkg::*;
#(
    parameter int unsigned LEVELS = 12
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic abort_cmd,
    input logic preempt,
    input logic [31:0] timeout,
    input logic [AXI_ADDR_W-1:0] sq_base,
    input logic [3:0] sq_size,
    input logic [15:0] sq_tail,
    input logic [AXI_ADDR_W-1:0] cq_base,
    input logic [3:0] cq_size,
    input logic [15:0] cq_head,
    input logic [AXI_ADDR_W-1:0] eq_base,
    input logic [3:0] eq_size,
    input logic [15:0] eq_head,
    output logic [15:0] status_fold,
    output logic [7:0] event_fold,
    input logic [5:0] unit_idle,
    input logic out_done,
    input logic wr_ids_retired,
    input logic [CNT_W-1:0] in_count,
    input logic [CRC_W-1:0] in_sum,
    input logic [CNT_W-1:0] out_count,
    input logic [CRC_W-1:0] out_sum,
    output logic start,
    output logic stop,
    output logic flush,
    output job_cfg_t cfg,
    output logic ctrl_req_valid,
    input logic ctrl_req_ready,
    output logic [AXI_ADDR_W-1:0] ctrl_req_addr,
    output logic [2:0] ctrl_req_beats,
    output logic [CTRL_TAG_W-1:0] ctrl_req_tag,
    input logic ctrl_rsp_valid,
    input logic [AXI_DATA_W-1:0] ctrl_rsp_data,
    input logic ctrl_rsp_last,
    input logic ctrl_rsp_err,
    input logic [CTRL_TAG_W-1:0] ctrl_rsp_tag,
    output logic load_valid,
    input logic load_ready,
    output logic [LEVELS-1:0] load_run,
    output logic [AXI_ADDR_W-1:0] load_base,
    output logic [RUN_LEN_W-1:0] load_length,
    output logic [RUN_LEN_W-1:0] load_first,
    output logic [RUN_LEN_W-1:0] load_arrived,
    output logic rec_valid,
    input logic rec_ready,
    output logic [AXI_ADDR_W-1:0] rec_addr,
    output logic [AXI_DATA_W-1:0] rec_data,
    output logic [2:0] rec_beats,
    output logic rec_last,
    input logic rec_done,
    input logic rec_err,
    input err_t [6:0] errors,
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
    input logic ckpt_rec_valid,
    input logic [AXI_ADDR_W-1:0] ckpt_rec_addr,
    input logic [AXI_DATA_W-1:0] ckpt_rec_data,
    input logic [2:0] ckpt_rec_beats,
    input logic ckpt_rec_last,
    output logic ckpt_rec_ready,
    output logic ckpt_rec_done,
    output logic ckpt_rec_err,
    input logic ckpt_idle,
    output logic [3:0] ckpt_info,
    output logic [31:0] ckpt_cycles,
    output logic ckpt_cycles_valid,
    input logic rf_load_valid,
    output logic rf_load_ready,
    input logic [LEVELS-1:0] rf_load_run,
    input logic [AXI_ADDR_W-1:0] rf_load_base,
    input logic [RUN_LEN_W-1:0] rf_load_length,
    input err_t rf_error,
    output logic rf_tile,
    input logic axi_response,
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
  ibs_err_if err_ckpt ();
  ibs_rec_wr_if ckpt_rec_bus ();
  ibs_err_if err_rf ();
  ibs_run_load_if #(.RUN_W(LEVELS)) rf_load_bus ();

  assign rf_load_bus.valid = rf_load_valid;
  assign rf_load_ready = rf_load_bus.ready;
  assign rf_load_bus.run = rf_load_run;
  assign rf_load_bus.base = rf_load_base;
  assign rf_load_bus.length = rf_load_length;
  assign rf_load_bus.first = '0;
  assign rf_load_bus.arrived = '0;
  assign err_rf.err = rf_error;

  // Register side
  assign csr_bus.enable = enable;
  assign csr_bus.abort = abort_cmd;
  assign csr_bus.preempt = preempt;
  assign csr_bus.timeout = timeout;
  assign csr_bus.sq_base = sq_base;
  assign csr_bus.sq_size = sq_size;
  assign csr_bus.sq_tail = sq_tail;
  assign csr_bus.cq_base = cq_base;
  assign csr_bus.cq_size = cq_size;
  assign csr_bus.cq_head = cq_head;
  assign csr_bus.eq_base = eq_base;
  assign csr_bus.eq_size = eq_size;
  assign csr_bus.eq_head = eq_head;
  assign status_fold = csr_bus.sq_head ^ csr_bus.cq_tail ^ csr_bus.eq_tail ^ csr_bus.cur_tag
      ^ {8'd0, csr_bus.cur_opcode}
      ^ {12'd0, csr_bus.wr_ids_retired, csr_bus.busy, csr_bus.draining, csr_bus.cq_full_wait};
  assign event_fold = {
    csr_bus.job_start,
    csr_bus.enable_clr,
    csr_bus.cq_written,
    csr_bus.eq_written,
    csr_bus.eq_dropped,
    csr_bus.job_good,
    csr_bus.job_failed,
    1'b0
  };

  // Unit side
  assign job_bus.rd_idle = unit_idle[0];
  assign job_bus.stg_idle = unit_idle[1];
  assign job_bus.tree_idle = unit_idle[2];
  assign job_bus.out_idle = unit_idle[3];
  assign job_bus.wr_idle = unit_idle[4];
  assign job_bus.wr_ids_retired = wr_ids_retired;
  assign job_bus.ckpt_idle = ckpt_idle;
  assign job_bus.rf_idle = unit_idle[5];
  assign job_bus.out_done = out_done;
  assign job_bus.in_count = in_count;
  assign job_bus.in_sum = in_sum;
  assign job_bus.out_count = out_count;
  assign job_bus.out_sum = out_sum;
  assign start = job_bus.start;
  assign stop = job_bus.stop;
  assign flush = job_bus.flush;
  assign cfg = job_bus.cfg;

  // Control reads
  assign ctrl_req_valid = ctrl_bus.req_valid;
  assign ctrl_bus.req_ready = ctrl_req_ready;
  assign ctrl_req_addr = ctrl_bus.req_addr;
  assign ctrl_req_beats = ctrl_bus.req_beats;
  assign ctrl_req_tag = ctrl_bus.req_tag;
  assign ctrl_bus.rsp_valid = ctrl_rsp_valid;
  assign ctrl_bus.rsp_data = ctrl_rsp_data;
  assign ctrl_bus.rsp_last = ctrl_rsp_last;
  assign ctrl_bus.rsp_err = ctrl_rsp_err;
  assign ctrl_bus.rsp_tag = ctrl_rsp_tag;

  // Run loads
  assign load_valid = load_bus.valid;
  assign load_bus.ready = load_ready;
  assign load_run = load_bus.run;
  assign load_base = load_bus.base;
  assign load_length = load_bus.length;
  assign load_first = load_bus.first;
  assign load_arrived = load_bus.arrived;

  // Records
  assign rec_valid = rec_bus.valid;
  assign rec_bus.ready = rec_ready;
  assign rec_addr = rec_bus.addr;
  assign rec_data = rec_bus.data;
  assign rec_beats = rec_bus.beats;
  assign rec_last = rec_bus.last;
  assign rec_bus.done = rec_done;
  assign rec_bus.err = rec_err;

  // Error reports
  assign err_rd.err = errors[0];
  assign err_stg.err = errors[1];
  assign err_tree.err = errors[2];
  assign err_out.err = errors[3];
  assign err_int.err = errors[4];
  assign err_wr.err = errors[5];
  assign err_ckpt.err = errors[6];

  // Checkpoint side
  assign ckpt_rec_bus.valid = ckpt_rec_valid;
  assign ckpt_rec_bus.addr = ckpt_rec_addr;
  assign ckpt_rec_bus.data = ckpt_rec_data;
  assign ckpt_rec_bus.strb = '1;
  assign ckpt_rec_bus.beats = ckpt_rec_beats;
  assign ckpt_rec_bus.last = ckpt_rec_last;
  assign ckpt_rec_ready = ckpt_rec_bus.ready;
  assign ckpt_rec_done = ckpt_rec_bus.done;
  assign ckpt_rec_err = ckpt_rec_bus.err;
  assign ckpt_info = csr_bus.ckpt_info;
  assign ckpt_cycles = csr_bus.ckpt_cycles;
  assign ckpt_cycles_valid = csr_bus.ckpt_cycles_valid;

  ibs_job_engine #(
      .LEVELS(LEVELS)
  ) u_engine (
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
      .rf_tiles(rf_tiles),
      .rf_out_count(rf_out_count),
      .rf_out_sum(rf_out_sum),
      .rf_in_count(rf_in_count),
      .rf_in_sum(rf_in_sum),
      .out_sum_settled(job_bus.out_sum),
      .axi_response(axi_response),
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

endmodule
