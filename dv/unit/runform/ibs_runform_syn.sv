// Run former synthesis wrapper

module ibs_runform_syn #(
    parameter int unsigned LEVELS = 12
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                start,
    input  logic                                                stop,
    input  logic                                                flush,
    input  ibs_pkg::job_cfg_t                                   cfg,
    input  ibs_pkg::job_seed_t                                  seed,
    output logic                                                rf_idle,
    input  logic                                                key_valid,
    input  logic               [             LEVELS-1:0]        key_run,
    input  logic               [                    1:0]        key_beat,
    input  logic               [                    3:0][131:0] key,
    input  logic               [                    3:0][ 17:0] key_tag,
    input  logic                                                chunk_valid,
    input  logic               [             LEVELS-1:0]        chunk_run,
    input  logic               [                    2:0]        chunk_count,
    output logic                                                wr_valid,
    output logic               [             LEVELS-1:0]        wr_run,
    output logic                                                wr_half,
    output logic               [                    3:0][131:0] wr_key,
    output logic               [                    3:0][ 17:0] wr_tag,
    output logic                                                avail_valid,
    output logic               [             LEVELS-1:0]        avail_run,
    output logic               [                    2:0]        avail_first,
    output logic               [                    2:0]        avail_count,
    output logic                                                avail_last,
    output logic                                                avail_eot,
    output logic                                                load_valid,
    input  logic                                                load_ready,
    output logic               [             LEVELS-1:0]        load_run,
    output logic               [ibs_pkg::AXI_ADDR_W-1:0]        load_base,
    output logic               [ ibs_pkg::RUN_LEN_W-1:0]        load_length,
    output logic               [ ibs_pkg::RUN_LEN_W-1:0]        load_first,
    output logic               [ ibs_pkg::RUN_LEN_W-1:0]        load_arrived,
    input  logic                                                root_eot,
    output ibs_pkg::err_t                                       err_out,
    output ibs_pkg::evt_t                                       evt
);

  ibs_job_if job ();
  ibs_rf_if #(
      .RUN_W(LEVELS),
      .KEY_W(132)
  ) rf ();
  ibs_run_load_if #(.RUN_W(LEVELS)) load ();
  ibs_err_if err_bus ();

  // Launch every input from a register, as the staging, job engine, read scheduler and tree
  // do in the whole block, so that paths into the buffer macros start at a flip-flop.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job.start <= 1'b0;
      job.stop <= 1'b0;
      job.flush <= 1'b0;
      rf.key_valid <= 1'b0;
      rf.chunk_valid <= 1'b0;
      load.ready <= 1'b0;
    end else begin
      job.start <= start;
      job.stop <= stop;
      job.flush <= flush;
      rf.key_valid <= key_valid;
      rf.chunk_valid <= chunk_valid;
      load.ready <= load_ready;
    end
  end

  logic root_eot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      root_eot_q <= 1'b0;
    end else begin
      root_eot_q <= root_eot;
    end
  end

  always_ff @(posedge clk) begin
    job.cfg <= cfg;
    job.seed <= seed;
    rf.key_run <= key_run;
    rf.key_beat <= key_beat;
    rf.key <= key;
    rf.key_tag <= key_tag;
    rf.chunk_run <= chunk_run;
    rf.chunk_count <= chunk_count;
  end

  // Outputs
  assign rf_idle = job.rf_idle;
  assign wr_valid = rf.wr_valid;
  assign wr_run = rf.wr_run;
  assign wr_half = rf.wr_half;
  assign wr_key = rf.wr_key;
  assign wr_tag = rf.wr_tag;
  assign avail_valid = rf.avail_valid;
  assign avail_run = rf.avail_run;
  assign avail_first = rf.avail_first;
  assign avail_count = rf.avail_count;
  assign avail_last = rf.avail_last;
  assign avail_eot = rf.avail_eot;
  assign load_valid = load.valid;
  assign load_run = load.run;
  assign load_base = load.base;
  assign load_length = load.length;
  assign load_first = load.first;
  assign load_arrived = load.arrived;
  assign err_out = err_bus.err;

  ibs_run_former #(
      .LEVELS(LEVELS)
  ) u_former (
      .clk     (clk),
      .rst_n   (rst_n),
      .job     (job),
      .rf      (rf),
      .load    (load),
      .root_eot(root_eot_q),
      .err     (err_bus),
      .evt     (evt)
  );

endmodule
