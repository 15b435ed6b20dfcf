// Forecast group-root pair compares

module ibs_staging_forecast_cmp #(
    parameter  int unsigned LEVELS = 12,
    parameter  int unsigned KEY_W  = 132,
    parameter  int unsigned FIRST  = 0,
    parameter  int unsigned COUNT  = 16,
    localparam int unsigned GROUPS = 16,
    localparam int unsigned PAIR_W = KEY_W + LEVELS
) (
    input  logic                          clk,
    input  logic [GROUPS-1:0][PAIR_W-1:0] root_pair,
    output logic [ COUNT-1:0][GROUPS-1:0] below
);

  localparam int unsigned HI_W = (PAIR_W + 1) / 2;
  localparam int unsigned LO_W = PAIR_W - HI_W;

  if (COUNT == 0 || FIRST + COUNT > GROUPS) begin : g_rows_check
    $error(
        "ibs_staging_forecast_cmp rows %0d to %0d lie outside the %0d groups",
        FIRST,
        FIRST + COUNT - 1,
        GROUPS
    );
  end

  // Row g holds the compares of group g with every later group. Rows outside FIRST to
  // FIRST + COUNT - 1 stay zero and are removed in synthesis.
  logic [GROUPS-1:0][GROUPS-1:0] hi_lt;
  logic [GROUPS-1:0][GROUPS-1:0] hi_eq;
  logic [GROUPS-1:0][GROUPS-1:0] lo_lt;
  logic [GROUPS-1:0][  LO_W-1:0] first_lo;

  function automatic logic own_row(int g);
    return g >= int'(FIRST) && g < int'(FIRST + COUNT);
  endfunction

  // Compare the upper halves
  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int h = 0; h < GROUPS; h++) begin
        if (own_row(g) && g < h) begin
          hi_lt[g][h] <= root_pair[g][PAIR_W-1-:HI_W] < root_pair[h][PAIR_W-1-:HI_W];
          hi_eq[g][h] <= root_pair[g][PAIR_W-1-:HI_W] == root_pair[h][PAIR_W-1-:HI_W];
        end else begin
          hi_lt[g][h] <= 1'b0;
          hi_eq[g][h] <= 1'b0;
        end
      end
      first_lo[g] <= root_pair[g][LO_W-1:0];
    end
  end

  // Compare the lower halves
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int h = 0; h < GROUPS; h++) begin
        lo_lt[g][h] = own_row(g) && g < h && first_lo[g] < first_lo[h];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < COUNT; r++) begin
      for (int h = 0; h < GROUPS; h++) begin
        if (FIRST + r < h) begin
          below[r][h] <= hi_lt[FIRST+r][h] || (hi_eq[FIRST+r][h] && lo_lt[FIRST+r][h]);
        end else begin
          below[r][h] <= 1'b0;
        end
      end
    end
  end

endmodule
