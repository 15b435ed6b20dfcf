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
  localparam int unsigned SLOT_W = $clog2(WQ_DEPTH);

  typedef logic [LINE_W-BANK_W-1:0] bank_addr_t;
  typedef logic [PAY_CW_W-1:0] pay_cw_t;

  // Write queues
  logic [BANKS-1:0][WQ_DEPTH-1:0] slot_valid;
  bank_addr_t [BANKS-1:0][WQ_DEPTH-1:0] slot_addr;
  pay_cw_t [BANKS-1:0][WQ_DEPTH-1:0] slot_data;

  logic [BANK_W-1:0] wr_bank;
  bank_addr_t wr_addr;
  pay_cw_t wr_cw;
  logic wr_fire;
  logic [SLOT_W-1:0] wr_slot;

  logic req_valid;
  logic [LINE_W-1:0] req_line;
  logic [BANK_W-1:0] rd_bank;
  bank_addr_t rd_addr;

  logic [BANKS-1:0] drain;
  logic [BANKS-1:0][SLOT_W-1:0] drain_slot;
  logic [BANKS-1:0][PAY_CW_W-1:0] ram_rdata;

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
  assign wr_ready = !(&slot_valid[wr_bank]);
  assign wr_fire  = wr_valid && wr_ready;

  // Pick the slot: the one holding the same word, else the first free one
  always_comb begin
    logic found;
    found   = 1'b0;
    wr_slot = '0;
    for (int unsigned s = 0; s < WQ_DEPTH; s++) begin
      if (!found && slot_valid[wr_bank][s] && slot_addr[wr_bank][s] == wr_addr) begin
        found   = 1'b1;
        wr_slot = SLOT_W'(s);
      end
    end
    for (int unsigned s = 0; s < WQ_DEPTH; s++) begin
      if (!found && !slot_valid[wr_bank][s]) begin
        found   = 1'b1;
        wr_slot = SLOT_W'(s);
      end
    end
  end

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

  // Drain one slot per bank when the bank is not read
  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      drain[b] = 1'b0;
      drain_slot[b] = '0;
      for (int unsigned s = 0; s < WQ_DEPTH; s++) begin
        if (!drain[b] && slot_valid[b][s]) begin
          drain[b] = 1'b1;
          drain_slot[b] = SLOT_W'(s);
        end
      end
      if (req_valid && rd_bank == BANK_W'(b)) begin
        drain[b] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
    end else begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (drain[b]) begin
          slot_valid[b][drain_slot[b]] <= 1'b0;
        end
      end
      if (wr_fire) begin
        slot_valid[wr_bank][wr_slot] <= 1'b1;
      end
    end
  end

  // Keep the queue data packed and written per slot. As an unpacked array
  // Yosys infers it as a 17,536-bit memory outside the RAM wrappers.
  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      for (int unsigned s = 0; s < WQ_DEPTH; s++) begin
        if (wr_fire && wr_bank == BANK_W'(b) && wr_slot == SLOT_W'(s)) begin
          slot_addr[b][s] <= wr_addr;
          slot_data[b][s] <= wr_cw;
        end
      end
    end
  end

  assign wr_idle = ~|slot_valid;

  // Build the banks
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic rd_here;
    assign rd_here = req_valid && rd_bank == BANK_W'(b);

    ibs_ram_1rw #(
        .WIDTH(PAY_CW_W),
        .DEPTH(LINES / BANKS)
    ) u_ram (
        .clk  (clk),
        .en   (rd_here || drain[b]),
        .we   (!rd_here),
        .addr (rd_here ? rd_addr : slot_addr[b][drain_slot[b]]),
        .wdata(slot_data[b][drain_slot[b]]),
        .rdata(ram_rdata[b])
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
    p1_fwd <= 1'b0;
    p1_fwd_data <= '0;
    for (int unsigned s = 0; s < WQ_DEPTH; s++) begin
      if (slot_valid[rd_bank][s] && slot_addr[rd_bank][s] == rd_addr) begin
        p1_fwd <= 1'b1;
        p1_fwd_data <= slot_data[rd_bank][s];
      end
    end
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
