// Forecast tree checker

module ibs_forecast_chk #(
    parameter  int unsigned LEVELS = 12,
    parameter  int unsigned KEY_W  = 132,
    localparam int unsigned RUNS   = 2 ** LEVELS,
    localparam int unsigned GROUPS = 16,
    localparam int unsigned PAIR_W = KEY_W + LEVELS
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          flush,
    input logic                          busy,
    input logic                          raise_valid,
    input logic [LEVELS-1:0]             raise_run,
    input logic                          move_valid,
    input logic [LEVELS-1:0]             move_run,
    input logic                          move_hit_valid,
    input logic [LEVELS-1:0]             move_hit_run,
    input logic                          pick_enable,
    input logic                          pick_valid,
    input logic [LEVELS-1:0]             pick_run,
    input logic                          pick_empty,
    input logic                          move_empty,
    input logic [  RUNS-1:0]             waiting,
    input logic [GROUPS-1:0]             held,
    input logic [GROUPS-1:0]             root_valid,
    input logic [GROUPS-1:0][PAIR_W-1:0] root_pair,
    input logic                          min_valid,
    input logic [LEVELS-1:0]             min_run,
    input logic                          pick_take,
    input logic                          pick_full,
    input logic                          move_take,
    input logic                          move_full,
    input logic                          release_due,
    input logic [       3:0]             release_group
);

  localparam int unsigned GROUP_LEVELS = LEVELS > 4 ? LEVELS - 4 : 0;
  // Replay, release and pick latency with the clear queues empty, plus margin
  localparam int unsigned STALL_LIMIT = 2 * GROUP_LEVELS + 16;

  logic [RUNS-1:0] owed;
  logic [1:0] move_pipe;
  logic [1:0][LEVELS-1:0] move_pipe_run;
  logic raise_last;
  logic [LEVELS-1:0] raise_last_run;
  logic hit_due;
  logic [LEVELS-1:0] hit_due_run;
  logic [$clog2(STALL_LIMIT+1)-1:0] stall;

  // Requests raised and not yet taken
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

  // Hits due three cycles after their move. A raise sets its waiting bit one cycle after it is
  // given, so the raise of the cycle before the test stage does not count.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      move_pipe  <= '0;
      raise_last <= 1'b0;
      hit_due    <= 1'b0;
    end else begin
      move_pipe <= {move_pipe[0], move_valid};
      raise_last <= raise_valid;
      hit_due <= move_pipe[1] && owed[move_pipe_run[1]] &&
          !(raise_last && raise_last_run == move_pipe_run[1]) &&
          !(pick_valid && pick_run == move_pipe_run[1]) &&
          !(move_hit_valid && move_hit_run == move_pipe_run[1]);
    end
  end

  always_ff @(posedge clk) begin
    move_pipe_run  <= {move_pipe_run[0], move_run};
    raise_last_run <= raise_run;
    hit_due_run    <= move_pipe_run[1];
  end

  // Cycles with work waiting, picks enabled and no other traffic or queued clear
  always_ff @(posedge clk) begin
    if (!rst_n || flush || pick_valid || raise_valid || move_valid || !pick_enable ||
        owed == '0 || !pick_empty || !move_empty) begin
      stall <= '0;
    end else if (stall != '1) begin
      stall <= stall + 1'b1;
    end
  end

  // Inputs
  assert property (@(posedge clk) disable iff (!rst_n) raise_valid |-> !busy);
  assert property (@(posedge clk) disable iff (!rst_n) raise_valid |-> !waiting[raise_run]);
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      raise_valid |-> !owed[raise_run] || (pick_valid && pick_run == raise_run) ||
      (move_hit_valid && move_hit_run == raise_run));

  // Every request leaves once
  assert property (@(posedge clk) disable iff (!rst_n || flush) pick_valid |-> owed[pick_run]);
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      move_hit_valid |-> owed[move_hit_run]);
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      pick_valid && move_hit_valid |-> pick_run != move_hit_run);

  // A move hits exactly when its run is waiting at its test stage
  assert property (@(posedge clk) disable iff (!rst_n || flush) move_hit_valid == hit_due);
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      move_hit_valid |-> move_hit_run == hit_due_run);

  // Nothing is lost
  assert property (@(posedge clk) disable iff (!rst_n) 32'(stall) < STALL_LIMIT);

  // A root or minimum that can be picked names a waiting run
  for (genvar g = 0; g < GROUPS; g++) begin : g_root
    assert property (@(posedge clk) disable iff (!rst_n || flush)
        root_valid[g] && !held[g] |-> waiting[root_pair[g][LEVELS-1:0]]);
  end

  assert property (@(posedge clk) disable iff (!rst_n || flush)
      min_valid && !held[4'(min_run)] |-> waiting[min_run]);

  // Queues and passed-over counts
  assert property (@(posedge clk) disable iff (!rst_n) pick_take |-> !pick_full);
  assert property (@(posedge clk) disable iff (!rst_n) move_take |-> !move_full);
  assert property (@(posedge clk) disable iff (!rst_n) release_due |-> held[release_group]);

endmodule

bind ibs_staging_forecast ibs_forecast_chk #(
    .LEVELS(LEVELS),
    .KEY_W (KEY_W)
) u_forecast_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .busy          (busy),
    .raise_valid   (raise_valid),
    .raise_run     (raise_run),
    .move_valid    (move_valid),
    .move_run      (move_run),
    .move_hit_valid(move_hit_valid),
    .move_hit_run  (move_hit_run),
    .pick_enable   (pick_enable),
    .pick_valid    (pick_valid),
    .pick_run      (pick_run),
    .pick_empty    (pick_empty),
    .move_empty    (move_empty),
    .waiting       (waiting),
    .held          (held),
    .root_valid    (root_valid),
    .root_pair     (root_pair),
    .min_valid     (min_valid),
    .min_run       (min_run),
    .pick_take     (pick_take),
    .pick_full     (pick_full),
    .move_take     (move_take),
    .move_full     (move_full),
    .release_due   (release_valid[1]),
    .release_group (release_group[1])
);
