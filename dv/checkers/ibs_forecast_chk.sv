// Forecast tree checker

module ibs_forecast_chk #(
    parameter  int unsigned LEVELS = 12,
    parameter  int unsigned KEY_W  = 132,
    localparam int unsigned RUNS   = 2 ** LEVELS,
    localparam int unsigned GROUPS = 16,
    localparam int unsigned PAIR_W = KEY_W + LEVELS,
    localparam int unsigned HOLD_W = LEVELS + 2,
    localparam int unsigned FIFO_W = LEVELS + 1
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
    input logic [       3:0]             release_group,
    input logic                          raise_q_valid,
    input logic [LEVELS-1:0]             raise_q_run,
    input logic                          pick_q_valid,
    input logic                          pick_q_queue,
    input logic [LEVELS-1:0]             pick_q_run,
    input logic                          w1_pick_valid,
    input logic                          w1_pick_queue,
    input logic [LEVELS-1:0]             w1_pick_run,
    input logic                          move_q_valid,
    input logic                          move_q_dry,
    input logic [LEVELS-1:0]             move_q_run,
    input logic                          move_miss,
    input logic                          dry_take,
    input logic                          queue_pop,
    input logic [LEVELS-1:0]             queue_head,
    input logic                          pick_pop,
    input logic [LEVELS-1:0]             pick_head,
    input logic                          move_pop,
    input logic [LEVELS-1:0]             move_head,
    input logic                          entry_valid,
    input logic                          entry_release,
    input logic [LEVELS-1:0]             entry_run,
    input logic                          root_write,
    input logic                          root_release,
    input logic [LEVELS-1:0]             root_run,
    input logic [GROUPS-1:0][HOLD_W-1:0] hold,
    input logic [  FIFO_W-1:0]           dry_fifo_total,
    input logic [  FIFO_W-1:0]           dry_fifo_ram_count,
    input logic                          dry_fifo_fetch,
    input logic [LEVELS-1:0]             dry_fifo_wr_ptr,
    input logic [LEVELS-1:0]             dry_fifo_rd_ptr,
    input logic [       1:0]             dry_fifo_ahead,
    input logic                          dry_fifo_ahead_wr_ptr,
    input logic                          dry_fifo_ahead_rd_ptr,
    input logic [  FIFO_W-1:0]           move_fifo_total,
    input logic [  FIFO_W-1:0]           move_fifo_ram_count,
    input logic                          move_fifo_fetch,
    input logic [LEVELS-1:0]             move_fifo_wr_ptr,
    input logic [LEVELS-1:0]             move_fifo_rd_ptr,
    input logic [       1:0]             move_fifo_ahead,
    input logic                          move_fifo_ahead_wr_ptr,
    input logic                          move_fifo_ahead_rd_ptr,
    input logic [       4:0]             pick_fifo_count,
    input logic [       3:0]             pick_fifo_wr_ptr,
    input logic [       3:0]             pick_fifo_rd_ptr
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

  // Invariants of the unbounded proof, with the queues modelled from their pushes and pops
  localparam int unsigned COUNT_W = LEVELS + 3;

  typedef logic [COUNT_W-1:0] count_t;

  function automatic logic [3:0] group_of(logic [LEVELS-1:0] run);
    return 4'(run);
  endfunction

  logic [RUNS-1:0] marked;
  logic [RUNS-1:0] in_dry_fifo;
  logic [RUNS-1:0] queue_flight;
  logic [RUNS-1:0] raise_flight;
  logic [RUNS-1:0] pick_flight;
  count_t pick_entries[GROUPS];
  count_t move_entries[GROUPS];
  count_t entered[GROUPS];
  count_t released[GROUPS];

  // Dry marks that took effect and are not yet picked or taken off
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      marked <= '0;
    end else begin
      if (dry_take) begin
        marked[move_take_run] <= 1'b1;
      end
      if (pick_valid) begin
        marked[pick_run] <= 1'b0;
      end
      if (move_take) begin
        marked[move_take_run] <= 1'b0;
      end
    end
  end

  // Runs in the dry FIFO
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      in_dry_fifo <= '0;
    end else begin
      if (queue_pop) begin
        in_dry_fifo[queue_head] <= 1'b0;
      end
      if (queue_push) begin
        in_dry_fifo[move_take_run] <= 1'b1;
      end
    end
  end

  // Clears in the pick and move queues, and replays from the entry to the root and to the release
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int g = 0; g < GROUPS; g++) begin
        pick_entries[g] <= '0;
        move_entries[g] <= '0;
        entered[g] <= '0;
        released[g] <= '0;
      end
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        pick_entries[g] <= pick_entries[g] +
            count_t'(pick_take && group_of(w1_pick_run) == 4'(g)) -
            count_t'(pick_pop && group_of(pick_head) == 4'(g));
        move_entries[g] <= move_entries[g] +
            count_t'(move_take && group_of(move_take_run) == 4'(g)) -
            count_t'(move_pop && group_of(move_head) == 4'(g));
        entered[g] <= entered[g] +
            count_t'(entry_valid && entry_release && group_of(entry_run) == 4'(g)) -
            count_t'(root_write && root_release && group_of(root_run) == 4'(g));
        released[g] <= released[g] +
            count_t'(root_write && root_release && group_of(root_run) == 4'(g)) -
            count_t'(release_due && release_group == 4'(g));
      end
    end
  end

  always_comb begin
    queue_flight = '0;
    raise_flight = '0;
    pick_flight = '0;
    if (pick_q_valid && pick_q_queue) begin
      queue_flight[pick_q_run] = 1'b1;
    end
    if (w1_pick_valid && w1_pick_queue) begin
      queue_flight[w1_pick_run] = 1'b1;
    end
    if (raise_q_valid) begin
      raise_flight[raise_q_run] = 1'b1;
    end
    if (pick_valid) begin
      pick_flight[pick_run] = 1'b1;
    end
  end

  // Waiting and dry bits against the requests raised and the marks taken
  assert property (@(posedge clk) disable iff (!rst_n) (waiting & ~owed) == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      (owed & ~waiting & ~raise_flight & ~pick_flight) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) raise_q_valid |-> !waiting[raise_q_run]);
  assert property (@(posedge clk) disable iff (!rst_n) (dry & ~marked) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (marked & ~dry & ~pick_flight) == '0);
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      pick_valid |-> pick_dry == marked[pick_run]);
  assert property (@(posedge clk) disable iff (!rst_n || flush) dry_take |-> owed[move_take_run]);
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      !(pick_valid && move_take && pick_run == move_take_run));

  // The dry FIFO holds exactly the queued runs that no FIFO pick has taken yet
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> !in_dry_fifo[move_take_run]);
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> in_dry_fifo[queue_head]);
  assert property (@(posedge clk) disable iff (!rst_n) (in_dry_fifo & queue_flight) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) queued == (in_dry_fifo | queue_flight));
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_q_valid && pick_q_queue && w1_pick_valid && w1_pick_queue |-> pick_q_run != w1_pick_run);

  // A group is passed over exactly while a clear of it is on its way, at most one clear is a
  // pick, and a root is stale only while a replay of its group is on its way
  for (genvar g = 0; g < GROUPS; g++) begin : g_clear
    count_t before_entry;
    count_t picks;

    assign before_entry = pick_entries[g] + move_entries[g] +
        count_t'(pick_q_valid && !pick_q_queue && group_of(pick_q_run) == 4'(g)) +
        count_t'(w1_pick_valid && !w1_pick_queue && group_of(w1_pick_run) == 4'(g)) +
        count_t'(move_q_valid && !move_q_dry && group_of(move_q_run) == 4'(g)) +
        count_t'((move_take || move_miss) && group_of(move_take_run) == 4'(g));
    assign picks = pick_entries[g] + count_t'(pick_q_valid && group_of(pick_q_run) == 4'(g)) +
        count_t'(w1_pick_valid && group_of(w1_pick_run) == 4'(g));

    assert property (@(posedge clk) disable iff (!rst_n)
        32'(hold[g]) == 32'(before_entry) + 32'(entered[g]) + 32'(released[g]));
    assert property (@(posedge clk) disable iff (!rst_n) picks <= 1);
    assert property (@(posedge clk) disable iff (!rst_n)
        root_valid[g] |-> group_of(root_pair[g][LEVELS-1:0]) == 4'(g));
    assert property (@(posedge clk) disable iff (!rst_n)
        root_valid[g] && !waiting[root_pair[g][LEVELS-1:0]] |->
        pick_entries[g] + move_entries[g] + entered[g] != 0);
  end

  // FIFO pointers and counts agree
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(dry_fifo_total) ==
      32'(dry_fifo_ram_count) + 32'(dry_fifo_fetch) + 32'(dry_fifo_ahead));
  assert property (@(posedge clk) disable iff (!rst_n) 32'(dry_fifo_total) <= RUNS);
  assert property (@(posedge clk) disable iff (!rst_n) 32'(dry_fifo_ram_count) <= RUNS);
  assert property (@(posedge clk) disable iff (!rst_n)
      LEVELS'(dry_fifo_wr_ptr - dry_fifo_rd_ptr) == LEVELS'(dry_fifo_ram_count));
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(dry_fifo_ahead) + 32'(dry_fifo_fetch) <= 2);
  assert property (@(posedge clk) disable iff (!rst_n)
      (dry_fifo_ahead_wr_ptr ^ dry_fifo_ahead_rd_ptr) == dry_fifo_ahead[0]);
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(move_fifo_total) ==
      32'(move_fifo_ram_count) + 32'(move_fifo_fetch) + 32'(move_fifo_ahead));
  assert property (@(posedge clk) disable iff (!rst_n) 32'(move_fifo_total) <= RUNS);
  assert property (@(posedge clk) disable iff (!rst_n) 32'(move_fifo_ram_count) <= RUNS);
  assert property (@(posedge clk) disable iff (!rst_n)
      LEVELS'(move_fifo_wr_ptr - move_fifo_rd_ptr) == LEVELS'(move_fifo_ram_count));
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(move_fifo_ahead) + 32'(move_fifo_fetch) <= 2);
  assert property (@(posedge clk) disable iff (!rst_n)
      (move_fifo_ahead_wr_ptr ^ move_fifo_ahead_rd_ptr) == move_fifo_ahead[0]);
  assert property (@(posedge clk) disable iff (!rst_n) 32'(pick_fifo_count) <= 16);
  assert property (@(posedge clk) disable iff (!rst_n)
      4'(pick_fifo_wr_ptr - pick_fifo_rd_ptr) == 4'(pick_fifo_count));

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
    .release_group (release_group[1]),
    .raise_q_valid (raise_q_valid),
    .raise_q_run   (raise_q_run),
    .pick_q_valid  (pick_q_valid),
    .pick_q_queue  (pick_q_queue),
    .pick_q_run    (pick_q_run),
    .w1_pick_valid (w1_pick_valid),
    .w1_pick_queue (w1_pick_queue),
    .w1_pick_run   (w1_pick_run),
    .move_q_valid  (move_q_valid),
    .move_q_dry    (move_q_dry),
    .move_q_run    (move_q_run),
    .move_miss     (move_miss),
    .dry_take      (dry_take),
    .queue_pop     (queue_pop),
    .queue_head    (queue_head),
    .pick_pop      (pick_pop),
    .pick_head     (pick_head),
    .move_pop      (move_pop),
    .move_head     (move_head),
    .entry_valid   (entry_valid),
    .entry_release (entry_release),
    .entry_run     (entry_run),
    .root_write    (root_write),
    .root_release  (root_release),
    .root_run      (root_run),
    .hold          (hold),
    .dry_fifo_total        (u_take.u_dry_queue.total),
    .dry_fifo_ram_count    (u_take.u_dry_queue.ram_count),
    .dry_fifo_fetch        (u_take.u_dry_queue.fetch_q),
    .dry_fifo_wr_ptr       (u_take.u_dry_queue.wr_ptr),
    .dry_fifo_rd_ptr       (u_take.u_dry_queue.rd_ptr),
    .dry_fifo_ahead        (u_take.u_dry_queue.u_ahead.count),
    .dry_fifo_ahead_wr_ptr (u_take.u_dry_queue.u_ahead.wr_ptr),
    .dry_fifo_ahead_rd_ptr (u_take.u_dry_queue.u_ahead.rd_ptr),
    .move_fifo_total       (u_move_queue.total),
    .move_fifo_ram_count   (u_move_queue.ram_count),
    .move_fifo_fetch       (u_move_queue.fetch_q),
    .move_fifo_wr_ptr      (u_move_queue.wr_ptr),
    .move_fifo_rd_ptr      (u_move_queue.rd_ptr),
    .move_fifo_ahead       (u_move_queue.u_ahead.count),
    .move_fifo_ahead_wr_ptr(u_move_queue.u_ahead.wr_ptr),
    .move_fifo_ahead_rd_ptr(u_move_queue.u_ahead.rd_ptr),
    .pick_fifo_count       (pick_count),
    .pick_fifo_wr_ptr      (u_pick_queue.wr_ptr),
    .pick_fifo_rd_ptr      (u_pick_queue.rd_ptr)
);
