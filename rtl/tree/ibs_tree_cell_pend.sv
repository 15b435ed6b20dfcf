// Tree cell pending pops

module ibs_tree_cell_pend #(
    parameter int unsigned CH_W = 4,
    parameter int unsigned SRC_LAT = 1,
    localparam int unsigned PEND = SRC_LAT + 1,
    localparam int unsigned PEND_W = $clog2(PEND + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Channel entering the decision stage, and the decision of this cycle
    input logic [CH_W-1:0] c1_chan,
    input logic            c2_valid,
    input logic [CH_W-1:0] c2_chan,
    input logic            pop_a,
    input logic            pop_b,

    // Pops on the decided channel that its read did not see
    output logic [PEND_W-1:0] pend_a,
    output logic [PEND_W-1:0] pend_b
);

  typedef struct packed {
    logic [CH_W-1:0] chan;
    logic pop_a;
    logic pop_b;
  } hist_t;

  hist_t hist[PEND];
  logic [PEND-1:0] c1_same;
  logic [PEND-1:0] c2_same;

  // Match the channel against decisions still unseen by the read
  always_comb begin
    c1_same[0] = c2_valid && c2_chan == c1_chan;
    for (int unsigned x = 1; x < PEND; x++) begin
      c1_same[x] = (hist[x-1].pop_a || hist[x-1].pop_b) && hist[x-1].chan == c1_chan;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      c2_same <= '0;
    end else begin
      c2_same <= c1_same;
    end
  end

  // Count pops still in flight on this channel
  always_comb begin
    pend_a = '0;
    pend_b = '0;
    for (int unsigned x = 0; x < PEND; x++) begin
      pend_a = pend_a + PEND_W'(c2_same[x] && hist[x].pop_a);
      pend_b = pend_b + PEND_W'(c2_same[x] && hist[x].pop_b);
    end
  end

  // Keep the decision history
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int unsigned x = 0; x < PEND; x++) begin
        hist[x] <= '0;
      end
    end else begin
      hist[0] <= '{chan: c2_chan, pop_a: pop_a, pop_b: pop_b};
      for (int unsigned x = 1; x < PEND; x++) begin
        hist[x] <= hist[x-1];
      end
    end
  end

endmodule
