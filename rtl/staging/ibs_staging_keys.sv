// Staging key slots

module ibs_staging_keys #(
    parameter  int unsigned LEVELS = 12,
    parameter  int unsigned KEY_W  = 132,
    localparam int unsigned SLOT_W = KEY_W + ibs_pkg::TAG_W,
    localparam int unsigned CW_W   = SLOT_W + ibs_secded_pkg::chk_bits(SLOT_W)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [       1:0]            esz,
    input  logic                         wr_valid,
    input  logic [LEVELS-1:0]            wr_run,
    input  logic                         wr_half,
    input  logic [       1:0]            wr_beat,
    input  logic [       3:0][KEY_W-1:0] wr_key,
    input  logic [       3:0][ibs_pkg::TAG_W-1:0] wr_tag,
    input  logic [LEVELS-2:0]            rd_next_chan,
    input  logic                         rd_en,
    input  logic [       2:0]            rd_pos_a0,
    input  logic [       2:0]            rd_pos_a1,
    input  logic [       2:0]            rd_pos_b0,
    input  logic [       2:0]            rd_pos_b1,
    output logic [  CW_W-1:0]            rd_cw_a0,
    output logic [  CW_W-1:0]            rd_cw_a1,
    output logic [  CW_W-1:0]            rd_cw_b0,
    output logic [  CW_W-1:0]            rd_cw_b1
);
  import ibs_pkg::*;

  localparam int unsigned POSITIONS = 8;
  localparam int unsigned LANES = 4;

  logic [LANES-1:0][CW_W-1:0] wr_cw;
  logic [1:0][POSITIONS-1:0][CW_W-1:0] rdata;

  for (genvar l = 0; l < LANES; l++) begin : g_enc
    ibs_secded_enc #(
        .DATA_W(SLOT_W)
    ) u_enc (
        .data({wr_tag[l], wr_key[l]}),
        .cw  (wr_cw[l])
    );
  end

  // One bank per run parity and slot position
  for (genvar p = 0; p < 2; p++) begin : g_par
    for (genvar q = 0; q < POSITIONS; q++) begin : g_pos
      logic [1:0] bank_esz;
      logic we;
      logic re;
      logic [1:0] lane;
      logic bank_we;
      logic [LEVELS-2:0] bank_waddr;
      logic [CW_W-1:0] bank_wdata;
      logic [LEVELS-2:0] bank_raddr;

      // Every bank registers its own entry size and write port, so that no flop drives the pins
      // of two banks. The keep attribute stops synthesis from merging the copies.
      (* keep *)
      always_ff @(posedge clk) begin
        bank_esz <= esz;
      end

      // Lane that carries this position's key in a beat
      always_comb begin
        case (bank_esz)
          ESZ_16: begin
            lane = 2'(q % 4);
            we   = 1'b1;
          end
          ESZ_32: begin
            lane = 2'(q % 2);
            we   = wr_beat[0] == 1'((q / 2) % 2);
          end
          default: begin
            lane = 2'd0;
            we   = wr_beat == 2'(q % 4);
          end
        endcase
        we = we && wr_valid && wr_run[0] == 1'(p) && wr_half == 1'(q / 4);
      end

      (* keep *)
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          bank_we <= 1'b0;
        end else begin
          bank_we <= we;
        end
      end

      (* keep *)
      always_ff @(posedge clk) begin
        bank_waddr <= wr_run[LEVELS-1:1];
        bank_wdata <= wr_cw[lane];
      end

      // Register the read channel beside the bank from the channel sent a cycle ahead, so that
      // no flop drives the address pins of two banks and the read keeps its latency
      (* keep *)
      always_ff @(posedge clk) begin
        bank_raddr <= rd_next_chan;
      end

      if (p == 0) begin : g_even
        assign re = rd_en && (rd_pos_a0 == 3'(q) || rd_pos_a1 == 3'(q));
      end else begin : g_odd
        assign re = rd_en && (rd_pos_b0 == 3'(q) || rd_pos_b1 == 3'(q));
      end

      ibs_ram_1r1w #(
          .WIDTH(CW_W),
          .DEPTH(2 ** (LEVELS - 1))
      ) u_ram (
          .clk  (clk),
          .we   (bank_we),
          .waddr(bank_waddr),
          .wdata(bank_wdata),
          .re   (re),
          .raddr(bank_raddr),
          .rdata(rdata[p][q])
      );
    end
  end

  // Select head and second of each run
  logic [2:0] pos_a0;
  logic [2:0] pos_a1;
  logic [2:0] pos_b0;
  logic [2:0] pos_b1;

  always_ff @(posedge clk) begin
    pos_a0   <= rd_pos_a0;
    pos_a1   <= rd_pos_a1;
    pos_b0   <= rd_pos_b0;
    pos_b1   <= rd_pos_b1;
    rd_cw_a0 <= rdata[0][pos_a0];
    rd_cw_a1 <= rdata[0][pos_a1];
    rd_cw_b0 <= rdata[1][pos_b0];
    rd_cw_b1 <= rdata[1][pos_b1];
  end

endmodule
