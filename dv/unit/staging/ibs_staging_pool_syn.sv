// Payload line pool synthesis top

module ibs_staging_pool_syn
  import ibs_pkg::*;
#(
    parameter  int unsigned LINES   = 32768,
    localparam int unsigned LINE_W  = $clog2(LINES),
    localparam int unsigned COUNT_W = LINE_W + 1
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                start,
    input  logic                                take,
    input  logic [        2:0]                  take_count,
    output logic [        5:0]                  count,
    output logic [        3:0][PTAG_LINE_W-1:0] line,
    input  logic                                ret_valid,
    input  logic [ LINE_W-1:0]                  ret_line,
    input  logic                                check,
    output logic                                check_done,
    output logic                                lost,
    output logic [COUNT_W-1:0]                  found,
    output logic                                ecc_corr,
    output logic                                ecc_uncorr,
    output logic                                idle
);

  ibs_alloc_if alloc_bus ();

  // Register every input, so that paths start at a flip-flop as in the whole block
  logic start_q;
  logic take_q;
  logic [2:0] take_count_q;
  logic ret_valid_q;
  logic [LINE_W-1:0] ret_line_q;
  logic check_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q <= 1'b0;
      take_q <= 1'b0;
      take_count_q <= '0;
      ret_valid_q <= 1'b0;
      ret_line_q <= '0;
      check_q <= 1'b0;
    end else begin
      start_q <= start;
      take_q <= take;
      take_count_q <= take_count;
      ret_valid_q <= ret_valid;
      ret_line_q <= ret_line;
      check_q <= check;
    end
  end

  assign alloc_bus.take = take_q;
  assign alloc_bus.take_count = take_count_q;
  assign count = alloc_bus.count;
  assign line = alloc_bus.line;

  ibs_staging_pool #(
      .LINES(LINES)
  ) u_pool (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start_q),
      .alloc     (alloc_bus.stg),
      .ret_valid (ret_valid_q),
      .ret_line  (ret_line_q),
      .check     (check_q),
      .check_done(check_done),
      .lost      (lost),
      .found     (found),
      .ecc_corr  (ecc_corr),
      .ecc_uncorr(ecc_uncorr),
      .idle      (idle)
  );

endmodule
