// Run former leaf placement

module ibs_rf_place #(
    parameter  int unsigned LEVELS = 12,
    parameter  int unsigned KEY_W  = 132,
    localparam int unsigned WAYS   = 16,
    localparam int unsigned LANE_W = LEVELS - 1,
    localparam int unsigned GRP_W  = LEVELS - 3,
    localparam int unsigned LOC_W  = ibs_pkg::PTAG_LINE_W + ibs_pkg::PTAG_POS_W
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic stop,

    // Leaves that no tile reaches, per tree half
    input  logic                 sweep_go,
    input  logic [1:0][LANE_W:0] used_lanes,
    output logic                 sweeping,

    // Leaves reached by a short tile two tiles on
    input logic [LANE_W:0] short_lanes,

    // Sorted group
    input logic                        in_valid,
    input logic [ WAYS-1:0][KEY_W-1:0] in_key,
    input logic [ WAYS-1:0][LOC_W-1:0] in_loc,
    input logic [      1:0]            in_tile,
    input logic [GRP_W-1:0]            in_group,
    input logic [      4:0]            in_count,
    input logic                        in_last_all,
    input logic                        in_next_short,

    output logic busy,

    ibs_rf_if.rf rf
);
  import ibs_pkg::*;

  // Mark the sorted entry that reads each line last. A line's entries never leave the group, and
  // the tree keeps the group's sorted order among them.
  logic [WAYS-1:0] in_last;

  always_comb begin
    for (int unsigned i = 0; i < WAYS; i++) begin
      in_last[i] = 1'b1;
      for (int unsigned j = i + 1; j < WAYS; j++) begin
        if (5'(j) < in_count && in_loc[j][LOC_W-1:PTAG_POS_W] == in_loc[i][LOC_W-1:PTAG_POS_W]) begin
          in_last[i] = 1'b0;
        end
      end
    end
  end

  // The network holds the group at its output until the next one, so it is read in place
  logic placing;
  logic [1:0] step;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      placing <= 1'b0;
      step <= '0;
    end else if (in_valid) begin
      placing <= 1'b1;
      step <= '0;
    end else if (placing) begin
      step <= step + 1'b1;
      placing <= step != 2'd3;
    end
  end

  // Keys of the leaf in this step
  logic [4:0] above;
  logic [2:0] leaf_count;
  logic [LANE_W-1:0] lane;

  assign above = in_count - {1'b0, step, 2'b00};
  assign leaf_count = in_count <= {1'b0, step, 2'b00} ? 3'd0 : above[4:2] != '0 ? 3'd4 : above[2:0];
  assign lane = {in_group, step};

  // Write the leaf, then announce it one cycle later
  logic wr_last;
  logic [2:0] wr_count;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rf.wr_valid <= 1'b0;
    end else begin
      rf.wr_valid <= placing && leaf_count != '0;
    end
  end

  always_ff @(posedge clk) begin
    rf.wr_run  <= {in_tile[0], lane};
    rf.wr_half <= in_tile[1];
    for (int unsigned i = 0; i < 4; i++) begin
      rf.wr_key[i] <= in_key[4*step+i];
      rf.wr_tag[i] <= {in_last[4*step+i], in_loc[4*step+i]};
    end
    wr_count <= leaf_count;
    wr_last  <= in_last_all || (in_next_short && {1'b0, lane} >= short_lanes);
  end

  // Sweep the leaves that no tile reaches, until the job stops
  logic sweep_half;
  logic [LANE_W:0] sweep_lane;
  logic sweep_emit;

  assign sweep_emit = sweeping && !sweep_lane[LANE_W];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      sweeping   <= 1'b0;
      sweep_half <= 1'b0;
      sweep_lane <= '0;
    end else if (stop) begin
      sweeping <= 1'b0;
    end else if (sweep_go) begin
      sweeping   <= 1'b1;
      sweep_half <= 1'b0;
      sweep_lane <= used_lanes[0];
    end else if (sweeping) begin
      if (!sweep_lane[LANE_W]) begin
        sweep_lane <= sweep_lane + 1'b1;
      end else if (!sweep_half) begin
        sweep_half <= 1'b1;
        sweep_lane <= used_lanes[1];
      end else begin
        sweeping <= 1'b0;
      end
    end
  end

  // Announce placed leaves and empty finished leaves
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rf.avail_valid <= 1'b0;
    end else begin
      rf.avail_valid <= rf.wr_valid || sweep_emit;
    end
  end

  always_ff @(posedge clk) begin
    if (rf.wr_valid) begin
      rf.avail_run   <= rf.wr_run;
      rf.avail_first <= {rf.wr_half, 2'b00};
      rf.avail_count <= wr_count;
      rf.avail_last  <= wr_last;
      rf.avail_eot   <= 1'b1;
    end else begin
      rf.avail_run   <= {sweep_half, sweep_lane[LANE_W-1:0]};
      rf.avail_first <= '0;
      rf.avail_count <= '0;
      rf.avail_last  <= 1'b1;
      rf.avail_eot   <= 1'b0;
    end
  end

  assign busy = placing || rf.wr_valid || rf.avail_valid || sweeping;

endmodule
