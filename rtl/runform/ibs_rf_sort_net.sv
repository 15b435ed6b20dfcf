// Run former sorting network

module ibs_rf_sort_net #(
    parameter  int unsigned KEY_W  = 132,
    parameter  int unsigned META_W = 8,
    parameter  int unsigned DATA_W = 17,
    localparam int unsigned WAYS   = 16,
    localparam int unsigned POS_W  = 4,
    localparam int unsigned ELEM_W = 1 + KEY_W + POS_W
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         in_valid,
    input  logic [  WAYS-1:0]            in_pad,
    input  logic [  WAYS-1:0][KEY_W-1:0] in_key,
    input  logic [  WAYS-1:0][DATA_W-1:0] in_data,
    input  logic [META_W-1:0]            in_meta,
    output logic                         out_valid,
    output logic [  WAYS-1:0][KEY_W-1:0] out_key,
    output logic [  WAYS-1:0][POS_W-1:0] out_pos,
    output logic [  WAYS-1:0][DATA_W-1:0] out_data,
    output logic [META_W-1:0]            out_meta,
    output logic                         busy
);

  // Batcher odd-even merge sort of 16 inputs, ten layers
  localparam int unsigned LAYERS = 10;
  localparam int unsigned LATENCY = 2 * LAYERS;
  localparam int unsigned SLOTS = 32;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned SIDE_W = WAYS * DATA_W + META_W;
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

  // Pack pad, key and position so that unsigned order is the sort order
  elem_t [WAYS-1:0] stage_in;

  for (genvar e = 0; e < WAYS; e++) begin : g_pack
    assign stage_in[e] = {in_pad[e], in_key[e], POS_W'(e)};
  end

  // Two register stages per layer: split compare, then combine and swap
  for (genvar l = 0; l < LAYERS; l++) begin : g_layer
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

    if (l == 0) begin : g_first
      assign elem_in  = stage_in;
      assign valid_in = in_valid;
    end else begin : g_next
      assign elem_in  = g_layer[l-1].elem_out;
      assign valid_in = g_layer[l-1].valid_out;
    end

    // Compare the lower way of each pair with its partner in two halves
    always_ff @(posedge clk) begin
      held <= elem_in;
      for (int unsigned e = 0; e < WAYS; e++) begin
        if (e < partner(l, e)) begin
          hi_lt[e] <= elem_in[e][ELEM_W-1:LO_W] < elem_in[partner(l, e)][ELEM_W-1:LO_W];
          hi_eq[e] <= elem_in[e][ELEM_W-1:LO_W] == elem_in[partner(l, e)][ELEM_W-1:LO_W];
          lo_lt[e] <= elem_in[e][LO_W-1:0] < elem_in[partner(l, e)][LO_W-1:0];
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
      if (l != LAYERS - 1 || held_valid) begin
        for (int unsigned e = 0; e < WAYS; e++) begin
          if (partner(l, e) == e) begin
            elem_out[e] <= held[e];
          end else if (e < partner(l, e)) begin
            elem_out[e] <= lower_small[e] ? held[e] : held[partner(l, e)];
          end else begin
            elem_out[e] <= lower_small[partner(l, e)] ? held[e] : held[partner(l, e)];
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

  // Park data and meta in a RAM while the keys pass the network, and pick each element's data
  // by its source position. The network never stalls, so a group's slot is read LATENCY - 1
  // cycles after its write, as the group enters the last layer's swap.
  logic [SLOT_W-1:0] slot;
  logic [WAYS-1:0][DATA_W-1:0] side_data;
  logic [META_W-1:0] side_meta;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot <= '0;
    end else begin
      slot <= slot + 1'b1;
    end
  end

  ibs_ram_1r1w #(
      .WIDTH(SIDE_W),
      .DEPTH(SLOTS)
  ) u_side (
      .clk  (clk),
      .we   (in_valid),
      .waddr(slot),
      .wdata({in_meta, in_data}),
      .re   (g_layer[LAYERS-1].held_valid),
      .raddr(slot - SLOT_W'(LATENCY - 1)),
      .rdata({side_meta, side_data})
  );

  // Unpack
  logic [LAYERS-1:0] layer_busy;

  for (genvar l = 0; l < LAYERS; l++) begin : g_busy
    assign layer_busy[l] = g_layer[l].held_valid || g_layer[l].valid_out;
  end

  assign out_valid = g_layer[LAYERS-1].valid_out;
  assign out_meta  = side_meta;
  assign busy      = |layer_busy;

  for (genvar e = 0; e < WAYS; e++) begin : g_unpack
    assign out_key[e] = g_layer[LAYERS-1].elem_out[e][ELEM_W-2:POS_W];
    assign out_pos[e] = g_layer[LAYERS-1].elem_out[e][POS_W-1:0];
    assign out_data[e] = side_data[out_pos[e]];
  end

endmodule
