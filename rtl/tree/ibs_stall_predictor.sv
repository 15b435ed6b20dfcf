// Boundary stall predictor

module ibs_stall_predictor #(
    parameter int unsigned CH_W = 7,
    parameter int unsigned WINDOW = 8,
    parameter int unsigned COVER = 2,
    parameter int unsigned DEPTH = 8,
    parameter int unsigned CREDITS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Requests from the deep side
    input  logic            in_valid,
    input  logic [CH_W-1:0] in_chan,
    output logic            in_take,

    // Requests into the shallow side
    output logic            out_valid,
    output logic [CH_W-1:0] out_chan,
    input  logic            out_take,

    output logic hold
);

  localparam int unsigned CRED_W = $clog2(CREDITS + 1);
  localparam int unsigned HIT_W = $clog2(WINDOW + 1);

  typedef struct packed {
    logic valid;
    logic [CH_W-1:0] chan;
  } slot_t;

  slot_t window[WINDOW];
  logic [CRED_W-1:0] credits;
  logic [HIT_W-1:0] hits;
  logic q_empty;
  logic q_full;
  logic [CH_W-1:0] q_head;
  logic [$clog2(DEPTH+1)-1:0] q_count;
  logic cand_valid;
  logic [CH_W-1:0] cand_chan;
  logic release_now;

  assign cand_valid = !q_empty || in_valid;
  assign cand_chan  = q_empty ? in_chan : q_head;

  // Count releases to the same channel inside the window
  always_comb begin
    hits = '0;
    for (int unsigned x = 0; x < WINDOW; x++) begin
      hits = hits + HIT_W'(window[x].valid && window[x].chan == cand_chan);
    end
  end

  assign release_now = cand_valid && credits != '0 && hits < HIT_W'(COVER);
  assign hold = cand_valid && credits != '0 && !release_now;

  assign out_valid = release_now;
  assign out_chan = cand_chan;
  assign in_take = release_now;

  // Hold requests in arrival order
  ibs_fifo #(
      .WIDTH(CH_W),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk  (clk),
      .rst_n(rst_n && !clear),
      .push (in_valid && !(q_empty && release_now)),
      .wdata(in_chan),
      .pop  (!q_empty && release_now),
      .rdata(q_head),
      .full (q_full),
      .empty(q_empty),
      .count(q_count)
  );

  // Slide the window and track credits of the cell below
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int unsigned x = 0; x < WINDOW; x++) begin
        window[x] <= '0;
      end
      credits <= CRED_W'(CREDITS);
    end else begin
      window[0] <= '{valid: release_now, chan: cand_chan};
      for (int unsigned x = 1; x < WINDOW; x++) begin
        window[x] <= window[x-1];
      end
      credits <= credits - CRED_W'(release_now) + CRED_W'(out_take);
    end
  end

  logic unused;
  assign unused = q_full ^ ^q_count;

endmodule
