// Run former sorting network layers

module ibs_rf_sort_layers #(
    parameter  int unsigned KEY_W  = 132,
    parameter  int unsigned FIRST  = 0,
    parameter  int unsigned COUNT  = 10,
    localparam int unsigned WAYS   = 16,
    localparam int unsigned POS_W  = 4,
    localparam int unsigned ELEM_W = 1 + KEY_W + POS_W
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    input  logic [WAYS-1:0][ELEM_W-1:0] in_elem,
    output logic                        last_held_valid,
    output logic                        out_valid,
    output logic [WAYS-1:0][ELEM_W-1:0] out_elem,
    output logic                        busy
);

  // Batcher odd-even merge sort of 16 inputs, ten layers
  localparam int unsigned LAYERS = 10;
  localparam int unsigned HI_W = (ELEM_W + 1) / 2;
  localparam int unsigned LO_W = ELEM_W - HI_W;

  typedef logic [ELEM_W-1:0] elem_t;

  // Partner of way e in a layer, or e itself when the way only passes through
  function automatic int unsigned partner(int unsigned layer, int unsigned e);
    int unsigned index = 0;
    for (int unsigned p = 1; p < WAYS; p = 2 * p) begin
      for (int unsigned k = p; k > 0; k = k / 2) begin
        if (index == layer) begin
          for (int unsigned j = k % p; j + k < WAYS; j = j + 2 * k) begin
            for (int unsigned i = 0; i < k; i++) begin
              if (i + j + k < WAYS && (i + j) / (2 * p) == (i + j + k) / (2 * p)) begin
                if (e == i + j) return i + j + k;
                if (e == i + j + k) return i + j;
              end
            end
          end
        end
        index++;
      end
    end
    return e;
  endfunction

  // Two register stages per layer: split compare, then combine and swap
  for (genvar n = 0; n < COUNT; n++) begin : g_layer
    localparam int unsigned LAYER = FIRST + n;

    elem_t [WAYS-1:0] elem_in;
    logic valid_in;
    elem_t [WAYS-1:0] held;
    logic [WAYS-1:0] hi_lt;
    logic [WAYS-1:0] hi_eq;
    logic [WAYS-1:0] lo_lt;
    logic [WAYS-1:0] lower_small;
    logic held_valid;
    elem_t [WAYS-1:0] elem_out;
    logic valid_out;

    if (n == 0) begin : g_first
      assign elem_in  = in_elem;
      assign valid_in = in_valid;
    end else begin : g_next
      assign elem_in  = g_layer[n-1].elem_out;
      assign valid_in = g_layer[n-1].valid_out;
    end

    // Compare the lower way of each pair with its partner in two halves
    always_ff @(posedge clk) begin
      held <= elem_in;
      for (int unsigned e = 0; e < WAYS; e++) begin
        if (e < partner(LAYER, e)) begin
          hi_lt[e] <= elem_in[e][ELEM_W-1:LO_W] < elem_in[partner(LAYER, e)][ELEM_W-1:LO_W];
          hi_eq[e] <= elem_in[e][ELEM_W-1:LO_W] == elem_in[partner(LAYER, e)][ELEM_W-1:LO_W];
          lo_lt[e] <= elem_in[e][LO_W-1:0] < elem_in[partner(LAYER, e)][LO_W-1:0];
        end else begin
          hi_lt[e] <= 1'b0;
          hi_eq[e] <= 1'b0;
          lo_lt[e] <= 1'b0;
        end
      end
    end

    // Lower way keeps the smaller element, and positions make every element distinct
    always_comb begin
      for (int unsigned e = 0; e < WAYS; e++) begin
        lower_small[e] = hi_lt[e] || (hi_eq[e] && lo_lt[e]);
      end
    end

    // Swap. The last layer keeps its group until the next one arrives, because the placement
    // reads the group from these registers while it writes the four leaves.
    always_ff @(posedge clk) begin
      if (LAYER != LAYERS - 1 || held_valid) begin
        for (int unsigned e = 0; e < WAYS; e++) begin
          if (partner(LAYER, e) == e) begin
            elem_out[e] <= held[e];
          end else if (e < partner(LAYER, e)) begin
            elem_out[e] <= lower_small[e] ? held[e] : held[partner(LAYER, e)];
          end else begin
            elem_out[e] <= lower_small[partner(LAYER, e)] ? held[e] : held[partner(LAYER, e)];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held_valid <= 1'b0;
        valid_out  <= 1'b0;
      end else begin
        held_valid <= valid_in;
        valid_out  <= held_valid;
      end
    end
  end

  // Collect the last layer and the busy flags
  logic [COUNT-1:0] layer_busy;

  for (genvar n = 0; n < COUNT; n++) begin : g_busy
    assign layer_busy[n] = g_layer[n].held_valid || g_layer[n].valid_out;
  end

  assign last_held_valid = g_layer[COUNT-1].held_valid;
  assign out_valid       = g_layer[COUNT-1].valid_out;
  assign out_elem        = g_layer[COUNT-1].elem_out;
  assign busy            = |layer_busy;

endmodule
