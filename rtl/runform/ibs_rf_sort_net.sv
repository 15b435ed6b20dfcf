// Run former sorting network

module ibs_rf_sort_net #(
    parameter  int unsigned KEY_W  = 132,
    parameter  int unsigned META_W = 8,
    parameter  int unsigned DATA_W = 17,
    localparam int unsigned WAYS   = 16,
    localparam int unsigned POS_W  = 4,
    localparam int unsigned ELEM_W = 1 + KEY_W + POS_W
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    input  logic [  WAYS-1:0]             in_pad,
    input  logic [  WAYS-1:0][ KEY_W-1:0] in_key,
    input  logic [  WAYS-1:0][DATA_W-1:0] in_data,
    input  logic [META_W-1:0]             in_meta,
    output logic                          out_valid,
    output logic [  WAYS-1:0][ KEY_W-1:0] out_key,
    output logic [  WAYS-1:0][ POS_W-1:0] out_pos,
    output logic [  WAYS-1:0][DATA_W-1:0] out_data,
    output logic [META_W-1:0]             out_meta,
    output logic                          busy
);

  // Batcher odd-even merge sort of 16 inputs, ten layers
  localparam int unsigned LAYERS = 10;
  localparam int unsigned LATENCY = 2 * LAYERS;
  localparam int unsigned SLOTS = 32;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned SIDE_W = WAYS * DATA_W + META_W;

  // Split the layers into four layout units of similar size. The layers hold 8, 8, 4, 8, 4, 6,
  // 8, 4, 6 and 7 compare-exchanges.
  localparam int unsigned PARTS = 4;
  localparam int unsigned PART_FIRST[PARTS] = '{0, 2, 5, 7};
  localparam int unsigned PART_COUNT[PARTS] = '{2, 3, 2, 3};

  typedef logic [ELEM_W-1:0] elem_t;

  // Pack pad, key and position so that unsigned order is the sort order
  elem_t [WAYS-1:0] stage_in;

  for (genvar e = 0; e < WAYS; e++) begin : g_pack
    assign stage_in[e] = {in_pad[e], in_key[e], POS_W'(e)};
  end

  // Chain the layer groups
  elem_t [PARTS:0][WAYS-1:0] part_elem;
  logic [PARTS:0] part_valid;
  // Only the last group's held stage times the side RAM read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PARTS-1:0] part_held_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PARTS-1:0] part_busy;

  assign part_elem[0]  = stage_in;
  assign part_valid[0] = in_valid;

  for (genvar part = 0; part < PARTS; part++) begin : g_part
    ibs_rf_sort_layers #(
        .KEY_W(KEY_W),
        .FIRST(PART_FIRST[part]),
        .COUNT(PART_COUNT[part])
    ) u_layers (
        .clk            (clk),
        .rst_n          (rst_n),
        .in_valid       (part_valid[part]),
        .in_elem        (part_elem[part]),
        .last_held_valid(part_held_valid[part]),
        .out_valid      (part_valid[part+1]),
        .out_elem       (part_elem[part+1]),
        .busy           (part_busy[part])
    );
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
      .re   (part_held_valid[PARTS-1]),
      .raddr(slot - SLOT_W'(LATENCY - 1)),
      .rdata({side_meta, side_data})
  );

  // Unpack
  assign out_valid = part_valid[PARTS];
  assign out_meta  = side_meta;
  assign busy      = |part_busy;

  for (genvar e = 0; e < WAYS; e++) begin : g_unpack
    assign out_key[e]  = part_elem[PARTS][e][ELEM_W-2:POS_W];
    assign out_pos[e]  = part_elem[PARTS][e][POS_W-1:0];
    assign out_data[e] = side_data[out_pos[e]];
  end

endmodule
