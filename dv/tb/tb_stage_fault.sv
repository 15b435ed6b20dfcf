// Staging payload fault injector

module tb_stage_fault #(
    parameter int unsigned LEVELS = 12
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           arvalid,
    input logic                           arready,
    input logic [  ibs_pkg::AXI_ID_W-1:0] arid,
    input logic [ibs_pkg::AXI_ADDR_W-1:0] araddr,
    input logic                           rvalid,
    input logic                           rready,
    input logic [  ibs_pkg::AXI_ID_W-1:0] rid,
    input logic [ibs_pkg::AXI_DATA_W-1:0] rdata,
    input logic                           beat_valid,
    input logic                           beat_ready,
    input logic [             LEVELS-1:0] beat_run,
    input logic                           beat_half,
    input logic [                    1:0] beat_beat,
    input logic [ibs_pkg::AXI_DATA_W-1:0] beat_data,
    input logic                           beat_line_valid,
    input logic [ ibs_pkg::PTAG_LINE_W-1:0] beat_line
);
  import ibs_pkg::*;

  // Bank queues drain within a few cycles of the beat
  localparam int unsigned SETTLE = 16;

  typedef enum logic [2:0] {
    IDLE,
    WAIT_AR,
    WAIT_R,
    WAIT_BEAT,
    SETTLING
  } state_e;

  state_e state = IDLE;
  logic [AXI_ADDR_W-1:0] target;
  logic [AXI_ID_W-1:0] target_id;
  logic [AXI_DATA_W-1:0] first_data;
  logic [LEVELS-1:0] hit_run;
  logic hit_half;
  logic [1:0] hit_word;
  logic [PTAG_LINE_W-1:0] hit_line;
  int unsigned settle;
  int unsigned flips_done = 0;

  // Follow the first R beat of the burst at this address into its staging line, then make the
  // line uncorrectable with two flipped bits
  task automatic arm(input logic [AXI_ADDR_W-1:0] addr);
    target = addr;
    state  = WAIT_AR;
    $display("tb_stage_fault: armed for the read burst at %h", addr);
  endtask

  // Flip two data bits of quarter 1 in one bank word
  task automatic flip(input int unsigned bank, input int unsigned addr);
    int unsigned first;
    first = PAY_QW_W + 5;
    case (bank)
      0: u_staging.u_pay.g_bank[0].u_bank.u_ram.g_model.mem[addr][first+:2] ^= 2'b11;
      1: u_staging.u_pay.g_bank[1].u_bank.u_ram.g_model.mem[addr][first+:2] ^= 2'b11;
      2: u_staging.u_pay.g_bank[2].u_bank.u_ram.g_model.mem[addr][first+:2] ^= 2'b11;
      3: u_staging.u_pay.g_bank[3].u_bank.u_ram.g_model.mem[addr][first+:2] ^= 2'b11;
      4: u_staging.u_pay.g_bank[4].u_bank.u_ram.g_model.mem[addr][first+:2] ^= 2'b11;
      5: u_staging.u_pay.g_bank[5].u_bank.u_ram.g_model.mem[addr][first+:2] ^= 2'b11;
      6: u_staging.u_pay.g_bank[6].u_bank.u_ram.g_model.mem[addr][first+:2] ^= 2'b11;
      default: u_staging.u_pay.g_bank[7].u_bank.u_ram.g_model.mem[addr][first+:2] ^= 2'b11;
    endcase
  endtask

  // Follow the burst from AR to its staging word
  always @(posedge clk) begin
    if (!rst_n) begin
      if (state != IDLE) state <= WAIT_AR;
    end else begin
      case (state)
        WAIT_AR:
        if (arvalid && arready && araddr == target) begin
          target_id <= arid;
          state <= WAIT_R;
        end
        WAIT_R:
        if (rvalid && rready && rid == target_id) begin
          first_data <= rdata;
          state <= WAIT_BEAT;
        end
        WAIT_BEAT:
        if (beat_valid && beat_ready && beat_line_valid && beat_data == first_data) begin
          hit_run <= beat_run;
          hit_half <= beat_half;
          hit_word <= beat_beat;
          hit_line <= beat_line;
          settle <= SETTLE;
          state <= SETTLING;
        end
        SETTLING:
        if (settle == 0) begin
          int unsigned bank;
          int unsigned addr;
          bank = int'(hit_line) % 8;
          addr = int'(hit_line) / 8;
          flip(bank, addr);
          flips_done <= flips_done + 1;
          $display("tb_stage_fault: flipped run %0d half %0d word %0d in line %0d (bank %0d address %0d)",
                   hit_run, hit_half, hit_word, hit_line, bank, addr);
          state <= IDLE;
        end else begin
          settle <= settle - 1;
        end
        default: ;
      endcase
    end
  end

endmodule

bind ibs_top tb_stage_fault #(
    .LEVELS(LEVELS)
) u_stage_fault (
    .clk       (clk),
    .rst_n     (rst_n),
    .arvalid   (m_axi_rd_arvalid),
    .arready   (m_axi_rd_arready),
    .arid      (m_axi_rd_arid),
    .araddr    (m_axi_rd_araddr),
    .rvalid    (m_axi_rd_rvalid),
    .rready    (m_axi_rd_rready),
    .rid       (m_axi_rd_rid),
    .rdata     (m_axi_rd_rdata),
    .beat_valid(beat_link.valid),
    .beat_ready(beat_link.ready),
    .beat_run  (beat_link.run),
    .beat_half (beat_link.half),
    .beat_beat (beat_link.beat),
    .beat_data (beat_link.data),
    .beat_line_valid(beat_link.line_valid),
    .beat_line (beat_link.line)
);
