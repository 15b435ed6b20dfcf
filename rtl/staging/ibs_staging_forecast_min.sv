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

  // Rows of the compare matrix in the first part. The rows hold 15 down to 0 pairs, so the
  // first four rows (54 pairs) and the other twelve (66 pairs) are about the same size.
  localparam int unsigned SPLIT = 4;

  logic [SPLIT-1:0][GROUPS-1:0] below_low;
  logic [GROUPS-SPLIT-1:0][GROUPS-1:0] below_high;
  logic [GROUPS-1:0][LEVELS-1:0] root_run;

  // Compare every pair of group roots
  ibs_staging_forecast_cmp #(
      .LEVELS(LEVELS),
      .KEY_W (KEY_W),
      .FIRST (0),
      .COUNT (SPLIT)
  ) u_cmp_low (
      .clk      (clk),
      .root_pair(root_pair),
      .below    (below_low)
  );

  ibs_staging_forecast_cmp #(
      .LEVELS(LEVELS),
      .KEY_W (KEY_W),
      .FIRST (SPLIT),
      .COUNT (GROUPS - SPLIT)
  ) u_cmp_high (
      .clk      (clk),
      .root_pair(root_pair),
      .below    (below_high)
  );

  for (genvar g = 0; g < GROUPS; g++) begin : g_run
    assign root_run[g] = root_pair[g][LEVELS-1:0];
  end

  // Pick the winner
  ibs_staging_forecast_win #(
      .LEVELS(LEVELS)
  ) u_win (
      .clk       (clk),
      .rst_n     (rst_n),
      .kill      (kill),
      .root_valid(root_valid),
      .root_run  (root_run),
      .below     ({below_high, below_low}),
      .held      (held),
      .second_dry(second_dry),
      .min_valid (min_valid),
      .min_run   (min_run),
      .min_dry   (min_dry)
  );

endmodule
