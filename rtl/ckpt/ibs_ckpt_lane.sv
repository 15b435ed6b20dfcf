// Checkpoint count table lane

module ibs_ckpt_lane #(
    parameter  int unsigned LINES   = 256,
    parameter  int unsigned COUNT_W = 32,
    localparam int unsigned LINE_W  = $clog2(LINES)
) (
    input logic clk,
    input logic rst_n,

    // Write port
    input logic we,
    input logic [LINE_W-1:0] waddr,
    input logic [COUNT_W-1:0] wdata,

    // Read port, data two cycles after the request
    input logic re,
    input logic [LINE_W-1:0] raddr,
    output logic [COUNT_W-1:0] rdata,
    output logic corrected,
    output logic uncorrectable
);

  localparam int unsigned CW_W = COUNT_W + ibs_secded_pkg::chk_bits(COUNT_W);

  logic [CW_W-1:0] write_cw;
  logic [CW_W-1:0] read_cw;
  logic request_re;
  logic [LINE_W-1:0] request_addr;

  // Register the read request in the lane. A request net shared by all lanes would drive the
  // address pins of every macro of the table. The keep attribute stops Yosys from merging the
  // equal registers of different lanes once the hierarchy is flattened.
  (* keep *)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_re <= 1'b0;
    end else begin
      request_re <= re;
    end
  end

  (* keep *)
  always_ff @(posedge clk) begin
    if (re) begin
      request_addr <= raddr;
    end
  end

  // Encode, store and correct
  ibs_secded_enc #(
      .DATA_W(COUNT_W)
  ) u_enc (
      .data(wdata),
      .cw  (write_cw)
  );

  ibs_ram_1r1w #(
      .WIDTH(CW_W),
      .DEPTH(LINES)
  ) u_ram (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(write_cw),
      .re   (request_re),
      .raddr(request_addr),
      .rdata(read_cw)
  );

  ibs_secded_dec #(
      .DATA_W(COUNT_W)
  ) u_dec (
      .cw(read_cw),
      .data(rdata),
      .corrected(corrected),
      .uncorrectable(uncorrectable)
  );

endmodule
