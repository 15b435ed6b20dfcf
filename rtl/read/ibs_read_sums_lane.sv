// Entry CRC of one beat lane

module ibs_read_sums_lane
  import ibs_pkg::*;
#(
    parameter  int unsigned LANE   = 0,
    localparam int unsigned LANE_W = AXI_DATA_W / 4
) (
    input  logic              clk,
    input  logic [       1:0] esz,
    input  logic              pop,
    input  logic [LANE_W-1:0] pop_data,
    output logic [ CRC_W-1:0] part
);

  logic [LANE_W-1:0] data;
  logic [ CRC_W-1:0] crc16;
  logic [ CRC_W-1:0] part32;
  logic [ CRC_W-1:0] part64;

  // Register the lane of the beat
  always_ff @(posedge clk) begin
    if (pop) begin
      data <= pop_data;
    end
  end

  // CRC the lane alone and at its place in a 32- and a 64-byte entry
  ibs_crc64 #(
      .BYTES(16)
  ) u_crc16 (
      .data(data),
      .crc (crc16)
  );

  ibs_crc64 #(
      .BYTES(32)
  ) u_part32 (
      .data(256'(data) << (LANE_W * (LANE % 2))),
      .crc (part32)
  );

  ibs_crc64 #(
      .BYTES(64)
  ) u_part64 (
      .data(512'(data) << (LANE_W * LANE)),
      .crc (part64)
  );

  // Pick the part for the entry size
  always_ff @(posedge clk) begin
    case (esz)
      ESZ_16:  part <= crc16;
      ESZ_32:  part <= part32;
      default: part <= part64;
    endcase
  end

endmodule
