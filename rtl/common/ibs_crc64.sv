// CRC-64/XZ of one entry

module ibs_crc64 #(
    parameter int unsigned BYTES = 64
) (
    input  logic [8*BYTES-1:0] data,
    output logic [       63:0] crc
);
  localparam int unsigned BITS = 8 * BYTES;

  // Collect the data bits that reach one output bit. A data bit adds the
  // polynomial at its own step, which then runs through the steps after it.
  function automatic logic [BITS-1:0] data_taps(logic [5:0] out_bit);
    logic [63:0] state;
    logic [BITS-1:0] taps;
    state = ibs_pkg::CRC64_POLY_REFL;
    for (int unsigned n = 0; n < BITS; n++) begin
      taps[BITS-1-n] = state[out_bit];
      state = (state >> 1) ^ (state[0] ? ibs_pkg::CRC64_POLY_REFL : 64'd0);
    end
    return taps;
  endfunction

  // Run the initial value through every step with zero data
  function automatic logic [63:0] init_term();
    logic [63:0] state;
    state = ibs_pkg::CRC64_INIT;
    for (int unsigned n = 0; n < BITS; n++) begin
      state = (state >> 1) ^ (state[0] ? ibs_pkg::CRC64_POLY_REFL : 64'd0);
    end
    return state ^ ibs_pkg::CRC64_XOROUT;
  endfunction

  localparam logic [63:0] INIT_TERM = init_term();

  // XOR each output bit over its taps as one balanced tree
  for (genvar k = 0; k < 64; k++) begin : g_bit
    localparam logic [BITS-1:0] TAPS = data_taps(6'(k));
    assign crc[k] = ^(data & TAPS) ^ INIT_TERM[k];
  end

endmodule
