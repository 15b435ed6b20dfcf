// Forecast requests and last landed keys

module ibs_staging_raise #(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned KEY_W  = 132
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
    input  logic              move_push,
    input  logic              dry_push,
    input  logic [LEVELS-1:0] push_run,
    input  logic              push_half,
    input  logic              busy,
    output logic              raise_valid,
    output logic [LEVELS-1:0] raise_run,
    output logic [ KEY_W-1:0] raise_key,
    output logic              move_valid,
    output logic              dry_valid,
    output logic              overflow,
    output logic              idle
);

  localparam int unsigned RUNS = 2 ** LEVELS;

  typedef enum logic [1:0] {
    KIND_RAISE = 2'd0,
    KIND_MOVE  = 2'd1,
    KIND_DRY   = 2'd2
  } kind_e;

  typedef struct packed {
    kind_e kind;
    logic [LEVELS-1:0] run;
    logic half;
  } request_t;

  logic queue_rst_n;
  assign queue_rst_n = rst_n && !start && !flush;

  // Keep the last key of the newest chunk written to each key half. A run's next request is
  // keyed by it once the chunk has landed.
  logic read_en;
  logic [LEVELS:0] read_addr;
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

  // Queue requests while the forecast tree sweeps or others wait ahead of them. Moves and dry
  // marks share the queue, so that each one reaches the tree after every raise of its run.
  logic any_push;
  request_t push_req;
  logic bypass;
  logic queue_pop;
  logic queue_empty;
  logic queue_full;
  logic queue_drained;
  request_t queue_head;

  assign any_push = push || move_push || dry_push;

  always_comb begin
    push_req.kind = KIND_RAISE;
    if (move_push) begin
      push_req.kind = KIND_MOVE;
    end else if (dry_push) begin
      push_req.kind = KIND_DRY;
    end
    push_req.run  = push_run;
    push_req.half = push_half;
  end

  ibs_ram_fifo #(
      .WIDTH($bits(request_t)),
      .DEPTH(2 * RUNS)
  ) u_queue (
      .clk    (clk),
      .rst_n  (queue_rst_n),
      .push   (any_push && !bypass),
      .wdata  (push_req),
      .pop    (queue_pop),
      .rdata  (queue_head),
      .full   (queue_full),
      .empty  (queue_empty),
      .drained(queue_drained)
  );

  // Take a request and read its key from flops, because the table's address fans out to every
  // macro of it
  logic take;
  request_t read_next;
  logic sent;
  kind_e read_kind;
  kind_e sent_kind;

  assign read_next = queue_pop ? queue_head : push_req;
  assign queue_pop = !busy && !queue_empty;
  assign bypass = any_push && !busy && queue_drained;
  assign take = queue_pop || bypass;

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
    read_addr <= {read_next.run, read_next.half};
    read_kind <= read_next.kind;
    sent_kind <= read_kind;
    raise_run <= read_addr[LEVELS:1];
  end

  assign raise_valid = sent && sent_kind == KIND_RAISE;
  assign move_valid = sent && sent_kind == KIND_MOVE;
  assign dry_valid = sent && sent_kind == KIND_DRY;
  assign raise_key = read_key;
  assign overflow = any_push && queue_full;
  assign idle = queue_drained && !read_en && !sent;

endmodule
