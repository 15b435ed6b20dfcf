// Merge tree job control

module ibs_tree_ctrl #(
    parameter int unsigned LEVELS = 12
) (
    input logic clk,
    input logic rst_n,

    // Job control
    input  logic        job_start,
    input  logic        job_stop,
    input  logic        job_flush,
    input  logic [ 7:0] job_opcode,
    input  logic [12:0] job_num_runs,
    output logic        tree_idle,

    // Root requests and leaf arrivals
    input  logic root_req,
    output logic root_req_valid,
    input  logic avail_valid,
    output logic leaf_avail_valid,

    // Root output
    input logic root_valid,
    input logic root_fin,

    // Job state
    output logic        active,
    output logic        local_mode,
    output logic [12:0] num_runs,

    // Controls and state of every level
    output logic [LEVELS:1] cell_start,
    output logic [LEVELS:1] cell_clear,
    output logic [LEVELS:1] cell_run,
    output logic [LEVELS:1] cell_local,
    output logic            leaf_sweep,
    input  logic [LEVELS:1] busy,
    input  logic [LEVELS:1] cell_clearing,
    input  logic [LEVELS:1] store_clearing,
    input  logic            leaf_clearing
);

  import ibs_pkg::*;

  // Job state

  logic start_q;
  logic fin_seen;
  logic clear;

  assign clear = job_flush;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      active <= 1'b0;
      local_mode <= 1'b0;
      num_runs <= '0;
      start_q <= 1'b0;
      fin_seen <= 1'b0;
    end else begin
      start_q <= job_start;
      if (job_start) begin
        active <= 1'b1;
        local_mode <= job_opcode == OP_RUNFORM;
        num_runs <= job_num_runs;
      end
      if (root_valid && root_fin) begin
        fin_seen <= 1'b1;
      end
    end
  end

  // Take root requests and leaf arrivals only inside a job
  assign root_req_valid   = root_req && (active || job_start);
  assign leaf_avail_valid = avail_valid && (active || job_start);

  // Per-level copies of the job controls

  // Each level gets its own registered copy of start, flush, run and the run-formation flag,
  // because one net into every level drives the table and queue enables of levels 10 to 12.
  // The keep attribute stops Yosys from merging the equal copies. Start, flush and the rise of
  // run reach the cells a cycle late, all together, so they keep their order. A stop takes
  // effect a cycle late, and the idle flag waits for the delayed copy.
  logic fin_next;
  logic stopped;
  logic clear_q;

  assign fin_next = fin_seen || (root_valid && root_fin);

  for (genvar k = 1; k <= LEVELS; k++) begin : g_copy
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        cell_start[k] <= 1'b0;
        cell_clear[k] <= 1'b0;
        cell_run[k]   <= 1'b0;
        cell_local[k] <= 1'b0;
      end else begin
        cell_start[k] <= job_start && !clear;
        cell_clear[k] <= clear;
        cell_run[k]   <= active && !job_stop && !fin_next && !clear;
        if (clear) begin
          cell_local[k] <= 1'b0;
        end else if (job_start) begin
          cell_local[k] <= job_opcode == OP_RUNFORM;
        end
      end
    end
  end

  // Track the stop and flush as the cells see them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stopped <= 1'b0;
      clear_q <= 1'b0;
      leaf_sweep <= 1'b0;
    end else begin
      stopped <= job_stop;
      clear_q <= clear;
      leaf_sweep <= start_q && !clear;
    end
  end

  // Idle once every level has drained and every table sweep is done
  logic any_busy;
  logic tables_clearing;

  assign any_busy = |busy;
  assign tables_clearing = |{cell_clearing, store_clearing};

  assign tree_idle = !clear_q && !leaf_clearing && !tables_clearing
      && (!active || ((stopped || fin_seen) && !any_busy));

endmodule
