// Run former leaf placement with plain ports

module ibs_rf_place_wrap
  import ibs_pkg::*;
#(
    parameter  int unsigned LEVELS = 12,
    parameter  int unsigned KEY_W  = 132,
    localparam int unsigned WAYS   = 16,
    localparam int unsigned LANE_W = LEVELS - 1,
    localparam int unsigned GRP_W  = LEVELS - 3,
    localparam int unsigned LOC_W  = PTAG_LINE_W + PTAG_POS_W
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear,
    input  logic                         stop,
    input  logic                         sweep_go,
    input  logic [       1:0][ LANE_W:0] used_lanes,
    output logic                         sweeping,
    input  logic [  LANE_W:0]            short_lanes,
    input  logic                         in_valid,
    input  logic [  WAYS-1:0][KEY_W-1:0] in_key,
    input  logic [  WAYS-1:0][LOC_W-1:0] in_loc,
    input  logic [       1:0]            in_tile,
    input  logic [ GRP_W-1:0]            in_group,
    input  logic [       4:0]            in_count,
    input  logic                         in_last_all,
    input  logic                         in_next_short,
    output logic                         busy,
    output logic                         wr_valid,
    output logic [LEVELS-1:0]            wr_run,
    output logic                         wr_half,
    output logic [       3:0][KEY_W-1:0] wr_key,
    output logic [       3:0][TAG_W-1:0] wr_tag,
    output logic                         avail_valid,
    output logic [LEVELS-1:0]            avail_run,
    output logic [       2:0]            avail_first,
    output logic [       2:0]            avail_count,
    output logic                         avail_last,
    output logic                         avail_eot
);

  ibs_rf_if #(
      .RUN_W(LEVELS),
      .KEY_W(KEY_W)
  ) rf ();

  // Leaf writes and chunks for the tree
  assign wr_valid = rf.wr_valid;
  assign wr_run = rf.wr_run;
  assign wr_half = rf.wr_half;
  assign wr_key = rf.wr_key;
  assign wr_tag = rf.wr_tag;
  assign avail_valid = rf.avail_valid;
  assign avail_run = rf.avail_run;
  assign avail_first = rf.avail_first;
  assign avail_count = rf.avail_count;
  assign avail_last = rf.avail_last;
  assign avail_eot = rf.avail_eot;

  ibs_rf_place #(
      .LEVELS(LEVELS),
      .KEY_W (KEY_W)
  ) u_place (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .stop         (stop),
      .sweep_go     (sweep_go),
      .used_lanes   (used_lanes),
      .sweeping     (sweeping),
      .short_lanes  (short_lanes),
      .in_valid     (in_valid),
      .in_key       (in_key),
      .in_loc       (in_loc),
      .in_tile      (in_tile),
      .in_group     (in_group),
      .in_count     (in_count),
      .in_last_all  (in_last_all),
      .in_next_short(in_next_short),
      .busy         (busy),
      .rf           (rf.rf)
  );

endmodule
