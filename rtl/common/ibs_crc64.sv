// CRC-64/XZ of one entry

module ibs_crc64 #(
    parameter int unsigned BYTES = 64
) (
    input  logic [8*BYTES-1:0] data,
    output logic [       63:0] crc
);

  // Reflected bitwise CRC, bit 0 of byte 0 first
  always_comb begin
    logic [63:0] state;
    state = ibs_pkg::CRC64_INIT;
    for (int unsigned i = 0; i < 8 * BYTES; i++) begin
      state = (state >> 1) ^ ((state[0] ^ data[i]) ? ibs_pkg::CRC64_POLY_REFL : 64'd0);
    end
    crc = state ^ ibs_pkg::CRC64_XOROUT;
  end

endmodule
