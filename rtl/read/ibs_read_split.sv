// Two-stage table read

module ibs_read_split #(
    parameter  int unsigned WIDTH   = 1,
    parameter  int unsigned COUNT   = 256,
    localparam int unsigned INDEX_W = $clog2(COUNT),
    localparam int unsigned LOW_W   = INDEX_W < 6 ? INDEX_W : 6,
    localparam int unsigned ROWS    = 1 << LOW_W,
    localparam int unsigned GROUPS  = COUNT / ROWS
) (
    input  logic                          clk,
    input  logic [  COUNT-1:0][WIDTH-1:0] entries,
    input  logic [INDEX_W-1:0]            index,
    output logic [  WIDTH-1:0]            value
);

  logic [GROUPS-1:0][WIDTH-1:0] part;

  // Read each group of 64 entries at the low index bits
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    logic [ROWS-1:0][WIDTH-1:0] rows;

    assign rows = entries[group*ROWS+:ROWS];

    always_ff @(posedge clk) begin
      part[group] <= rows[index[LOW_W-1:0]];
    end
  end

  // Pick the group in the next cycle
  if (GROUPS == 1) begin : g_single
    assign value = part[0];
  end else begin : g_select
    logic [INDEX_W-LOW_W-1:0] group_q;

    always_ff @(posedge clk) begin
      group_q <= index[INDEX_W-1:LOW_W];
    end

    assign value = part[group_q];
  end

endmodule
