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
    input logic              dry_valid,
    input logic [LEVELS-1:0] dry_run,
    input logic              pick_credit,
    input logic              pick_room
);
  import ibs_pkg::*;

  // The proof needs a known first cycle, which only this harness may rely on.
  /* verilator lint_off PROCASSINIT */
  logic init = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic rst_n;

  logic busy;
  logic pick_valid;
  logic [LEVELS-1:0] pick_run;
  logic pick_dry;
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
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .busy       (busy),
      .raise_valid(raise_valid),
      .raise_run  (raise_run),
      .raise_key  (raise_key),
      .move_valid (move_valid),
      .move_run   (move_run),
      .dry_valid  (dry_valid),
      .dry_run    (dry_run),
      .pick_credit(pick_credit),
      .pick_room  (pick_room),
      .pick_valid (pick_valid),
      .pick_run   (pick_run),
      .pick_dry   (pick_dry),
      .err_valid  (err_valid),
      .err_code   (err_code),
      .err_run    (err_run)
  );

  // Own record of the requests raised and not yet taken, and of the dry marks that found one
  logic [RUNS-1:0] owed;
  logic [RUNS-1:0] marked;
  logic [2:0] room_pipe;
  logic [$clog2(STALL_LIMIT+1)-1:0] stall;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      owed   <= '0;
      marked <= '0;
    end else begin
      if (u_dut.u_core.dry_take) begin
        marked[u_dut.u_core.w1_move_run] <= 1'b1;
      end
      if (pick_valid) begin
        owed[pick_run]   <= 1'b0;
        marked[pick_run] <= 1'b0;
      end
      if (u_dut.u_core.move_take) begin
        owed[u_dut.u_core.w1_move_run]   <= 1'b0;
        marked[u_dut.u_core.w1_move_run] <= 1'b0;
      end
      if (raise_valid) begin
        owed[raise_run] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      room_pipe <= '0;
    end else begin
      room_pipe <= {room_pipe[1:0], pick_room};
    end
  end

  // Quiet cycles with requests waiting and picks enabled with room
  always_ff @(posedge clk) begin
    if (!rst_n || flush || pick_valid || raise_valid || move_valid || dry_valid ||
        !pick_credit || !pick_room || owed == '0 || !u_dut.u_core.pick_empty ||
        !u_dut.u_core.move_empty) begin
      stall <= '0;
    end else if (stall != '1) begin
      stall <= stall + 1'b1;
    end
  end

  // Constrain the environment
  always @(posedge clk) begin
    if (rst_n) begin
      assume (!(move_valid && dry_valid));
      if (raise_valid) begin
        assume (!busy);
        assume (!owed[raise_run]);
      end
    end
  end

`ifdef PROOF_ONCE
  // Every request leaves once, a dry mark only finds a waiting run, only a dry run is picked
  // without room, and the dry queue never overflows
  always @(posedge clk) begin
    if (rst_n && !flush) begin
      if (pick_valid) begin
        assert (owed[pick_run]);
        assert (pick_dry == marked[pick_run]);
        assert (room_pipe[2] || pick_dry);
      end
      if (u_dut.u_core.move_take) begin
        assert (owed[u_dut.u_core.w1_move_run]);
      end
      if (u_dut.u_core.dry_take) begin
        assert (owed[u_dut.u_core.w1_move_run]);
      end
      assert (!(pick_valid && u_dut.u_core.move_take && pick_run == u_dut.u_core.w1_move_run));
      assert (!(u_dut.u_core.queue_push && u_dut.u_core.queue_full));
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
