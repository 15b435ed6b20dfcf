// Checkpoint and error manager

module ibs_ckpt
  import ibs_pkg::*;
#(
    parameter int unsigned LEVELS = 12
) (
    input logic clk,
    input logic rst_n,
    ibs_job_if.ckpt job,
    ibs_arrive_if.ckpt arrive,

    // Lines accepted by the write manager and their bursts
    input logic line_push,
    input logic [2:0] line_count,
    input logic [3:0][MAX_RUN_W-1:0] line_runs,
    input logic [3:0][RUN_LEN_W-1:0] line_offsets,
    input logic [KEY_W_DEF-1:0] line_key,
    input logic burst_close,
    input logic burst_commit,

    // Counts of a loaded checkpoint and their lookup by line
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

    // Checkpoint request from the job engine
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
    ibs_rec_wr_if.src rec,
    ibs_err_if.src err,
    output evt_t evt
);

  localparam int unsigned LANES = 16;
  localparam int unsigned LINES = (1 << LEVELS) / LANES;
  localparam int unsigned LINE_W = $clog2(LINES);
  localparam int unsigned OWED_W = 10;

  // Commit queue, push and full kept for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_push;
  logic queue_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [OWED_W-1:0] owed;
  logic queue_bad;
  logic pop_corrected;
  logic pop_uncorrectable;
  logic pop_first_bad;
  logic last_valid;
  logic [MAX_RUN_W-1:0] last_run;
  logic [KEY_W_DEF-1:0] last_key;
  logic [KEY_W_DEF-1:0] tile_key;
  logic [LANES-1:0] commit_we;
  logic [LANES-1:0][LINE_W-1:0] commit_line;
  logic [LANES-1:0][RUN_LEN_W-1:0] commit_offset;

  // Count tables
  logic [LANES-1:0] committed_we;
  logic [LANES-1:0][LINE_W-1:0] committed_waddr;
  logic [LANES-1:0][31:0] committed_wdata;
  logic committed_re;
  logic committed_rvalid;
  logic [LINE_W-1:0] committed_rline;
  logic [LANES-1:0][31:0] committed_rdata;
  logic committed_corrected;
  logic committed_uncorrectable;
  logic [LANES-1:0] arrived_we;
  logic [LANES-1:0][LINE_W-1:0] arrived_waddr;
  logic [LANES-1:0][31:0] arrived_wdata;
  logic arrived_re;
  logic arrived_rvalid;
  logic [LINE_W-1:0] arrived_rline;
  logic [LANES-1:0][31:0] arrived_rdata;
  logic arrived_corrected;
  logic arrived_uncorrectable;
  logic [LINE_W-1:0] table_raddr;

  // Writer status kept for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic write_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  // Commit queue and drain
  assign queue_push = line_push || burst_close;

  ibs_ckpt_queue #(
      .LEVELS(LEVELS),
      .LANES (LANES),
      .OWED_W(OWED_W)
  ) u_commit (
      .clk(clk),
      .rst_n(rst_n),
      .start(job.start),
      .flush(job.flush),
      .seed_last_valid(job.seed.last_valid),
      .seed_out_count(job.seed.out_count[39:0]),
      .seed_last_run(job.seed.last_run),
      .seed_last_key(job.seed.last_key),
      .line_push(line_push),
      .line_count(line_count),
      .line_runs(line_runs),
      .line_offsets(line_offsets),
      .line_key(line_key),
      .burst_close(burst_close),
      .burst_commit(burst_commit),
      .commit_we(commit_we),
      .commit_line(commit_line),
      .commit_offset(commit_offset),
      .owed(owed),
      .queue_full(queue_full),
      .queue_bad(queue_bad),
      .last_valid(last_valid),
      .last_run(last_run),
      .last_key(last_key),
      .num_entries(job.cfg.num_entries),
      .tile_key(tile_key),
      .pop_corrected(pop_corrected),
      .pop_uncorrectable(pop_uncorrectable),
      .pop_first_bad(pop_first_bad)
  );

  // Keep the committed and arrived counts
  ibs_ckpt_table #(
      .LINES(LINES),
      .LANES(LANES)
  ) u_committed (
      .clk(clk),
      .rst_n(rst_n),
      .we(committed_we),
      .waddr(committed_waddr),
      .wdata(committed_wdata),
      .re(committed_re),
      .raddr(table_raddr),
      .rvalid(committed_rvalid),
      .rline(committed_rline),
      .rdata(committed_rdata),
      .corrected(committed_corrected),
      .uncorrectable(committed_uncorrectable)
  );

  ibs_ckpt_table #(
      .LINES(LINES),
      .LANES(LANES)
  ) u_arrived (
      .clk(clk),
      .rst_n(rst_n),
      .we(arrived_we),
      .waddr(arrived_waddr),
      .wdata(arrived_wdata),
      .re(arrived_re),
      .raddr(table_raddr),
      .rvalid(arrived_rvalid),
      .rline(arrived_rline),
      .rdata(arrived_rdata),
      .corrected(arrived_corrected),
      .uncorrectable(arrived_uncorrectable)
  );

  // Write the tables and the checkpoint, and report faults
  ibs_ckpt_ctrl #(
      .LEVELS(LEVELS),
      .LANES (LANES),
      .OWED_W(OWED_W)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .flush(job.flush),
      .opcode(job.cfg.opcode),
      .num_entries(job.cfg.num_entries),
      .ckpt_addr(job.cfg.ckpt_addr),
      .seed_tiles_done(job.seed.tiles_done),
      .ckpt_idle(job.ckpt_idle),
      .arrive_valid(arrive.valid),
      .arrive_run(arrive.run),
      .arrive_count(arrive.count),
      .commit_we(commit_we),
      .commit_line(commit_line),
      .commit_offset(commit_offset),
      .owed(owed),
      .queue_bad(queue_bad),
      .last_valid(last_valid),
      .last_run(last_run),
      .last_key(last_key),
      .tile_key(tile_key),
      .pop_corrected(pop_corrected),
      .pop_uncorrectable(pop_uncorrectable),
      .pop_first_bad(pop_first_bad),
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
      .committed_we(committed_we),
      .committed_waddr(committed_waddr),
      .committed_wdata(committed_wdata),
      .committed_re(committed_re),
      .committed_rvalid(committed_rvalid),
      .committed_rline(committed_rline),
      .committed_rdata(committed_rdata),
      .committed_corrected(committed_corrected),
      .committed_uncorrectable(committed_uncorrectable),
      .arrived_we(arrived_we),
      .arrived_waddr(arrived_waddr),
      .arrived_wdata(arrived_wdata),
      .arrived_re(arrived_re),
      .arrived_rvalid(arrived_rvalid),
      .arrived_rline(arrived_rline),
      .arrived_rdata(arrived_rdata),
      .arrived_corrected(arrived_corrected),
      .arrived_uncorrectable(arrived_uncorrectable),
      .table_raddr(table_raddr),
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
      .write_busy(write_busy),
      .rec_valid(rec.valid),
      .rec_ready(rec.ready),
      .rec_addr(rec.addr),
      .rec_data(rec.data),
      .rec_strb(rec.strb),
      .rec_beats(rec.beats),
      .rec_last(rec.last),
      .rec_done(rec.done),
      .rec_err(rec.err),
      .err(err.err),
      .evt(evt)
  );

endmodule
