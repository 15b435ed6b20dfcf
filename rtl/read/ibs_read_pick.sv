// Lowest free slot picker

module ibs_read_pick #(
    parameter  int unsigned COUNT   = 256,
    localparam int unsigned INDEX_W = $clog2(COUNT)
) (
    input  logic [  COUNT-1:0] busy,
    input  logic               held,
    input  logic [INDEX_W-1:0] held_index,
    output logic               found,
    output logic [INDEX_W-1:0] index
);

  logic [COUNT-1:0] held_mask;
  logic [COUNT-1:0] free;

  // Leave out the slot already held in the register
  always_comb begin
    for (int i = 0; i < COUNT; i++) begin
      held_mask[i] = held && held_index == INDEX_W'(i);
    end
  end

  assign free = ~(busy | held_mask);

  // Find the lowest free slot in a tree of 2:1 selects, one level per index
  // bit. A priority loop describes a chain of COUNT selects and leaves the
  // depth to the mapper.
  for (genvar level = 0; level <= INDEX_W; level++) begin : g_level
    localparam int unsigned NODES = COUNT >> level;

    logic [  NODES-1:0] node_found;
    logic [INDEX_W-1:0] node_index [NODES];

    if (level == 0) begin : g_leaf
      assign node_found = free;
      for (genvar node = 0; node < NODES; node++) begin : g_node
        assign node_index[node] = '0;
      end
    end else begin : g_join
      for (genvar node = 0; node < NODES; node++) begin : g_node
        logic low_found;
        logic high_found;
        logic [INDEX_W-1:0] low_index;
        logic [INDEX_W-1:0] high_index;

        assign low_found = g_level[level-1].node_found[2*node];
        assign high_found = g_level[level-1].node_found[2*node+1];
        assign low_index = g_level[level-1].node_index[2*node];
        assign high_index = g_level[level-1].node_index[2*node+1];
        assign node_found[node] = low_found || high_found;
        assign node_index[node] = low_found ? low_index :
            (high_index | (INDEX_W'(1) << (level - 1)));
      end
    end
  end

  assign found = g_level[INDEX_W].node_found[0];
  assign index = g_level[INDEX_W].node_index[0];

endmodule
