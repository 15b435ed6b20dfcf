// Forecast requests and last landed keys

module ibs_staging_raise #(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned KEY_W = 132,
    parameter int unsigned MOVE_LAT = 3,
    parameter int unsigned SETTLE = 4
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              start,
    input  logic              flush,
    input  logic              key_valid,
    input  logic [LEVELS-1:0] key_run,
    input  logic              key_half,
    input  logic [ KEY_W-1:0] key,
    input  logic              push,
    input  logic [LEVELS-1:0] push_run,
    input  logic              push_half,
    input  logic              move_push,
    input  logic [LEVELS-1:0] move_push_run,
    input  logic              move_push_half,
    input  logic              move_again,
    input  logic [LEVELS-1:0] ask_run,
    output logic              quiet,
    input  logic              busy,
    output logic              raise_valid,
    output logic [LEVELS-1:0] raise_run,
    output logic [ KEY_W-1:0] raise_key,
    output logic              move_valid,
    output logic [LEVELS-1:0] move_run,
    output logic              overflow,
    output logic              idle
);

  localparam int unsigned RUNS = 2 ** LEVELS;
  localparam int unsigned AGAIN_DEPTH = 4;
  localparam int unsigned WAIT = MOVE_LAT + 2;
  localparam int unsigned RECENT = SETTLE + 2;

  typedef struct packed {
    logic [LEVELS-1:0] run;
    logic half;
  } request_t;

  logic queue_rst_n;
  assign queue_rst_n = rst_n && !start && !flush;

  // Keep the last key of the newest chunk written to each key half. A run's next request is
  // keyed by it once the chunk has landed.
  logic read_en;
  request_t read_addr;
  logic [KEY_W-1:0] read_key;

  ibs_ram_1r1w #(
      .WIDTH(KEY_W),
      .DEPTH(2 * RUNS)
  ) u_last_key (
      .clk  (clk),
      .we   (key_valid),
      .waddr({key_run, key_half}),
      .wdata(key),
      .re   (read_en),
      .raddr(read_addr),
      .rdata(read_key)
  );

  // Queue raised requests while the forecast tree sweeps or others wait ahead of them
  logic bypass;
  logic queue_pop;
  logic queue_empty;
  logic queue_full;
  logic queue_drained;
  request_t queue_head;

  ibs_ram_fifo #(
      .WIDTH($bits(request_t)),
      .DEPTH(2 * RUNS)
  ) u_queue (
      .clk    (clk),
      .rst_n  (queue_rst_n),
      .push   (push && !bypass),
      .wdata  ({push_run, push_half}),
      .pop    (queue_pop),
      .rdata  (queue_head),
      .full   (queue_full),
      .empty  (queue_empty),
      .drained(queue_drained)
  );

  // Send every move at once, and raise the freed half's request once the move has been decided
  logic [WAIT-1:0] wait_valid;
  request_t [WAIT-1:0] wait_req;

  assign move_valid = move_push;
  assign move_run = move_push_run;

  always_ff @(posedge clk) begin
    if (!queue_rst_n) begin
      wait_valid <= '0;
    end else begin
      wait_valid <= {wait_valid[WAIT-2:0], move_push && move_again};
    end
  end

  always_ff @(posedge clk) begin
    wait_req <= {wait_req[WAIT-2:0], {move_push_run, move_push_half}};
  end

  logic again_pop;
  logic again_empty;
  logic again_full;
  request_t again_head;

  /* verilator lint_off PINCONNECTEMPTY */
  ibs_fifo #(
      .WIDTH($bits(request_t)),
      .DEPTH(AGAIN_DEPTH)
  ) u_again (
      .clk  (clk),
      .rst_n(queue_rst_n),
      .push (wait_valid[WAIT-1]),
      .wdata(wait_req[WAIT-1]),
      .pop  (again_pop),
      .rdata(again_head),
      .full (again_full),
      .empty(again_empty),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Take a request, the moved ones first, and read its key from flops, because the table's
  // address fans out to every macro of it
  logic take;
  logic sent;
  request_t read_next;

  assign read_next = again_pop ? again_head : queue_pop ? queue_head : {push_run, push_half};

  assign again_pop = !busy && !again_empty;
  assign queue_pop = !busy && again_empty && !queue_empty;
  assign bypass = push && !busy && again_empty && queue_drained;
  assign take = again_pop || queue_pop || bypass;

  always_ff @(posedge clk) begin
    if (!queue_rst_n) begin
      read_en <= 1'b0;
      sent <= 1'b0;
    end else begin
      read_en <= take;
      sent <= read_en;
    end
  end

  always_ff @(posedge clk) begin
    read_addr <= read_next;
    raise_run <= read_addr.run;
  end

  assign raise_valid = sent;
  assign raise_key = read_key;

  // A move finds a request only once its raise has reached the waiting bits. A run counts as
  // quiet while no raise of it is queued, taken in the last RECENT cycles or due after a move.
  logic [RECENT-1:0] recent_valid;
  logic [RECENT-1:0][LEVELS-1:0] recent_run;
  logic seen;

  always_ff @(posedge clk) begin
    if (!queue_rst_n) begin
      recent_valid <= '0;
    end else begin
      recent_valid <= {recent_valid[RECENT-2:0], take};
    end
  end

  always_ff @(posedge clk) begin
    recent_run <= {recent_run[RECENT-2:0], read_next.run};
  end

  always_comb begin
    seen = push && push_run == ask_run;
    for (int unsigned i = 0; i < RECENT; i++) begin
      seen = seen || (recent_valid[i] && recent_run[i] == ask_run);
    end
    for (int unsigned i = 0; i < WAIT; i++) begin
      seen = seen || (wait_valid[i] && wait_req[i].run == ask_run);
    end
  end

  assign quiet = !busy && queue_drained && again_empty && !seen;
  assign overflow = (push && queue_full) || (wait_valid[WAIT-1] && again_full);
  assign idle = queue_drained && again_empty && !(|wait_valid) && !read_en && !sent;

endmodule
