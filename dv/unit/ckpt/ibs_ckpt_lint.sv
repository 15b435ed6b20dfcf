// Checkpoint manager lint top

module ibs_ckpt_lint
  import ibs_pkg::*;
#(
    parameter int unsigned LEVELS = 12
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic stop,
    input logic flush,
    input job_cfg_t cfg,
    input job_seed_t seed,
    output logic ckpt_idle,
    input logic arrive_valid,
    input logic [LEVELS-1:0] arrive_run,
    input logic [RUN_LEN_W-1:0] arrive_count,
    input logic line_push,
    input logic [2:0] line_count,
    input logic [3:0][MAX_RUN_W-1:0] line_runs,
    input logic [3:0][RUN_LEN_W-1:0] line_offsets,
    input logic [KEY_W_DEF-1:0] line_key,
    input logic burst_close,
    input logic burst_commit,
    input logic load_we,
    input logic load_arrived,
    input logic [LEVELS-5:0] load_line,
    input logic [15:0][31:0] load_data,
    input logic lookup_re,
    input logic [LEVELS-5:0] lookup_line,
    output logic lookup_valid,
    output logic [LEVELS-5:0] lookup_rline,
    output logic [15:0][31:0] lookup_committed,
    output logic [15:0][31:0] lookup_arrived,
    input logic write_req,
    input logic write_clear,
    input logic [AXI_DATA_W-1:0] desc_line,
    input logic [CNT_W-1:0] out_count,
    input logic [CRC_W-1:0] out_sum,
    input logic [CNT_W-1:0] in_count,
    input logic [CRC_W-1:0] in_sum,
    input logic [31:0] tiles_done,
    input logic [CNT_W-1:0] tile_out_count,
    input logic [CRC_W-1:0] tile_out_sum,
    input logic [CNT_W-1:0] tile_in_count,
    input logic [CRC_W-1:0] tile_in_sum,
    output logic write_done,
    output logic write_ok,
    output logic rec_valid,
    input logic rec_ready,
    output logic [AXI_ADDR_W-1:0] rec_addr,
    output logic [AXI_DATA_W-1:0] rec_data,
    output logic [2:0] rec_beats,
    output logic rec_last,
    input logic rec_done,
    input logic rec_err,
    output err_t err_out,
    output evt_t evt
);

  ibs_job_if job_bus ();
  ibs_arrive_if #(.RUN_W(LEVELS)) arrive_bus ();
  ibs_rec_wr_if rec_bus ();
  ibs_err_if err_bus ();

  // Job side
  assign job_bus.start = start;
  assign job_bus.stop = stop;
  assign job_bus.flush = flush;
  assign job_bus.cfg = cfg;
  assign job_bus.seed = seed;
  assign ckpt_idle = job_bus.ckpt_idle;
  assign arrive_bus.valid = arrive_valid;
  assign arrive_bus.run = arrive_run;
  assign arrive_bus.count = arrive_count;

  // Checkpoint bursts
  assign rec_valid = rec_bus.valid;
  assign rec_bus.ready = rec_ready;
  assign rec_addr = rec_bus.addr;
  assign rec_data = rec_bus.data;
  assign rec_beats = rec_bus.beats;
  assign rec_last = rec_bus.last;
  assign rec_bus.done = rec_done;
  assign rec_bus.err = rec_err;
  assign err_out = err_bus.err;

  ibs_ckpt #(
      .LEVELS(LEVELS)
  ) u_ckpt (
      .clk(clk),
      .rst_n(rst_n),
      .job(job_bus.ckpt),
      .arrive(arrive_bus.ckpt),
      .line_push(line_push),
      .line_count(line_count),
      .line_runs(line_runs),
      .line_offsets(line_offsets),
      .line_key(line_key),
      .burst_close(burst_close),
      .burst_commit(burst_commit),
      .load_we(load_we),
      .load_arrived(load_arrived),
      .load_line(load_line),
      .load_data(load_data),
      .lookup_re(lookup_re),
      .lookup_line(lookup_line),
      .lookup_valid(lookup_valid),
      .lookup_rline(lookup_rline),
      .lookup_committed(lookup_committed),
      .lookup_arrived(lookup_arrived),
      .write_req(write_req),
      .write_clear(write_clear),
      .desc_line(desc_line),
      .out_count(out_count),
      .out_sum(out_sum),
      .in_count(in_count),
      .in_sum(in_sum),
      .tiles_done(tiles_done),
      .tile_out_count(tile_out_count),
      .tile_out_sum(tile_out_sum),
      .tile_in_count(tile_in_count),
      .tile_in_sum(tile_in_sum),
      .write_done(write_done),
      .write_ok(write_ok),
      .rec(rec_bus.src),
      .err(err_bus.src),
      .evt(evt)
  );

endmodule
