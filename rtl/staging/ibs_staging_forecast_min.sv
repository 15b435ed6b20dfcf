// Forecast tree group-root minimum

module ibs_staging_forecast_min #(
    parameter  int unsigned LEVELS = 12,
    parameter  int unsigned KEY_W  = 132,
    localparam int unsigned GROUPS = 16,
    localparam int unsigned PAIR_W = KEY_W + LEVELS
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          kill,
    input  logic [GROUPS-1:0]             root_valid,
    input  logic [GROUPS-1:0][PAIR_W-1:0] root_pair,
    input  logic [GROUPS-1:0]             held,
    input  logic [GROUPS-1:0]             second_dry,
    output logic                          min_valid,
    output logic [LEVELS-1:0]             min_run,
    output logic                          min_dry
);

  localparam int unsigned HI_W = (PAIR_W + 1) / 2;
  localparam int unsigned LO_W = PAIR_W - HI_W;

  // Every group is compared with every other one, so that a group passed over drops out of
  // the minimum in the next cycle instead of after the whole compare pipeline.
  logic [GROUPS-1:0][GROUPS-1:0] hi_lt;
  logic [GROUPS-1:0][GROUPS-1:0] hi_eq;
  logic [GROUPS-1:0][GROUPS-1:0] lo_lt;
  logic [GROUPS-1:0][GROUPS-1:0] below;
  logic [GROUPS-1:0][LO_W-1:0] first_lo;
  logic [GROUPS-1:0] first_valid;
  logic [GROUPS-1:0][LEVELS-1:0] first_run;
  logic [GROUPS-1:0] second_valid;
  logic [GROUPS-1:0][LEVELS-1:0] second_run;
  logic [GROUPS-1:0] wins;
  logic [LEVELS-1:0] win_run;

  // Compare the upper halves
  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int h = 0; h < GROUPS; h++) begin
        if (g < h) begin
          hi_lt[g][h] <= root_pair[g][PAIR_W-1-:HI_W] < root_pair[h][PAIR_W-1-:HI_W];
          hi_eq[g][h] <= root_pair[g][PAIR_W-1-:HI_W] == root_pair[h][PAIR_W-1-:HI_W];
        end else begin
          hi_lt[g][h] <= 1'b0;
          hi_eq[g][h] <= 1'b0;
        end
      end
      first_lo[g]  <= root_pair[g][LO_W-1:0];
      first_run[g] <= root_pair[g][LEVELS-1:0];
    end
  end

  // Compare the lower halves
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int h = 0; h < GROUPS; h++) begin
        lo_lt[g][h] = g < h && first_lo[g] < first_lo[h];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int h = 0; h < GROUPS; h++) begin
        if (g < h) begin
          below[g][h] <= hi_lt[g][h] || (hi_eq[g][h] && lo_lt[g][h]);
        end else begin
          below[g][h] <= 1'b0;
        end
      end
      second_run[g] <= first_run[g];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      first_valid  <= '0;
      second_valid <= '0;
    end else begin
      first_valid  <= root_valid;
      second_valid <= first_valid;
    end
  end

  // Take the winner among the groups not passed over
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      wins[g] = second_valid[g] && !held[g];
      for (int h = 0; h < GROUPS; h++) begin
        if (h < g) begin
          wins[g] &= !second_valid[h] || held[h] || !below[h][g];
        end else if (h > g) begin
          wins[g] &= !second_valid[h] || held[h] || below[g][h];
        end
      end
    end
  end

  always_comb begin
    win_run = '0;
    for (int g = 0; g < GROUPS; g++) begin
      win_run |= wins[g] ? second_run[g] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      min_valid <= 1'b0;
    end else begin
      min_valid <= |wins;
    end
  end

  // The dry bits of the roots arrive two stages after the roots, in step with the winner
  always_ff @(posedge clk) begin
    min_run <= win_run;
    min_dry <= |(wins & second_dry);
  end

endmodule
