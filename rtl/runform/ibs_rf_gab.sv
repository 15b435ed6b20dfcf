// Group assembly buffer

module ibs_rf_gab #(
    parameter  int unsigned KEY_W  = 132,
    parameter  int unsigned GROUPS = 64,
    localparam int unsigned SLOT_W = $clog2(GROUPS),
    localparam int unsigned LOC_W  = ibs_pkg::PTAG_LINE_W + ibs_pkg::PTAG_POS_W,
    localparam int unsigned DATA_W = KEY_W + LOC_W,
    localparam int unsigned CW_W   = DATA_W + ibs_secded_pkg::chk_bits(DATA_W)
) (
    input logic clk,
    input logic [1:0] esz,

    // Keys of one beat into a group row
    input logic                         wr_valid,
    input logic [SLOT_W-1:0]            wr_slot,
    input logic [       1:0]            wr_row,
    input logic [       1:0]            wr_beat,
    input logic [       3:0][KEY_W-1:0] wr_key,
    input logic [       3:0][LOC_W-1:0] wr_loc,

    // Row read, decoded two cycles later
    input  logic                         rd_valid,
    input  logic [SLOT_W-1:0]            rd_slot,
    input  logic [       1:0]            rd_row,
    output logic [       3:0][KEY_W-1:0] rd_key,
    output logic [       3:0][LOC_W-1:0] rd_loc,
    output logic [       3:0]            rd_corr,
    output logic [       3:0]            rd_uncorr
);
  import ibs_pkg::*;

  localparam int unsigned LANES = 4;

  logic [LANES-1:0][CW_W-1:0] wr_cw;
  logic [LANES-1:0][CW_W-1:0] rd_cw;

  // Encode every lane of the beat, key and payload location together
  for (genvar l = 0; l < LANES; l++) begin : g_enc
    ibs_secded_enc #(
        .DATA_W(DATA_W)
    ) u_enc (
        .data({wr_loc[l], wr_key[l]}),
        .cw  (wr_cw[l])
    );
  end

  // One bank per entry slot of a chunk
  for (genvar q = 0; q < LANES; q++) begin : g_bank
    logic we;
    logic [1:0] lane;

    // Lane of the beat that carries this slot
    always_comb begin
      case (esz)
        ESZ_16: begin
          lane = 2'(q);
          we   = 1'b1;
        end
        ESZ_32: begin
          lane = 2'(q % 2);
          we   = wr_beat[0] == 1'(q / 2);
        end
        default: begin
          lane = 2'd0;
          we   = wr_beat == 2'(q);
        end
      endcase
      we = we && wr_valid;
    end

    // Register the write in the macro tiles, because the write address comes straight from a
    // staging register that also drives the key-slot banks.
    ibs_ram_1r1w #(
        .WIDTH    (CW_W),
        .DEPTH    (GROUPS * 4),
        .REG_WRITE(1'b1)
    ) u_ram (
        .clk  (clk),
        .we   (we),
        .waddr({wr_slot, wr_row}),
        .wdata(wr_cw[lane]),
        .re   (rd_valid),
        .raddr({rd_slot, rd_row}),
        .rdata(rd_cw[q])
    );
  end

  // Correct and register the row
  logic [LANES-1:0][KEY_W-1:0] dec_key;
  logic [LANES-1:0][LOC_W-1:0] dec_loc;
  logic [LANES-1:0] dec_corr;
  logic [LANES-1:0] dec_uncorr;

  for (genvar q = 0; q < LANES; q++) begin : g_dec
    ibs_secded_dec #(
        .DATA_W(DATA_W)
    ) u_dec (
        .cw           (rd_cw[q]),
        .data         ({dec_loc[q], dec_key[q]}),
        .corrected    (dec_corr[q]),
        .uncorrectable(dec_uncorr[q])
    );
  end

  always_ff @(posedge clk) begin
    rd_key    <= dec_key;
    rd_loc    <= dec_loc;
    rd_corr   <= dec_corr;
    rd_uncorr <= dec_uncorr;
  end

endmodule
