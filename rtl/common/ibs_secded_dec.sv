// SECDED decoder

module ibs_secded_dec #(
    parameter int unsigned DATA_W = 128,
    localparam int unsigned CHK_W = ibs_secded_pkg::chk_bits(DATA_W),
    localparam int unsigned CW_W = DATA_W + CHK_W
) (
    input  logic [  CW_W-1:0] cw,
    output logic [DATA_W-1:0] data,
    output logic              corrected,
    output logic              uncorrectable
);

  logic [DATA_W-1:0] raw;
  localparam ibs_secded_pkg::pos_table_t POS = ibs_secded_pkg::pos_table();

  logic [CHK_W-2:0] stored;
  logic [CHK_W-2:0] syndrome;
  logic parity;

  assign raw = cw[DATA_W-1:0];
  assign stored = cw[CW_W-2:DATA_W];

  // Syndrome and overall parity
  always_comb begin
    syndrome = stored;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      syndrome ^= raw[i] ? (CHK_W - 1)'(POS[i]) : '0;
    end
    parity = ^cw;
  end

  // Correct a single data bit
  always_comb begin
    data = raw;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      if (parity && syndrome == (CHK_W - 1)'(POS[i])) begin
        data[i] = ~raw[i];
      end
    end
  end

  // A syndrome that names no code position is a multi-bit error
  assign corrected = parity && ibs_secded_pkg::pos_valid(16'(syndrome), DATA_W);
  assign uncorrectable = (!parity && syndrome != '0) ||
      (parity && !ibs_secded_pkg::pos_valid(16'(syndrome), DATA_W));

endmodule
