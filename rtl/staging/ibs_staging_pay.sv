// Staging payload banks

module ibs_staging_pay #(
    parameter  int unsigned LINES    = 32768,
    parameter  int unsigned WQ_DEPTH = 4,
    localparam int unsigned LINE_W   = $clog2(LINES)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           wr_valid,
    output logic                           wr_ready,
    input  logic [             LINE_W-1:0] wr_line,
    input  logic [ibs_pkg::AXI_DATA_W-1:0] wr_data,
    input  logic                           rd_valid,
    input  logic [             LINE_W-1:0] rd_line,
    output logic                           rsp_valid,
    output logic [ibs_pkg::AXI_DATA_W-1:0] rsp_data,
    output logic [                    3:0] rsp_corr,
    output logic [                    3:0] rsp_uncorr,
    output logic                           wr_idle
);
  import ibs_pkg::*;

  localparam int unsigned BANKS = 8;
  localparam int unsigned BANK_W = 3;
  localparam int unsigned QUARTERS = 4;
  localparam int unsigned QW = 128;

  typedef logic [LINE_W-BANK_W-1:0] bank_addr_t;
  typedef logic [PAY_CW_W-1:0] pay_cw_t;

  logic [BANK_W-1:0] wr_bank;
  bank_addr_t wr_addr;
  pay_cw_t wr_cw;

  logic req_valid;
  logic [LINE_W-1:0] req_line;
  logic [BANK_W-1:0] rd_bank;
  bank_addr_t rd_addr;

  logic [BANKS-1:0] bank_full;
  logic [BANKS-1:0] bank_idle;
  logic [BANKS-1:0] bank_fwd_hit;
  pay_cw_t [BANKS-1:0] bank_fwd_cw;
  pay_cw_t [BANKS-1:0] ram_rdata;

  // Encode each quarter
  for (genvar q = 0; q < QUARTERS; q++) begin : g_enc
    ibs_secded_enc #(
        .DATA_W(QW)
    ) u_enc (
        .data(wr_data[QW*q+:QW]),
        .cw  (wr_cw[PAY_QW_W*q+:PAY_QW_W])
    );
  end

  // Consecutive lines sit in different banks
  assign wr_bank  = wr_line[BANK_W-1:0];
  assign wr_addr  = wr_line[LINE_W-1:BANK_W];
  assign rd_bank  = req_line[BANK_W-1:0];
  assign rd_addr  = req_line[LINE_W-1:BANK_W];
  assign wr_ready = !bank_full[wr_bank];

  // Register the read request before the bank decode. The decode drives the chip
  // enables of every macro in a bank, which an input port cannot reach in time.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
    end else begin
      req_valid <= rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    req_line <= rd_line;
  end

  assign wr_idle = &bank_idle;

  // Build the banks, each with its own write queue
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    ibs_staging_pay_bank #(
        .DEPTH   (LINES / BANKS),
        .WQ_DEPTH(WQ_DEPTH)
    ) u_bank (
        .clk     (clk),
        .rst_n   (rst_n),
        .wr_valid(wr_valid && wr_ready && wr_bank == BANK_W'(b)),
        .wr_addr (wr_addr),
        .wr_cw   (wr_cw),
        .full    (bank_full[b]),
        .rd_valid(req_valid && rd_bank == BANK_W'(b)),
        .rd_addr (rd_addr),
        .fwd_hit (bank_fwd_hit[b]),
        .fwd_cw  (bank_fwd_cw[b]),
        .rd_cw   (ram_rdata[b]),
        .idle    (bank_idle[b])
    );
  end

  // Read pipeline
  logic p1_valid;
  logic [BANK_W-1:0] p1_bank;
  logic p1_fwd;
  pay_cw_t p1_fwd_data;
  logic p2_valid;
  pay_cw_t p2_cw;
  logic [QUARTERS-1:0] dec_corr;
  logic [QUARTERS-1:0] dec_uncorr;
  logic [AXI_DATA_W-1:0] dec_data;

  // Take a word still waiting in the write queue over the RAM copy
  always_ff @(posedge clk) begin
    p1_bank <= rd_bank;
    p1_fwd <= bank_fwd_hit[rd_bank];
    p1_fwd_data <= bank_fwd_cw[rd_bank];
    p2_cw <= p1_fwd ? p1_fwd_data : ram_rdata[p1_bank];
  end

  // Correct each quarter
  for (genvar q = 0; q < QUARTERS; q++) begin : g_dec
    ibs_secded_dec #(
        .DATA_W(QW)
    ) u_dec (
        .cw           (p2_cw[PAY_QW_W*q+:PAY_QW_W]),
        .data         (dec_data[QW*q+:QW]),
        .corrected    (dec_corr[q]),
        .uncorrectable(dec_uncorr[q])
    );
  end

  always_ff @(posedge clk) begin
    rsp_data <= dec_data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_valid   <= 1'b0;
      p2_valid   <= 1'b0;
      rsp_valid  <= 1'b0;
      rsp_corr   <= '0;
      rsp_uncorr <= '0;
    end else begin
      p1_valid   <= req_valid;
      p2_valid   <= p1_valid;
      rsp_valid  <= p2_valid;
      rsp_corr   <= p2_valid ? dec_corr : '0;
      rsp_uncorr <= p2_valid ? dec_uncorr : '0;
    end
  end

endmodule
