// Output assembler with plain ports

module ibs_out_asm_wrap
  import ibs_pkg::*;
#(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned KEY_W  = 132
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       start,
    input  logic                                       stop,
    input  logic                                       flush,
    input  job_cfg_t                                   cfg,
    input  job_seed_t                                  job_seed,
    output logic                                       out_idle,
    input  logic                                       load_valid,
    input  logic                                       load_ready,
    input  logic      [     LEVELS-1:0]                load_run,
    input  logic      [  RUN_LEN_W-1:0]                load_first,
    output logic                                       tree_req,
    input  logic                                       tree_valid,
    input  logic      [      KEY_W-1:0]                tree_key,
    input  logic      [     LEVELS-1:0]                tree_run,
    input  logic      [      TAG_W-1:0]                tree_tag,
    input  logic                                       tree_fin,
    input  logic                                       tree_eot,
    input  logic                                       tree_bad,
    output logic                                       pay_req_valid,
    output logic      [PTAG_LINE_W-1:0]                pay_req_line,
    output logic      [ PTAG_POS_W-1:0]                pay_req_pos,
    output logic                                       pay_req_free,
    output logic      [     LEVELS-1:0]                pay_req_run,
    output logic      [  RUN_LEN_W-1:0]                pay_req_offset,
    input  logic                                       pay_rsp_valid,
    input  logic      [ AXI_DATA_W-1:0]                pay_rsp_data,
    input  logic                                       pay_rsp_err,
    output logic                                       line_valid,
    input  logic                                       line_ready,
    output logic      [ AXI_DATA_W-1:0]                line_data,
    output logic      [ AXI_STRB_W-1:0]                line_strb,
    output logic      [            2:0]                line_count,
    output logic      [      CRC_W-1:0]                line_sum,
    output logic      [            3:0][MAX_RUN_W-1:0] line_runs,
    output logic      [  KEY_W_DEF-1:0]                line_key,
    output logic      [            3:0][RUN_LEN_W-1:0] line_offsets,
    output logic                                       line_last,
    output logic                                       line_eot,
    output logic                                       line_eos,
    output logic                                       line_bad,
    output err_t                                       err_out,
    output evt_t                                       evt
);

  ibs_job_if job ();
  ibs_run_load_if #(.RUN_W(LEVELS)) load ();
  ibs_tree_out_if #(
      .RUN_W(LEVELS),
      .KEY_W(KEY_W)
  ) tree ();
  ibs_payload_rd_if #(.RUN_W(LEVELS)) pay ();
  ibs_wr_stream_if line ();
  ibs_err_if err_bus ();

  // Job control
  assign job.start = start;
  assign job.stop = stop;
  assign job.flush = flush;
  assign job.cfg = cfg;
  assign job.seed = job_seed;
  assign out_idle = job.out_idle;

  // Run loads and tree output
  assign load.valid = load_valid;
  assign load.ready = load_ready;
  assign load.run = load_run;
  assign load.first = load_first;
  assign tree_req = tree.req;
  assign tree.valid = tree_valid;
  assign tree.key = tree_key;
  assign tree.run = tree_run;
  assign tree.tag = tree_tag;
  assign tree.fin = tree_fin;
  assign tree.eot = tree_eot;
  assign tree.bad = tree_bad;

  // Payload reads
  assign pay_req_valid = pay.req_valid;
  assign pay_req_line = pay.req_line;
  assign pay_req_pos = pay.req_pos;
  assign pay_req_free = pay.req_free;
  assign pay_req_run = pay.req_run;
  assign pay_req_offset = pay.req_offset;
  assign pay.rsp_valid = pay_rsp_valid;
  assign pay.rsp_data = pay_rsp_data;
  assign pay.rsp_err = pay_rsp_err;

  // Lines out and errors
  assign line_valid = line.valid;
  assign line.ready = line_ready;
  assign line_data = line.data;
  assign line_strb = line.strb;
  assign line_count = line.count;
  assign line_sum = line.sum;
  assign line_runs = line.runs;
  assign line_key = line.key;
  assign line_offsets = line.offsets;
  assign line_last = line.last;
  assign line_eot = line.eot;
  assign line_eos = line.eos;
  assign line_bad = line.bad;
  assign err_out = err_bus.err;

  ibs_out_asm #(
      .LEVELS(LEVELS),
      .KEY_W (KEY_W)
  ) u_asm (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job.out),
      .load (load.monitor),
      .tree (tree.out),
      .pay  (pay.out),
      .line (line.src),
      .err  (err_bus.src),
      .evt  (evt)
  );

endmodule
