// Staging forecast tree

module ibs_staging_forecast #(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned KEY_W  = ibs_pkg::KEY_W_DEF
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              flush,
    output logic              busy,
    input  logic              raise_valid,
    input  logic [LEVELS-1:0] raise_run,
    input  logic [ KEY_W-1:0] raise_key,
    input  logic              move_valid,
    input  logic [LEVELS-1:0] move_run,
    input  logic              dry_valid,
    input  logic [LEVELS-1:0] dry_run,
    input  logic              pick_credit,
    input  logic              pick_room,
    output logic              pick_valid,
    output logic [LEVELS-1:0] pick_run,
    output logic              pick_dry,
    output logic              err_valid,
    output logic [       7:0] err_code,
    output logic [LEVELS-1:0] err_run
);

  localparam int unsigned GROUPS = 16;
  localparam int unsigned PAIR_W = KEY_W + LEVELS;

  logic [GROUPS-1:0] root_valid;
  logic [GROUPS-1:0][PAIR_W-1:0] root_pair;
  logic [GROUPS-1:0] held;
  logic [GROUPS-1:0] second_dry;
  logic min_valid;
  logic [LEVELS-1:0] min_run;
  logic min_dry;

  // Slots, replay and picks
  ibs_staging_forecast_core #(
      .LEVELS(LEVELS),
      .KEY_W (KEY_W)
  ) u_core (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .busy       (busy),
      .raise_valid(raise_valid),
      .raise_run  (raise_run),
      .raise_key  (raise_key),
      .move_valid (move_valid),
      .move_run   (move_run),
      .dry_valid  (dry_valid),
      .dry_run    (dry_run),
      .pick_credit(pick_credit),
      .pick_room  (pick_room),
      .pick_valid (pick_valid),
      .pick_run   (pick_run),
      .pick_dry   (pick_dry),
      .err_valid  (err_valid),
      .err_code   (err_code),
      .err_run    (err_run),
      .root_valid (root_valid),
      .root_pair  (root_pair),
      .held       (held),
      .second_dry (second_dry),
      .min_valid  (min_valid),
      .min_run    (min_run),
      .min_dry    (min_dry)
  );

  // Minimum of the group roots
  ibs_staging_forecast_min #(
      .LEVELS(LEVELS),
      .KEY_W (KEY_W)
  ) u_min (
      .clk       (clk),
      .rst_n     (rst_n),
      .kill      (flush),
      .root_valid(root_valid),
      .root_pair (root_pair),
      .held      (held),
      .second_dry(second_dry),
      .min_valid (min_valid),
      .min_run   (min_run),
      .min_dry   (min_dry)
  );

endmodule
