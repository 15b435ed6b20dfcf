// Integrity checker with plain ports

module ibs_integrity_wrap
  import ibs_pkg::*;
#(
    parameter int unsigned LEVELS = 12
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      start,
    input  logic                                      flush,
    input  job_cfg_t                                  cfg,
    input  job_seed_t                                 job_seed,
    input  logic                                      in_valid,
    output logic                                      in_ready,
    input  logic      [AXI_DATA_W-1:0]                in_data,
    input  logic      [AXI_STRB_W-1:0]                in_strb,
    input  logic      [           2:0]                in_count,
    input  logic      [           3:0][MAX_RUN_W-1:0] in_runs,
    input  logic      [ KEY_W_DEF-1:0]                in_key,
    input  logic      [           3:0][RUN_LEN_W-1:0] in_offsets,
    input  logic                                      in_last,
    input  logic                                      in_eot,
    input  logic                                      in_eos,
    input  logic                                      in_bad,
    output logic                                      out_valid,
    input  logic                                      out_ready,
    output logic      [AXI_DATA_W-1:0]                out_data,
    output logic      [AXI_STRB_W-1:0]                out_strb,
    output logic      [           2:0]                out_count,
    output logic      [     CRC_W-1:0]                out_sum,
    output logic      [           3:0][MAX_RUN_W-1:0] out_runs,
    output logic      [ KEY_W_DEF-1:0]                out_key,
    output logic      [           3:0][RUN_LEN_W-1:0] out_offsets,
    output logic                                      out_last,
    output logic                                      out_eot,
    output logic                                      out_eos,
    output logic                                      out_bad,
    input  logic                                      pop_valid,
    input  logic      [    LEVELS-1:0]                pop_run,
    input  logic      [           2:0]                pop_pos,
    input  logic      [ KEY_W_DEF-1:0]                pop_key,
    input  logic      [ RUN_LEN_W-1:0]                pop_offset,
    input  logic                                      seed_valid,
    input  logic      [    LEVELS-1:0]                seed_run,
    input  logic      [ KEY_W_DEF-1:0]                seed_key,
    output logic                                      seed_ready,
    output err_t                                      err_out,
    output evt_t                                      evt
);

  ibs_job_if job ();
  ibs_wr_stream_if in_line ();
  ibs_wr_stream_if out_line ();
  ibs_pop_if #(
      .RUN_W(LEVELS),
      .KEY_W(KEY_W_DEF)
  ) pop ();
  ibs_seed_if #(
      .RUN_W(LEVELS),
      .KEY_W(KEY_W_DEF)
  ) seed ();
  ibs_err_if err_bus ();

  // Job control
  assign job.start = start;
  assign job.flush = flush;
  assign job.cfg = cfg;
  assign job.seed = job_seed;

  // Lines in
  assign in_line.valid = in_valid;
  assign in_ready = in_line.ready;
  assign in_line.data = in_data;
  assign in_line.strb = in_strb;
  assign in_line.count = in_count;
  assign in_line.sum = '0;
  assign in_line.runs = in_runs;
  assign in_line.key = in_key;
  assign in_line.offsets = in_offsets;
  assign in_line.last = in_last;
  assign in_line.eot = in_eot;
  assign in_line.eos = in_eos;
  assign in_line.bad = in_bad;

  // Lines out
  assign out_valid = out_line.valid;
  assign out_line.ready = out_ready;
  assign out_data = out_line.data;
  assign out_strb = out_line.strb;
  assign out_count = out_line.count;
  assign out_sum = out_line.sum;
  assign out_runs = out_line.runs;
  assign out_key = out_line.key;
  assign out_offsets = out_line.offsets;
  assign out_last = out_line.last;
  assign out_eot = out_line.eot;
  assign out_eos = out_line.eos;
  assign out_bad = out_line.bad;

  // Pops, seeds and errors
  assign pop.valid = pop_valid;
  assign pop.run = pop_run;
  assign pop.pos = pop_pos;
  assign pop.key = pop_key;
  assign pop.offset = pop_offset;
  assign seed.valid = seed_valid;
  assign seed.run = seed_run;
  assign seed.key = seed_key;
  assign seed_ready = seed.ready;
  assign err_out = err_bus.err;

  ibs_integrity #(
      .LEVELS(LEVELS),
      .KEY_W (KEY_W_DEF)
  ) u_integrity (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job.monitor),
      .in   (in_line.snk),
      .out  (out_line.src),
      .pop  (pop.chk),
      .seed (seed.chk),
      .err  (err_bus.src),
      .evt  (evt)
  );

endmodule
