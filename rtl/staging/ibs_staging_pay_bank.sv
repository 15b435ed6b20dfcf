// Staging payload bank

module ibs_staging_pay_bank #(
    parameter  int unsigned DEPTH    = 4096,
    parameter  int unsigned WQ_DEPTH = 4,
    localparam int unsigned ADDR_W   = $clog2(DEPTH)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         wr_valid,
    input  logic [           ADDR_W-1:0] wr_addr,
    input  logic [ibs_pkg::PAY_CW_W-1:0] wr_cw,
    output logic                         full,
    input  logic                         rd_valid,
    input  logic [           ADDR_W-1:0] rd_addr,
    output logic                         fwd_hit,
    output logic [ibs_pkg::PAY_CW_W-1:0] fwd_cw,
    output logic [ibs_pkg::PAY_CW_W-1:0] rd_cw,
    output logic                         idle
);
  import ibs_pkg::*;

  localparam int unsigned SLOT_W = $clog2(WQ_DEPTH);

  typedef logic [ADDR_W-1:0] bank_addr_t;
  typedef logic [PAY_CW_W-1:0] pay_cw_t;

  // Write queue
  logic [WQ_DEPTH-1:0] slot_valid;
  bank_addr_t [WQ_DEPTH-1:0] slot_addr;
  pay_cw_t [WQ_DEPTH-1:0] slot_data;

  logic [SLOT_W-1:0] wr_slot;
  logic drain;
  logic [SLOT_W-1:0] drain_slot;

  assign full = &slot_valid;
  assign idle = ~|slot_valid;

  // Pick the slot: the one holding the same word, else the first free one
  always_comb begin
    logic found;
    found   = 1'b0;
    wr_slot = '0;
    for (int unsigned s = 0; s < WQ_DEPTH; s++) begin
      if (!found && slot_valid[s] && slot_addr[s] == wr_addr) begin
        found   = 1'b1;
        wr_slot = SLOT_W'(s);
      end
    end
    for (int unsigned s = 0; s < WQ_DEPTH; s++) begin
      if (!found && !slot_valid[s]) begin
        found   = 1'b1;
        wr_slot = SLOT_W'(s);
      end
    end
  end

  // Drain one slot when the bank is not read
  always_comb begin
    drain = 1'b0;
    drain_slot = '0;
    for (int unsigned s = 0; s < WQ_DEPTH; s++) begin
      if (!drain && slot_valid[s]) begin
        drain = 1'b1;
        drain_slot = SLOT_W'(s);
      end
    end
    if (rd_valid) begin
      drain = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
    end else begin
      if (drain) begin
        slot_valid[drain_slot] <= 1'b0;
      end
      if (wr_valid) begin
        slot_valid[wr_slot] <= 1'b1;
      end
    end
  end

  // Keep the queue data packed and written per slot. As an unpacked array
  // Yosys infers it as a memory outside the RAM wrappers.
  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < WQ_DEPTH; s++) begin
      if (wr_valid && wr_slot == SLOT_W'(s)) begin
        slot_addr[s] <= wr_addr;
        slot_data[s] <= wr_cw;
      end
    end
  end

  // Look up the read address in the queue
  always_comb begin
    fwd_hit = 1'b0;
    fwd_cw  = '0;
    for (int unsigned s = 0; s < WQ_DEPTH; s++) begin
      if (slot_valid[s] && slot_addr[s] == rd_addr) begin
        fwd_hit = 1'b1;
        fwd_cw  = slot_data[s];
      end
    end
  end

  ibs_ram_1rw #(
      .WIDTH(PAY_CW_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .en   (rd_valid || drain),
      .we   (!rd_valid),
      .addr (rd_valid ? rd_addr : slot_addr[drain_slot]),
      .wdata(slot_data[drain_slot]),
      .rdata(rd_cw)
  );

endmodule
