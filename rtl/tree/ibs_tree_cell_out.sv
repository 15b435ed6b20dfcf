// Tree cell output registers

module ibs_tree_cell_out #(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned KEY_W = 132,
    parameter int unsigned CH_W = 4,
    parameter bit LEAF = 1'b0,
    parameter int unsigned PUSH_COPIES = 1,
    localparam int unsigned ENT_W = KEY_W + LEVELS + ibs_pkg::ENT_FIXED_W,
    localparam int unsigned IN_W = CH_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Decision of stage C2
    input logic             serve,
    input logic             fin_push,
    input logic             defer,
    input logic             retry,
    input logic [ CH_W-1:0] chan,
    input logic             take_a,
    input logic [ENT_W-1:0] win_ent,
    input logic             win_dpar,
    input logic             pass_eot,
    input logic [ IN_W-1:0] pop_idx,

    // Faults of both heads
    input logic head_a_pbad,
    input logic head_b_pbad,
    input logic head_a_ebad,
    input logic head_b_ebad,
    input logic head_a_corr,
    input logic head_b_corr,

    // Push into the cell above
    output logic                             push_valid,
    output logic [       CH_W-1:0]           push_chan,
    output logic [PUSH_COPIES-1:0][CH_W-1:0] push_chan_copy,
    output logic [      ENT_W-1:0]           push_ent,

    // Refill request to the cell below
    output logic            ref_valid,
    output logic [IN_W-1:0] ref_chan,

    // Faults and events
    output ibs_pkg::err_t err,
    output logic          evt_defer,
    output logic          evt_parity,
    output logic          evt_corr,
    output logic          evt_uncorr
);

  import ibs_pkg::*;

  localparam int unsigned EOT_BIT = 0;
  localparam int unsigned FIN_BIT = 1;
  localparam int unsigned RUN_LSB = ENT_RUN_LSB;
  localparam int unsigned PAR_BIT = ENT_W - 1;

  logic win_eot;

  assign win_eot = win_ent[EOT_BIT];

  // Push the winner, or a finished entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_valid <= 1'b0;
      push_chan  <= '0;
      push_ent   <= '0;
      ref_valid  <= 1'b0;
      ref_chan   <= '0;
    end else begin
      push_valid <= serve || fin_push;
      push_chan  <= chan;
      if (fin_push) begin
        push_ent <= '0;
        push_ent[FIN_BIT] <= 1'b1;
        push_ent[PAR_BIT] <= 1'b1;
      end else begin
        push_ent <= win_ent;
        push_ent[EOT_BIT] <= pass_eot;
        push_ent[PAR_BIT] <= win_dpar ^ win_eot ^ pass_eot;
      end
      ref_valid <= serve && !LEAF;
      ref_chan  <= pop_idx;
    end
  end

  // Give every bank of the store above a push channel register of its own
  if (PUSH_COPIES > 1) begin : g_push_copies
    (* keep *) logic [PUSH_COPIES-1:0][CH_W-1:0] push_chan_r;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        push_chan_r <= '0;
      end else begin
        push_chan_r <= {PUSH_COPIES{chan}};
      end
    end

    assign push_chan_copy = push_chan_r;
  end else begin : g_push_single
    assign push_chan_copy = push_chan;
  end

  // Report faults on the popped entry
  logic win_pbad;
  logic win_ebad;
  logic win_corr;

  assign win_pbad = take_a ? head_a_pbad : head_b_pbad;
  assign win_ebad = take_a ? head_a_ebad : head_b_ebad;
  assign win_corr = take_a ? head_a_corr : head_b_corr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err <= '0;
      evt_defer <= 1'b0;
      evt_parity <= 1'b0;
      evt_corr <= 1'b0;
      evt_uncorr <= 1'b0;
    end else begin
      err <= '0;
      if (serve && (win_pbad || win_ebad)) begin
        err.valid <= 1'b1;
        err.unit <= UNIT_TREE;
        err.code <= win_ebad ? ERR_KEY_ECC : ERR_TREE_PARITY;
        err.run <= 32'(win_ent[RUN_LSB+:LEVELS]);
        err.offset <= 32'(win_ent[ENT_POS_LSB+:ENT_POS_W]);
      end
      evt_defer  <= !retry && defer;
      evt_parity <= serve && win_pbad;
      evt_corr   <= serve && win_corr;
      evt_uncorr <= serve && win_ebad;
    end
  end

endmodule
