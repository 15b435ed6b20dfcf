// Run former chunk loads

module ibs_rf_fetch #(
    parameter  int unsigned LEVELS = 12,
    parameter  int unsigned GROUPS = 64,
    parameter  int unsigned TILE_W = 28,
    localparam int unsigned SLOT_W = $clog2(GROUPS),
    localparam int unsigned LANE_W = LEVELS - 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic go,
    input logic stop,

    // Job geometry
    input logic [ibs_pkg::AXI_ADDR_W-1:0] src_addr,
    input logic [                    1:0] esz,
    input logic [                   39:0] first_pos,
    input logic [                   39:0] entries,
    input logic [             TILE_W-1:0] tiles_out,

    // Chunk completions at the read side
    input logic chunk_done,

    // Group slots
    input  logic              slot_free,
    output logic              alloc_valid,
    output logic [SLOT_W-1:0] alloc_slot,
    output logic [       4:0] alloc_count,
    output logic [       2:0] alloc_chunks,

    // Tile that each tree half is loading
    output logic [1:0][TILE_W-1:0] half_tile,

    output logic busy,
    ibs_run_load_if.engine load
);
  import ibs_pkg::*;

  localparam int unsigned HALF_LEAVES = 2 ** LANE_W;

  logic active;
  logic [TILE_W-1:0] tile;
  logic [LANE_W-1:0] lane;
  logic [39:0] left;
  logic [AXI_ADDR_W-1:0] addr;
  logic tile_open;
  logic issue;
  logic group_start;
  logic [2:0] take;
  logic [4:0] group_count;

  // Entries of this chunk and of the group it starts
  assign take = left[39:2] != '0 ? 3'd4 : left[2:0];
  assign group_count = left[39:4] != '0 ? 5'd16 : 5'(left[3:0]);
  assign group_start = lane[1:0] == 2'd0;

  // Tile k + 2 waits until tile k has left the root, and tile k + 1 until tile k has fully
  // arrived. The second rule makes the input totals stop exactly at every tile boundary
  // for the checkpoint.
  logic [SLOT_W+2:0] chunks_out;

  assign tile_open = (tile < 2 || tiles_out + 1'b1 >= tile) && (lane != '0 || chunks_out == '0);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      chunks_out <= '0;
    end else begin
      chunks_out <= chunks_out + (SLOT_W + 3)'(issue) - (SLOT_W + 3)'(chunk_done);
    end
  end

  assign issue = active && !stop && left != '0 && tile_open && (!group_start || slot_free) &&
      (!load.valid || load.ready);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      active <= 1'b0;
      load.valid <= 1'b0;
      tile <= '0;
      lane <= '0;
      left <= '0;
      addr <= '0;
      half_tile <= '0;
    end else begin
      if (load.ready) begin
        load.valid <= 1'b0;
      end

      // Take the geometry at job start
      if (go) begin
        active <= 1'b1;
        left   <= entries;
        addr   <= src_addr + (AXI_ADDR_W'(first_pos) << (3'd4 + 3'(esz)));
      end

      // Load one chunk into its leaf
      if (issue) begin
        load.valid <= 1'b1;
        load.run <= {tile[0], lane};
        load.base <= addr;
        load.length <= RUN_LEN_W'(take);
        if (lane == '0) begin
          half_tile[tile[0]] <= tile;
        end
        addr <= addr + (AXI_ADDR_W'(take) << (3'd4 + 3'(esz)));
        left <= left - 40'(take);
        if (lane == LANE_W'(HALF_LEAVES - 1) || left[39:2] == '0 || left == 40'd4) begin
          tile <= tile + 1'b1;
          lane <= '0;
        end else begin
          lane <= lane + 1'b1;
        end
      end
    end
  end

  // Claim a group slot with the first chunk of each group
  assign alloc_valid = issue && group_start;
  assign alloc_slot = SLOT_W'({tile, lane[LANE_W-1:2]});
  assign alloc_count = group_count;
  assign alloc_chunks = 3'((group_count + 5'd3) >> 2);

  assign load.first = '0;
  assign load.arrived = '0;
  assign busy = load.valid;

endmodule
