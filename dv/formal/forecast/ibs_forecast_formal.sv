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
        assume (!owed[raise_run] || (pick_valid && pick_run == raise_run) ||
                (u_dut.u_core.move_take && u_dut.u_core.w1_move_run == raise_run));
      end
    end
  end

`ifdef PROOF_ONCE
  // The invariants below name every pipeline stage of a clear by hand and take each group to
  // hold one slot, which is true up to LEVELS 4 only.
  if (LEVELS > 4) begin : g_too_large
    $error("forecast_once needs LEVELS 4 or less");
  end

  localparam int unsigned GROUPS = 16;
  localparam int unsigned COUNT_W = LEVELS + 3;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [LEVELS-1:0] run_t;

  // Entries of the dry FIFO by run, and of the pick and move queues by group
  count_t dry_entries[RUNS];
  count_t pick_entries[GROUPS];
  count_t move_entries[GROUPS];
  count_t clears[GROUPS];
  count_t picks[GROUPS];
  count_t replays[GROUPS];

  always_comb begin
    for (int r = 0; r < RUNS; r++) begin
      dry_entries[r] = '0;
      for (int i = 0; i < RUNS; i++) begin
        dry_entries[r] += count_t'(32'(run_t'(i - u_dut.u_core.u_take.u_dry_queue.rd_ptr)) <
            32'(u_dut.u_core.u_take.u_dry_queue.ram_count) &&
            32'(u_dut.u_core.u_take.u_dry_queue.u_ram.g_model.mem[i]) == r);
      end
      dry_entries[r] += count_t'(u_dut.u_core.u_take.u_dry_queue.fetch_q &&
                                 32'(u_dut.u_core.u_take.u_dry_queue.ram_rdata) == r);
      for (int i = 0; i < 2; i++) begin
        dry_entries[r] += count_t'(32'(1'(i - u_dut.u_core.u_take.u_dry_queue.u_ahead.rd_ptr)) <
            32'(u_dut.u_core.u_take.u_dry_queue.u_ahead.count) &&
            32'(u_dut.u_core.u_take.u_dry_queue.u_ahead.mem[i]) == r);
      end
    end
  end

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      pick_entries[g] = '0;
      for (int i = 0; i < 16; i++) begin
        pick_entries[g] += count_t'(32'(4'(i - u_dut.u_core.u_pick_queue.rd_ptr)) <
            32'(u_dut.u_core.u_pick_queue.count) && 32'(u_dut.u_core.u_pick_queue.mem[i]) == g);
      end

      move_entries[g] = '0;
      for (int i = 0; i < RUNS; i++) begin
        move_entries[g] += count_t'(32'(run_t'(i - u_dut.u_core.u_move_queue.rd_ptr)) <
            32'(u_dut.u_core.u_move_queue.ram_count) &&
            32'(u_dut.u_core.u_move_queue.u_ram.g_model.mem[i]) == g);
      end
      move_entries[g] += count_t'(u_dut.u_core.u_move_queue.fetch_q &&
                                  32'(u_dut.u_core.u_move_queue.ram_rdata) == g);
      for (int i = 0; i < 2; i++) begin
        move_entries[g] += count_t'(32'(1'(i - u_dut.u_core.u_move_queue.u_ahead.rd_ptr)) <
            32'(u_dut.u_core.u_move_queue.u_ahead.count) &&
            32'(u_dut.u_core.u_move_queue.u_ahead.mem[i]) == g);
      end
    end
  end

  // Clears of each group between the pass-over count and the release, and picks of each group
  // before the replay
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      clears[g] = pick_entries[g] + move_entries[g];
      clears[g] += count_t'(u_dut.u_core.pick_q_valid && !u_dut.u_core.pick_q_queue &&
                            32'(u_dut.u_core.pick_q_run) == g);
      clears[g] += count_t'(u_dut.u_core.w1_pick_valid && !u_dut.u_core.w1_pick_queue &&
                            32'(u_dut.u_core.w1_pick_run) == g);
      clears[g] += count_t'(u_dut.u_core.move_q_valid && !u_dut.u_core.move_q_dry && 32'(u_dut.u_core.move_q_run) == g);
      clears[g] += count_t'(u_dut.u_core.u_take.w1_move_valid && !u_dut.u_core.u_take.w1_move_dry &&
                            32'(u_dut.u_core.w1_move_run) == g);
      clears[g] += count_t'(u_dut.u_core.entry_q_valid && u_dut.u_core.entry_q_release &&
                            32'(u_dut.u_core.entry_q_run) == g);
      clears[g] += count_t'(u_dut.u_core.e_valid && u_dut.u_core.e_release && 32'(u_dut.u_core.e_run) == g);
      clears[g] += count_t'(u_dut.u_core.release_valid[0] && 32'(u_dut.u_core.release_group[0]) == g);
      clears[g] += count_t'(u_dut.u_core.release_valid[1] && 32'(u_dut.u_core.release_group[1]) == g);

      replays[g] = pick_entries[g] + move_entries[g];
      replays[g] += count_t'(u_dut.u_core.entry_q_valid && u_dut.u_core.entry_q_release &&
                             32'(u_dut.u_core.entry_q_run) == g);
      replays[g] += count_t'(u_dut.u_core.e_valid && u_dut.u_core.e_release && 32'(u_dut.u_core.e_run) == g);

      picks[g] = pick_entries[g];
      picks[g] += count_t'(u_dut.u_core.pick_q_valid && 32'(u_dut.u_core.pick_q_run) == g);
      picks[g] += count_t'(u_dut.u_core.w1_pick_valid && 32'(u_dut.u_core.w1_pick_run) == g);
    end
  end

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

  // Waiting, dry and queued bits against the requests raised and the dry marks taken
  always @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < RUNS; r++) begin
        assert (!u_dut.u_core.waiting[r] || owed[r]);
        assert (!owed[r] || u_dut.u_core.waiting[r] ||
                (u_dut.u_core.raise_q_valid && 32'(u_dut.u_core.raise_q_run) == r) ||
                (pick_valid && 32'(pick_run) == r));
        assert (!(u_dut.u_core.raise_q_valid && 32'(u_dut.u_core.raise_q_run) == r && u_dut.u_core.waiting[r]));
        assert (!u_dut.u_core.dry[r] || u_dut.u_core.waiting[r]);
        assert (!u_dut.u_core.dry[r] || marked[r]);
        assert (!marked[r] || u_dut.u_core.dry[r] || (pick_valid && 32'(pick_run) == r));
        assert (!(u_dut.u_core.waiting[r] && u_dut.u_core.dry[r]) || u_dut.u_core.queued[r]);
        assert (32'(dry_entries[r]) +
                32'(u_dut.u_core.pick_q_valid && u_dut.u_core.pick_q_queue && 32'(u_dut.u_core.pick_q_run) == r) +
                32'(u_dut.u_core.w1_pick_valid && u_dut.u_core.w1_pick_queue && 32'(u_dut.u_core.w1_pick_run) == r) ==
                32'(u_dut.u_core.queued[r]));
      end
    end
  end

  // Each group is passed over exactly while a clear of it is on its way, at most one of them a
  // pick, and a group root that is not passed over names a waiting run
  always @(posedge clk) begin
    if (rst_n) begin
      for (int g = 0; g < GROUPS; g++) begin
        assert (32'(u_dut.u_core.hold[g]) == 32'(clears[g]));
        assert (picks[g] <= 1);
        if (g < RUNS) begin
          assert (!u_dut.u_core.root_valid[g] || 32'(u_dut.u_core.root_pair[g][LEVELS-1:0]) == g);
          assert (!u_dut.u_core.root_valid[g] || u_dut.u_core.held[g] || u_dut.u_core.waiting[g]);
          assert (!u_dut.u_core.root_valid[g] || u_dut.u_core.waiting[g] || replays[g] != 0);
        end else begin
          assert (!u_dut.u_core.root_valid[g]);
        end
      end
    end
  end

  // FIFO pointers and counts agree
  always @(posedge clk) begin
    if (rst_n) begin
      assert (32'(u_dut.u_core.u_take.u_dry_queue.total) ==
              32'(u_dut.u_core.u_take.u_dry_queue.ram_count) + 32'(u_dut.u_core.u_take.u_dry_queue.fetch_q) +
              32'(u_dut.u_core.u_take.u_dry_queue.u_ahead.count));
      assert (32'(u_dut.u_core.u_take.u_dry_queue.ram_count) <= RUNS);
      assert (32'(u_dut.u_core.u_take.u_dry_queue.total) <= RUNS);
      assert (run_t'(u_dut.u_core.u_take.u_dry_queue.wr_ptr - u_dut.u_core.u_take.u_dry_queue.rd_ptr) ==
              run_t'(u_dut.u_core.u_take.u_dry_queue.ram_count));
      assert (32'(u_dut.u_core.u_take.u_dry_queue.u_ahead.count) +
              32'(u_dut.u_core.u_take.u_dry_queue.fetch_q) <= 2);
      assert ((u_dut.u_core.u_take.u_dry_queue.u_ahead.wr_ptr ^
               u_dut.u_core.u_take.u_dry_queue.u_ahead.rd_ptr) ==
              1'(u_dut.u_core.u_take.u_dry_queue.u_ahead.count));

      assert (32'(u_dut.u_core.u_move_queue.total) ==
              32'(u_dut.u_core.u_move_queue.ram_count) + 32'(u_dut.u_core.u_move_queue.fetch_q) +
              32'(u_dut.u_core.u_move_queue.u_ahead.count));
      assert (32'(u_dut.u_core.u_move_queue.ram_count) <= RUNS);
      assert (32'(u_dut.u_core.u_move_queue.total) <= RUNS);
      assert (run_t'(u_dut.u_core.u_move_queue.wr_ptr - u_dut.u_core.u_move_queue.rd_ptr) ==
              run_t'(u_dut.u_core.u_move_queue.ram_count));
      assert (32'(u_dut.u_core.u_move_queue.u_ahead.count) + 32'(u_dut.u_core.u_move_queue.fetch_q) <= 2);
      assert (1'(u_dut.u_core.u_move_queue.u_ahead.wr_ptr - u_dut.u_core.u_move_queue.u_ahead.rd_ptr) ==
              1'(u_dut.u_core.u_move_queue.u_ahead.count));

      assert (32'(u_dut.u_core.u_pick_queue.count) <= 16);
      assert (4'(u_dut.u_core.u_pick_queue.wr_ptr - u_dut.u_core.u_pick_queue.rd_ptr) ==
              4'(u_dut.u_core.u_pick_queue.count));
    end
  end

  // A raise in every cycle holds off the replays long enough to fill the move queue of this
  // size, so the proof rules its overflow out. The bound checker asserts it at every size.
  always @(posedge clk) begin
    if (rst_n) begin
      assume (!(u_dut.u_core.move_take && u_dut.u_core.move_full));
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
