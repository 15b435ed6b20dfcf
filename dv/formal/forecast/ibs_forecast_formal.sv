// Forecast tree proof harness

module ibs_forecast_formal #(
    parameter int unsigned LEVELS = 4,
    parameter int unsigned KEY_W = 4,
    localparam int unsigned RUNS = 2 ** LEVELS,
    localparam int unsigned GROUP_LEVELS = LEVELS > 4 ? LEVELS - 4 : 0,
    // Replay, release and pick latency with the clear queues empty
    parameter int unsigned STALL_LIMIT = 2 * GROUP_LEVELS + 10
) (
    input logic              clk,
    input logic              flush,
    input logic              raise_valid,
    input logic [LEVELS-1:0] raise_run,
    input logic [ KEY_W-1:0] raise_key,
    input logic              move_valid,
    input logic [LEVELS-1:0] move_run,
    input logic              pick_enable
);
  import ibs_pkg::*;


  // The proof needs a known first cycle, which only this harness may rely on.
  /* verilator lint_off PROCASSINIT */
  logic init = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic rst_n;

  logic busy;
  logic move_hit_valid;
  logic [LEVELS-1:0] move_hit_run;
  logic pick_valid;
  logic [LEVELS-1:0] pick_run;
  logic err_valid;
  // Error details are not needed while no fault is planted
  /* verilator lint_off UNUSEDSIGNAL */
  logic [7:0] err_code;
  logic [LEVELS-1:0] err_run;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  assign rst_n = !init;

  ibs_staging_forecast #(
      .LEVELS(LEVELS),
      .KEY_W (KEY_W)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .busy          (busy),
      .raise_valid   (raise_valid),
      .raise_run     (raise_run),
      .raise_key     (raise_key),
      .move_valid    (move_valid),
      .move_run      (move_run),
      .move_hit_valid(move_hit_valid),
      .move_hit_run  (move_hit_run),
      .pick_enable   (pick_enable),
      .pick_valid    (pick_valid),
      .pick_run      (pick_run),
      .err_valid     (err_valid),
      .err_code      (err_code),
      .err_run       (err_run)
  );

  // Own record of the requests raised and not yet taken
  logic [RUNS-1:0] owed;
  logic [1:0] move_pipe;
  logic [1:0][LEVELS-1:0] move_pipe_run;
  logic hit_due;
  logic [LEVELS-1:0] hit_due_run;
  logic [$clog2(STALL_LIMIT+1)-1:0] stall;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      owed <= '0;
    end else begin
      if (pick_valid) begin
        owed[pick_run] <= 1'b0;
      end
      if (move_hit_valid) begin
        owed[move_hit_run] <= 1'b0;
      end
      if (raise_valid) begin
        owed[raise_run] <= 1'b1;
      end
    end
  end

  // A move hits when its run is owed as its test stage runs. A raise sets its waiting bit one
  // cycle after it is given, so the raise of the cycle before does not count.
  logic raise_last;
  logic [LEVELS-1:0] raise_last_run;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      raise_last <= 1'b0;
    end else begin
      raise_last <= raise_valid;
    end
  end

  always_ff @(posedge clk) begin
    raise_last_run <= raise_run;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      move_pipe <= '0;
      hit_due   <= 1'b0;
    end else begin
      move_pipe <= {move_pipe[0], move_valid};
      hit_due <= move_pipe[1] && owed[move_pipe_run[1]] &&
          !(raise_last && raise_last_run == move_pipe_run[1]) &&
          !(pick_valid && pick_run == move_pipe_run[1]) &&
          !(move_hit_valid && move_hit_run == move_pipe_run[1]);
    end
  end

  always_ff @(posedge clk) begin
    move_pipe_run <= {move_pipe_run[0], move_run};
    hit_due_run   <= move_pipe_run[1];
  end

  // Quiet cycles with requests waiting and picks enabled
  always_ff @(posedge clk) begin
    if (!rst_n || flush || pick_valid || raise_valid || move_valid || !pick_enable ||
        owed == '0 || !u_dut.pick_empty || !u_dut.move_empty) begin
      stall <= '0;
    end else if (stall != '1) begin
      stall <= stall + 1'b1;
    end
  end

  // Constrain the environment
  always @(posedge clk) begin
    if (rst_n) begin
      if (raise_valid) begin
        assume (!busy);
        assume (!owed[raise_run]);
      end
    end
  end

`ifdef PROOF_ONCE
  // Every request leaves once, by a pick or a move hit
  always @(posedge clk) begin
    if (rst_n && !flush) begin
      if (pick_valid) begin
        assert (owed[pick_run]);
      end
      assert (move_hit_valid == hit_due);
      if (move_hit_valid) begin
        assert (move_hit_run == hit_due_run);
      end
      assert (!(pick_valid && move_hit_valid && pick_run == move_hit_run));
    end
  end
`endif

`ifdef PROOF_LIVE
  // A waiting request is picked, and no pick finds its waiting bit clear
  always @(posedge clk) begin
    if (rst_n && !flush) begin
      assert (32'(stall) < STALL_LIMIT);
      assert (!err_valid);
    end
  end
`endif

endmodule
