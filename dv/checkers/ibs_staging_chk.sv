// Staging checker

module ibs_staging_chk #(
    parameter int unsigned LEVELS  = 12,
    parameter int unsigned LINES   = 32768,
    parameter int unsigned E_LINES = 9824,
    parameter int unsigned PICK_LAT = 3,
    localparam int unsigned COUNT_W  = $clog2(LINES) + 2
) (
    input logic              clk,
    input logic              rst_n,
    input logic              start,
    input logic              flush,
    input logic              runform,
    input logic [       1:0] esz,
    input logic              beat_valid,
    input logic              beat_ready,
    input logic              beat_line_valid,
    input logic              bank_ready,
    input logic              beat_seed,
    input logic              seed_ready,
    input logic              seed_valid,
    input logic              chunk_valid,
    input logic [       2:0] chunk_count,
    input logic              chunk_last,
    input logic              avail_valid,
    input logic              pay_req_valid,
    input logic              pay_req_free,
    input logic [ibs_pkg::PTAG_LINE_W-1:0] pay_req_line,
    input logic              pay_rsp_valid,
    input logic              alloc_take,
    input logic [       2:0] alloc_take_count,
    input logic [3:0][ibs_pkg::PTAG_LINE_W-1:0] alloc_line,
    input logic [       5:0] alloc_count,
    input logic [ COUNT_W-1:0] admit_count,
    input logic              admit_overflow,
    input logic [ COUNT_W-1:0] live,
    input logic              pick_enable,
    input logic              pick_room,
    input logic              pick_valid,
    input logic [LEVELS-1:0] pick_run,
    input logic              pick_dry,
    input logic              dry_event,
    input logic [       2:0] dry_held,
    input logic [       2:0] credits,
    input logic              raise_valid,
    input logic [LEVELS-1:0] raise_run,
    input logic              raise_busy,
    input logic              move_take,
    input logic [LEVELS-1:0] move_take_run,
    input logic              raise_overflow,
    input logic              pool_at_limit,
    input logic              sweeping,
    input logic              stg_idle,
    input logic              key_rd_en,
    input logic [LEVELS-2:0] key_rd_chan,
    input logic [LEVELS-2:0] key_rd_next_chan
);
  import ibs_pkg::*;

  // Beats stall only on a full bank queue or a seed the checker cannot take
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && !beat_ready |->
      (beat_line_valid && !bank_ready) || (beat_seed && !seed_ready));

  // A seed leaves a fixed time after its beat, and only then
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      beat_valid && beat_ready && beat_seed |-> ##KEYNORM_LAT seed_valid);
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      !(beat_valid && beat_ready && beat_seed) |-> ##KEYNORM_LAT !seed_valid);

  // Chunk events
  assert property (@(posedge clk) disable iff (!rst_n) chunk_valid |-> chunk_count <= 3'd4);
  assert property (@(posedge clk) disable iff (!rst_n) chunk_valid && chunk_count == 3'd0 |->
      chunk_last);

  // Keys become visible a fixed time after the chunk event
  assert property (@(posedge clk) disable iff (!rst_n || flush) chunk_valid && !runform |->
      ##(KEYNORM_LAT + 2) avail_valid);

  // Payload read latency
  assert property (@(posedge clk) disable iff (!rst_n) pay_req_valid |->
      ##PAYLOAD_RD_LAT pay_rsp_valid);
  assert property (@(posedge clk) disable iff (!rst_n) !pay_req_valid |->
      ##PAYLOAD_RD_LAT !pay_rsp_valid);

  // The request queues never overflow
  assert property (@(posedge clk) disable iff (!rst_n) !admit_overflow);
  assert property (@(posedge clk) disable iff (!rst_n) !raise_overflow);

  // A pick follows an enabled cycle by the forecast tree's latency, and staging never holds more
  // credits than the pick-ahead
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> $past(pick_enable, PICK_LAT));

  // A pick without room is a dry run's, and a dry run's pick finds it holding no chunk
  assert property (@(posedge clk) disable iff (!rst_n || flush || start)
      pick_valid && !$past(pick_room, PICK_LAT) |-> pick_dry);
  assert property (@(posedge clk) disable iff (!rst_n || flush || start)
      dry_event |-> dry_held == 3'd0);
  assert property (@(posedge clk) disable iff (!rst_n) credits <= 3'd4);
  assert property (@(posedge clk) disable iff (!rst_n) raise_valid |-> !raise_busy);

  // A run is raised only while not waiting, and picked or taken off only once per raise
  logic [2**LEVELS-1:0] waiting;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      waiting <= '0;
    end else begin
      automatic logic [2**LEVELS-1:0] next = waiting;
      if (pick_valid) begin
        assert (next[pick_run])
        else $error("run %0d picked without a waiting request", pick_run);
        next[pick_run] = 1'b0;
      end
      if (move_take) begin
        assert (next[move_take_run])
        else $error("run %0d taken off without a waiting request", move_take_run);
        next[move_take_run] = 1'b0;
      end
      if (raise_valid) begin
        assert (!next[raise_run])
        else $error("run %0d raised while waiting", raise_run);
        next[raise_run] = 1'b1;
      end
      waiting <= next;
    end
  end

  // The channel sent a cycle ahead is the one read, because the banks address themselves from it
  logic [LEVELS-2:0] key_next_q;

  always_ff @(posedge clk) begin
    key_next_q <= key_rd_next_chan;
  end

  assert property (@(posedge clk) disable iff (!rst_n) key_rd_en |-> key_next_q == key_rd_chan);

  // Not idle during the clearing sweep
  assert property (@(posedge clk) disable iff (!rst_n) sweeping |-> !stg_idle);

  // Lines are taken only from the supply
  assert property (@(posedge clk) disable iff (!rst_n) alloc_take |->
      alloc_take_count != '0 && 6'(alloc_take_count) <= alloc_count);

  // Take the job's mode at its start, because the next job's configuration can arrive before
  // that start while lines of a stopped run-formation job are still counted
  logic runform_job;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      runform_job <= 1'b0;
    end else if (start) begin
      runform_job <= runform;
    end
  end

  // A stays within the pool, and the leaf-to-return region within E
  assert property (@(posedge clk) disable iff (!rst_n || runform_job) admit_count <= COUNT_W'(LINES));
  assert property (@(posedge clk) disable iff (!rst_n) live <= COUNT_W'(E_LINES));

  // Own record of the lines in use: never handed out twice, never returned unless in use
  logic [LINES-1:0] in_use;
  int unsigned used_lines;
  int unsigned held_runs;
  int unsigned max_live;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      in_use <= '0;
      used_lines <= 0;
      max_live <= 0;
    end else begin
      automatic logic [LINES-1:0] next = in_use;
      automatic int unsigned count = used_lines;
      if (pay_req_valid && pay_req_free) begin
        assert (next[pay_req_line[$clog2(LINES)-1:0]])
        else $error("line %0d returned while free", pay_req_line);
        next[pay_req_line[$clog2(LINES)-1:0]] = 1'b0;
        count--;
      end
      if (alloc_take) begin
        for (int k = 0; k < 4; k++) begin
          if (k < int'(alloc_take_count)) begin
            assert (!next[alloc_line[k][$clog2(LINES)-1:0]])
            else $error("line %0d handed out twice", alloc_line[k]);
            next[alloc_line[k][$clog2(LINES)-1:0]] = 1'b1;
            count++;
          end
        end
      end
      in_use <= next;
      used_lines <= count;
      if (int'(live) > int'(max_live)) max_live <= int'(live);
    end
  end

  // Lines in use never exceed A
  assert property (@(posedge clk) disable iff (!rst_n || runform_job || start)
      used_lines <= int'(admit_count));

  // Count cycles at the admission limit, picks and dry picks
  longint unsigned limit_cycles = 0;
  longint unsigned picks = 0;
  longint unsigned dry_picks = 0;
  longint unsigned moved = 0;

  // Count from the first reset on. The unit copy of rst_n is a register, so
  // at the first edges of a simulation it and the unit state are random.
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    if (rst_n && reset_seen) begin
      limit_cycles += longint'(pool_at_limit);
      picks += longint'(pick_valid);
      dry_picks += longint'(pick_valid && pick_dry);
      moved += longint'(move_take);
    end
  end

  final begin
    $display("staging: pool at its admission limit in %0d cycles, %0d picks, %0d dry picks, %0d taken off",
             limit_cycles, picks, dry_picks, moved);
    if (max_live > 0) $display("staging: most entries between leaf pop and payload read %0d (E = %0d)", max_live, E_LINES);
  end

  logic unused;
  assign unused = ^{esz, held_runs};

endmodule

bind ibs_staging ibs_staging_chk #(
    .LEVELS (LEVELS),
    .LINES  (LINES),
    .E_LINES(E_LINES),
    .PICK_LAT(PICK_LAT)
) u_staging_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .start           (job.start),
    .flush           (job.flush),
    .runform         (runform),
    .esz             (job.cfg.esz),
    .beat_valid      (beat.valid),
    .beat_ready      (beat.ready),
    .beat_line_valid (beat.line_valid),
    .bank_ready      (pay_wr_ready),
    .beat_seed       (beat.seed),
    .seed_ready      (seed.ready),
    .seed_valid      (seed.valid),
    .chunk_valid     (chunk.valid),
    .chunk_count     (chunk.count),
    .chunk_last      (chunk.last),
    .avail_valid     (keys.avail_valid),
    .pay_req_valid   (pay.req_valid),
    .pay_req_free    (pay.req_free),
    .pay_req_line    (pay.req_line),
    .pay_rsp_valid   (pay.rsp_valid),
    .alloc_take      (alloc.take),
    .alloc_take_count(alloc.take_count),
    .alloc_line      (alloc.line),
    .alloc_count     (alloc.count),
    .admit_count     (admit_count),
    .admit_overflow  (admit_overflow),
    .live            (live),
    .pick_enable     (pick_enable),
    .pick_room       (pick_room),
    .pick_valid      (pick.valid),
    .pick_run        (pick.run),
    .pick_dry        (pick_dry),
    .dry_event       (u_admit.e2_valid && u_admit.picked && u_admit.e2_dry),
    .dry_held        (u_admit.held_before),
    .credits         (u_admit.credits),
    .raise_valid     (fcst_raise_valid),
    .raise_run       (fcst_raise_run),
    .raise_busy      (fcst_busy),
    .move_take       (u_forecast.u_core.move_take),
    .move_take_run   (u_forecast.u_core.w1_move_run),
    .raise_overflow  (raise_overflow),
    .pool_at_limit   (pool_at_limit),
    .sweeping        (sweeping),
    .stg_idle        (job.stg_idle),
    .key_rd_en       (keys.rd_en),
    .key_rd_chan     (keys.rd_chan),
    .key_rd_next_chan(keys.rd_next_chan)
);
