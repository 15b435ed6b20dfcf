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
    input logic                          dry_valid,
    input logic                          pick_credit,
    input logic                          pick_room,
    input logic                          pick_valid,
    input logic [LEVELS-1:0]             pick_run,
    input logic                          pick_dry,
    input logic                          pick_empty,
    input logic                          move_empty,
    input logic [  RUNS-1:0]             waiting,
    input logic [  RUNS-1:0]             dry,
    input logic [  RUNS-1:0]             queued,
    input logic                          queue_push,
    input logic                          queue_full,
    input logic                          queue_empty,
    input logic [GROUPS-1:0]             held,
    input logic [GROUPS-1:0]             root_valid,
    input logic [GROUPS-1:0][PAIR_W-1:0] root_pair,
    input logic                          min_valid,
    input logic [LEVELS-1:0]             min_run,
    input logic                          pick_take,
    input logic                          pick_full,
    input logic                          move_take,
    input logic [LEVELS-1:0]             move_take_run,
    input logic                          move_full,
    input logic                          release_due,
    input logic [       3:0]             release_group
);

  localparam int unsigned GROUP_LEVELS = LEVELS > 4 ? LEVELS - 4 : 0;
  // Replay, release and pick latency with the clear queues empty, plus margin
  localparam int unsigned STALL_LIMIT = 2 * GROUP_LEVELS + 16;

  logic [RUNS-1:0] owed;
  logic [$clog2(STALL_LIMIT+1)-1:0] stall;
  logic [$clog2(RUNS+STALL_LIMIT+1)-1:0] dry_stall;
  logic [2:0] room_pipe;

  // Requests raised and not yet taken
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      owed <= '0;
    end else begin
      if (pick_valid) begin
        owed[pick_run] <= 1'b0;
      end
      if (move_take) begin
        owed[move_take_run] <= 1'b0;
      end
      if (raise_valid) begin
        owed[raise_run] <= 1'b1;
      end
    end
  end

  // Cycles with work waiting, picks enabled with room and no other traffic or queued clear
  always_ff @(posedge clk) begin
    if (!rst_n || flush || pick_valid || raise_valid || move_valid || dry_valid || !pick_credit ||
        !pick_room || owed == '0 || !pick_empty || !move_empty) begin
      stall <= '0;
    end else if (stall != '1) begin
      stall <= stall + 1'b1;
    end
  end

  // Quiet cycles with a dry run waiting and a credit held but no pick. Stale queue entries can
  // pass first, one a cycle.
  always_ff @(posedge clk) begin
    if (!rst_n || flush || pick_valid || raise_valid || move_valid || dry_valid || !pick_credit ||
        (waiting & dry) == '0 || !pick_empty || !move_empty) begin
      dry_stall <= '0;
    end else if (dry_stall != '1) begin
      dry_stall <= dry_stall + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      room_pipe <= '0;
    end else begin
      room_pipe <= {room_pipe[1:0], pick_room};
    end
  end

  // Inputs
  assert property (@(posedge clk) disable iff (!rst_n) raise_valid |-> !busy);
  assert property (@(posedge clk) disable iff (!rst_n) raise_valid |-> !waiting[raise_run]);
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      raise_valid |-> !owed[raise_run] || (pick_valid && pick_run == raise_run) ||
      (move_take && move_take_run == raise_run));
  assert property (@(posedge clk) disable iff (!rst_n) !(move_valid && dry_valid));

  // Every request leaves once
  assert property (@(posedge clk) disable iff (!rst_n || flush) pick_valid |-> owed[pick_run]);
  assert property (@(posedge clk) disable iff (!rst_n || flush) move_take |-> owed[move_take_run]);

  // Only a dry run is picked without room, and every dry run that waits has a queue entry
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      pick_valid && !room_pipe[2] |-> pick_dry);
  assert property (@(posedge clk) disable iff (!rst_n || flush) (dry & ~waiting) == '0);
  assert property (@(posedge clk) disable iff (!rst_n || flush) (waiting & dry & ~queued) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> !queue_full);
  assert property (@(posedge clk) disable iff (!rst_n || flush) queued == '0 |-> queue_empty);

  // Nothing is lost
  assert property (@(posedge clk) disable iff (!rst_n) 32'(stall) < STALL_LIMIT)
  else $error("no pick for %0d cycles with room: minimum valid %0d run %0d, held groups %h, roots %h",
              stall, min_valid, min_run, held, root_valid);
  assert property (@(posedge clk) disable iff (!rst_n) 32'(dry_stall) < RUNS + STALL_LIMIT);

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

bind ibs_staging_forecast_core ibs_forecast_chk #(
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
    .dry_valid     (dry_valid),
    .pick_credit   (pick_credit),
    .pick_room     (pick_room),
    .pick_valid    (pick_valid),
    .pick_run      (pick_run),
    .pick_dry      (pick_dry),
    .pick_empty    (pick_empty),
    .move_empty    (move_empty),
    .waiting       (waiting),
    .dry           (dry),
    .queued        (queued),
    .queue_push    (queue_push),
    .queue_full    (queue_full),
    .queue_empty   (queue_empty),
    .held          (held),
    .root_valid    (root_valid),
    .root_pair     (root_pair),
    .min_valid     (min_valid),
    .min_run       (min_run),
    .pick_take     (pick_take),
    .pick_full     (pick_full),
    .move_take     (move_take),
    .move_take_run (w1_move_run),
    .move_full     (move_full),
    .release_due   (release_valid[1]),
    .release_group (release_group[1])
);
