// Tree cell compare stage

module ibs_tree_cell_cmp #(
    parameter  int unsigned LEVELS = 12,
    parameter  int unsigned KEY_W  = 132,
    parameter  int unsigned LOOK   = 3,
    parameter  bit          LEAF   = 1'b0,
    localparam int unsigned ENT_W  = KEY_W + LEVELS + ibs_pkg::ENT_FIXED_W,
    localparam int unsigned LOOK_W = $clog2(LOOK + 1)
) (
    input logic clk,
    input logic rst_n,

    // Entries read for the item entering C1
    input logic [  LOOK-1:0][ENT_W-1:0] snap_a,
    input logic [  LOOK-1:0][ENT_W-1:0] snap_b,
    input logic [LOOK_W-1:0]            snap_cnt_a,
    input logic [LOOK_W-1:0]            snap_cnt_b,
    input logic [  LOOK-1:0]            snap_corr_a,
    input logic [  LOOK-1:0]            snap_corr_b,
    input logic [  LOOK-1:0]            snap_bad_a,
    input logic [  LOOK-1:0]            snap_bad_b,

    // Registered for C2
    output logic [  LOOK-1:0][ENT_W-1:0] ent_a_q,
    output logic [  LOOK-1:0][ENT_W-1:0] ent_b_q,
    output logic [LOOK_W-1:0]            cnt_a_q,
    output logic [LOOK_W-1:0]            cnt_b_q,
    output logic [  LOOK-1:0][ LOOK-1:0] lt_hi_q,
    output logic [  LOOK-1:0][ LOOK-1:0] eq_hi_q,
    output logic [  LOOK-1:0][ LOOK-1:0] lt_lo_q,
    output logic [  LOOK-1:0]            dpar_a_q,
    output logic [  LOOK-1:0]            dpar_b_q,
    output logic [  LOOK-1:0]            par_bad_a_q,
    output logic [  LOOK-1:0]            par_bad_b_q,
    output logic [  LOOK-1:0]            corr_a_q,
    output logic [  LOOK-1:0]            corr_b_q,
    output logic [  LOOK-1:0]            ecc_bad_a_q,
    output logic [  LOOK-1:0]            ecc_bad_b_q
);

  localparam int unsigned RUN_LSB = ibs_pkg::ENT_RUN_LSB;
  localparam int unsigned PAR_BIT = ENT_W - 1;
  localparam int unsigned CMP_W = KEY_W + LEVELS;
  localparam int unsigned HI_W = CMP_W / 2;
  localparam int unsigned LO_W = CMP_W - HI_W;

  // Split compares of every lookahead pair
  logic [LOOK-1:0][LOOK-1:0] lt_hi_d;
  logic [LOOK-1:0][LOOK-1:0] eq_hi_d;
  logic [LOOK-1:0][LOOK-1:0] lt_lo_d;

  for (genvar i = 0; i < LOOK; i++) begin : g_cmp_a
    for (genvar j = 0; j < LOOK; j++) begin : g_cmp_b
      if (i + j < LOOK) begin : g_pair
        logic [CMP_W-1:0] va;
        logic [CMP_W-1:0] vb;
        assign va = snap_a[i][RUN_LSB+:CMP_W];
        assign vb = snap_b[j][RUN_LSB+:CMP_W];
        assign lt_hi_d[i][j] = va[CMP_W-1-:HI_W] < vb[CMP_W-1-:HI_W];
        assign eq_hi_d[i][j] = va[CMP_W-1-:HI_W] == vb[CMP_W-1-:HI_W];
        assign lt_lo_d[i][j] = va[LO_W-1:0] < vb[LO_W-1:0];
      end else begin : g_none
        assign lt_hi_d[i][j] = 1'b0;
        assign eq_hi_d[i][j] = 1'b0;
        assign lt_lo_d[i][j] = 1'b0;
      end
    end
  end

  // Parity of every read entry
  logic [LOOK-1:0] dpar_a_d;
  logic [LOOK-1:0] dpar_b_d;
  logic [LOOK-1:0] bad_a_d;
  logic [LOOK-1:0] bad_b_d;

  always_comb begin
    for (int unsigned o = 0; o < LOOK; o++) begin
      dpar_a_d[o] = ^snap_a[o][PAR_BIT-1:0];
      dpar_b_d[o] = ^snap_b[o][PAR_BIT-1:0];
      bad_a_d[o]  = LEAF ? 1'b0 : dpar_a_d[o] != snap_a[o][PAR_BIT];
      bad_b_d[o]  = LEAF ? 1'b0 : dpar_b_d[o] != snap_b[o][PAR_BIT];
    end
  end

  // Register the compare stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ent_a_q <= '0;
      ent_b_q <= '0;
      cnt_a_q <= '0;
      cnt_b_q <= '0;
      lt_hi_q <= '0;
      eq_hi_q <= '0;
      lt_lo_q <= '0;
      dpar_a_q <= '0;
      dpar_b_q <= '0;
      par_bad_a_q <= '0;
      par_bad_b_q <= '0;
      corr_a_q <= '0;
      corr_b_q <= '0;
      ecc_bad_a_q <= '0;
      ecc_bad_b_q <= '0;
    end else begin
      ent_a_q <= snap_a;
      ent_b_q <= snap_b;
      cnt_a_q <= snap_cnt_a;
      cnt_b_q <= snap_cnt_b;
      lt_hi_q <= lt_hi_d;
      eq_hi_q <= eq_hi_d;
      lt_lo_q <= lt_lo_d;
      dpar_a_q <= dpar_a_d;
      dpar_b_q <= dpar_b_d;
      par_bad_a_q <= bad_a_d;
      par_bad_b_q <= bad_b_d;
      corr_a_q <= snap_corr_a;
      corr_b_q <= snap_corr_b;
      ecc_bad_a_q <= snap_bad_a;
      ecc_bad_b_q <= snap_bad_b;
    end
  end

endmodule
