// Forecast group-root winner

module ibs_staging_forecast_win #(
    parameter  int unsigned LEVELS = 12,
    localparam int unsigned GROUPS = 16
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          kill,
    input  logic [GROUPS-1:0]             root_valid,
    input  logic [GROUPS-1:0][LEVELS-1:0] root_run,
    input  logic [GROUPS-1:0][GROUPS-1:0] below,
    input  logic [GROUPS-1:0]             held,
    input  logic [GROUPS-1:0]             second_dry,
    output logic                          min_valid,
    output logic [LEVELS-1:0]             min_run,
    output logic                          min_dry
);

  logic [GROUPS-1:0] first_valid;
  logic [GROUPS-1:0][LEVELS-1:0] first_run;
  logic [GROUPS-1:0] second_valid;
  logic [GROUPS-1:0][LEVELS-1:0] second_run;
  logic [GROUPS-1:0] wins;
  logic [LEVELS-1:0] win_run;

  // Carry the roots beside the two compare stages
  always_ff @(posedge clk) begin
    first_run  <= root_run;
    second_run <= first_run;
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

  // Take the winner among the groups not passed over. Every group is compared with every other
  // one, so that a group passed over drops out of the minimum in the next cycle instead of
  // after the whole compare pipeline.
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
