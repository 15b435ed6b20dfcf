// Tree cell compare stage

module ibs_tree_cell_cmp #(
    parameter  int unsigned LEVELS = 12,
    parameter  int unsigned KEY_W  = 132,
    parameter  int unsigned LOOK   = 3,
    parameter  bit          LEAF   = 1'b0,
    localparam int unsigned ENT_W  = KEY_W + LEVELS + ibs_pkg::ENT_FIXED_W,
    parameter  int unsigned PEND_W = 2,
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

    // Pops still in flight on this channel in C2
    input logic [PEND_W-1:0] pend_a,
    input logic [PEND_W-1:0] pend_b,

    // Heads behind the pending pops, and their compare
    output logic [ ENT_W-1:0] head_a,
    output logic [ ENT_W-1:0] head_b,
    output logic [LOOK_W-1:0] cnt_a_q,
    output logic [LOOK_W-1:0] cnt_b_q,
    output logic              a_lt_b,
    output logic              head_a_dpar,
    output logic              head_b_dpar,
    output logic              head_a_pbad,
    output logic              head_b_pbad,
    output logic              head_a_corr,
    output logic              head_b_corr,
    output logic              head_a_ebad,
    output logic              head_b_ebad
);

  localparam int unsigned RUN_LSB = ibs_pkg::ENT_RUN_LSB;
  localparam int unsigned PAR_BIT = ENT_W - 1;
  localparam int unsigned CMP_W = KEY_W + LEVELS;
  localparam int unsigned HI_W = CMP_W / 2;
  localparam int unsigned LO_W = CMP_W - HI_W;

  logic [LOOK-1:0][ENT_W-1:0] ent_a_q;
  logic [LOOK-1:0][ENT_W-1:0] ent_b_q;
  logic [LOOK-1:0][LOOK-1:0] lt_hi_q;
  logic [LOOK-1:0][LOOK-1:0] eq_hi_q;
  logic [LOOK-1:0][LOOK-1:0] lt_lo_q;
  logic [LOOK-1:0] dpar_a_q;
  logic [LOOK-1:0] dpar_b_q;
  logic [LOOK-1:0] par_bad_a_q;
  logic [LOOK-1:0] par_bad_b_q;
  logic [LOOK-1:0] corr_a_q;
  logic [LOOK-1:0] corr_b_q;
  logic [LOOK-1:0] ecc_bad_a_q;
  logic [LOOK-1:0] ecc_bad_b_q;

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

  // Select the heads behind the pending pops
  always_comb begin
    head_a = '0;
    head_b = '0;
    head_a_dpar = 1'b0;
    head_b_dpar = 1'b0;
    head_a_pbad = 1'b0;
    head_b_pbad = 1'b0;
    head_a_corr = 1'b0;
    head_b_corr = 1'b0;
    head_a_ebad = 1'b0;
    head_b_ebad = 1'b0;
    a_lt_b = 1'b0;
    for (int unsigned o = 0; o < LOOK; o++) begin
      if (pend_a == PEND_W'(o)) begin
        head_a = ent_a_q[o];
        head_a_dpar = dpar_a_q[o];
        head_a_pbad = par_bad_a_q[o];
        head_a_corr = corr_a_q[o];
        head_a_ebad = ecc_bad_a_q[o];
      end
      if (pend_b == PEND_W'(o)) begin
        head_b = ent_b_q[o];
        head_b_dpar = dpar_b_q[o];
        head_b_pbad = par_bad_b_q[o];
        head_b_corr = corr_b_q[o];
        head_b_ebad = ecc_bad_b_q[o];
      end
    end
    for (int unsigned i = 0; i < LOOK; i++) begin
      for (int unsigned j = 0; j < LOOK; j++) begin
        if (i + j < LOOK && pend_a == PEND_W'(i) && pend_b == PEND_W'(j)) begin
          a_lt_b = lt_hi_q[i][j] || (eq_hi_q[i][j] && lt_lo_q[i][j]);
        end
      end
    end
  end

endmodule
