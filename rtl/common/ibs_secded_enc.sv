// SECDED encoder

module ibs_secded_enc #(
    parameter int unsigned DATA_W = 128,
    localparam int unsigned CHK_W = ibs_secded_pkg::chk_bits(DATA_W),
    localparam int unsigned CW_W = DATA_W + CHK_W
) (
    input  logic [DATA_W-1:0] data,
    output logic [  CW_W-1:0] cw
);

  localparam ibs_secded_pkg::pos_table_t POS = ibs_secded_pkg::pos_table();

  logic [CHK_W-2:0] hamming;
  logic overall;

  // Hamming bits over the data positions
  always_comb begin
    hamming = '0;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      hamming ^= data[i] ? (CHK_W - 1)'(POS[i]) : '0;
    end
    overall = ^{hamming, data};
  end

  assign cw = {overall, hamming, data};

endmodule
