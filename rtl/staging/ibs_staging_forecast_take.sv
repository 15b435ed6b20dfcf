// Forecast tree waiting bits and take stage

module ibs_staging_forecast_take #(
    parameter  int unsigned LEVELS = 12,
    localparam int unsigned RUNS   = 2 ** LEVELS,
    localparam int unsigned COL_W  = LEVELS < 6 ? LEVELS : 6,
    localparam int unsigned COLS   = 2 ** COL_W
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              flush,
    input  logic              raise_valid,
    input  logic [LEVELS-1:0] raise_run,
    input  logic              pick_in_valid,
    input  logic              pick_in_queue,
    input  logic [LEVELS-1:0] pick_in_run,
    input  logic              move_in_valid,
    input  logic              move_in_dry,
    input  logic [LEVELS-1:0] move_in_run,
    input  logic              queue_pop,
    input  logic [LEVELS-1:0] replay_run,
    output logic [  COLS-1:0] replay_row,
    output logic [  RUNS-1:0] waiting,
    output logic [  RUNS-1:0] dry,
    output logic [  RUNS-1:0] queued,
    output logic              w1_pick_valid,
    output logic              w1_pick_queue,
    output logic [LEVELS-1:0] w1_pick_run,
    output logic [LEVELS-1:0] w1_move_run,
    output logic              pick_take,
    output logic              pick_drop,
    output logic              pick_fault,
    output logic              move_take,
    output logic              move_miss,
    output logic              dry_take,
    output logic              queue_push,
    output logic              queue_full,
    output logic              queue_empty,
    output logic [LEVELS-1:0] queue_head,
    output logic              last_pick_clear,
    output logic [LEVELS-1:0] last_pick_run,
    output logic              last_move_clear,
    output logic [LEVELS-1:0] last_move_run,
    output logic              pick_valid,
    output logic [LEVELS-1:0] pick_run,
    output logic              pick_dry
);

  typedef logic [LEVELS-1:0] run_t;
  typedef logic [COLS-1:0] row_t;

  logic kill;
  logic queue_rst_n;

  assign kill = flush;
  assign queue_rst_n = rst_n && !flush;

  function automatic row_t row_of(logic [RUNS-1:0] bits, run_t run);
    return bits[(32'(run)>>COL_W)*COLS+:COLS];
  endfunction

  // Read the waiting, dry and queued rows of the pick and the move
  row_t w1_pick_row;
  row_t w1_pick_dry_row;
  logic w1_move_valid;
  logic w1_move_dry;
  row_t w1_move_row;
  row_t w1_move_queued_row;

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      w1_pick_valid <= 1'b0;
      w1_move_valid <= 1'b0;
    end else begin
      w1_pick_valid <= pick_in_valid;
      w1_move_valid <= move_in_valid;
    end
  end

  always_ff @(posedge clk) begin
    w1_pick_queue      <= pick_in_queue;
    w1_pick_run        <= pick_in_run;
    w1_pick_row        <= row_of(waiting, pick_in_run);
    w1_pick_dry_row    <= row_of(dry, pick_in_run);
    w1_move_dry        <= move_in_dry;
    w1_move_run        <= move_in_run;
    w1_move_row        <= row_of(waiting, move_in_run);
    w1_move_queued_row <= row_of(queued, move_in_run);
  end

  // Read the waiting row of the replay's slot pair
  always_ff @(posedge clk) begin
    replay_row <= row_of(waiting, replay_run);
  end

  // Keep the bit writes of the previous cycle, which the registered rows miss
  logic last_set_valid;
  run_t last_set_run;
  logic last_dry_set;
  logic last_queue_set;
  logic last_queue_clear;
  run_t last_queue_run;

  function automatic logic forward(logic bit_in, run_t run);
    logic value = bit_in;
    if (last_set_valid && last_set_run == run) value = 1'b1;
    if (last_pick_clear && last_pick_run == run) value = 1'b0;
    if (last_move_clear && last_move_run == run) value = 1'b0;
    return value;
  endfunction

  function automatic logic forward_dry(logic bit_in, run_t run);
    logic value = bit_in;
    if (last_dry_set && last_move_run == run) value = 1'b1;
    if (last_pick_clear && last_pick_run == run) value = 1'b0;
    if (last_move_clear && last_move_run == run) value = 1'b0;
    return value;
  endfunction

  function automatic logic forward_queued(logic bit_in, run_t run);
    logic value = bit_in;
    if (last_queue_clear && last_queue_run == run) value = 1'b0;
    if (last_queue_set && last_move_run == run) value = 1'b1;
    return value;
  endfunction

  // Test and clear the waiting bits. A take-off move wins over a pick of its run, a pick over a
  // dry mark, and a queue head is served only while its run is still waiting and dry.
  logic pick_bit;
  logic pick_dry_bit;
  logic move_bit;
  logic queued_bit;
  logic same_run;
  logic queue_refill;

  assign pick_bit = forward(w1_pick_row[w1_pick_run[COL_W-1:0]], w1_pick_run);
  assign pick_dry_bit = forward_dry(w1_pick_dry_row[w1_pick_run[COL_W-1:0]], w1_pick_run);
  assign move_bit = forward(w1_move_row[w1_move_run[COL_W-1:0]], w1_move_run);
  assign queued_bit = forward_queued(w1_move_queued_row[w1_move_run[COL_W-1:0]], w1_move_run);
  assign same_run = w1_move_valid && w1_pick_valid && w1_move_run == w1_pick_run;
  assign move_take = w1_move_valid && !w1_move_dry && move_bit;
  assign move_miss = w1_move_valid && !w1_move_dry && !move_bit;
  assign pick_take = w1_pick_valid && pick_bit && !(same_run && !w1_move_dry) &&
      (!w1_pick_queue || pick_dry_bit);
  assign pick_drop = w1_pick_valid && !pick_take;
  assign pick_fault = w1_pick_valid && !w1_pick_queue && !pick_bit && !(same_run && !w1_move_dry);
  assign dry_take = w1_move_valid && w1_move_dry && move_bit && !(same_run && pick_take);
  assign queue_refill = same_run && w1_pick_queue;
  assign queue_push = dry_take && (!queued_bit || queue_refill);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      waiting <= '0;
      dry <= '0;
      queued <= '0;
    end else begin
      if (raise_valid) begin
        waiting[raise_run] <= 1'b1;
      end
      if (dry_take) begin
        dry[w1_move_run] <= 1'b1;
      end
      if (pick_take) begin
        waiting[w1_pick_run] <= 1'b0;
        dry[w1_pick_run] <= 1'b0;
      end
      if (move_take) begin
        waiting[w1_move_run] <= 1'b0;
        dry[w1_move_run] <= 1'b0;
      end
      if (w1_pick_valid && w1_pick_queue) begin
        queued[w1_pick_run] <= 1'b0;
      end
      if (queue_push) begin
        queued[w1_move_run] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      last_set_valid   <= 1'b0;
      last_pick_clear  <= 1'b0;
      last_move_clear  <= 1'b0;
      last_dry_set     <= 1'b0;
      last_queue_set   <= 1'b0;
      last_queue_clear <= 1'b0;
    end else begin
      last_set_valid   <= raise_valid;
      last_pick_clear  <= pick_take;
      last_move_clear  <= move_take;
      last_dry_set     <= dry_take;
      last_queue_set   <= queue_push;
      last_queue_clear <= w1_pick_valid && w1_pick_queue;
    end
  end

  always_ff @(posedge clk) begin
    last_set_run   <= raise_run;
    last_pick_run  <= w1_pick_run;
    last_move_run  <= w1_move_run;
    last_queue_run <= w1_pick_run;
  end

  // Register the pick
  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      pick_valid <= 1'b0;
    end else begin
      pick_valid <= pick_take;
    end
  end

  always_ff @(posedge clk) begin
    pick_run <= w1_pick_run;
    pick_dry <= pick_dry_bit;
  end

  // Queue dry runs in the order they ran dry, one entry per run, so the queue never overflows
  /* verilator lint_off PINCONNECTEMPTY */
  ibs_ram_fifo #(
      .WIDTH(LEVELS),
      .DEPTH(RUNS)
  ) u_dry_queue (
      .clk    (clk),
      .rst_n  (queue_rst_n),
      .push   (queue_push),
      .wdata  (w1_move_run),
      .pop    (queue_pop),
      .rdata  (queue_head),
      .full   (queue_full),
      .empty  (queue_empty),
      .drained()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
