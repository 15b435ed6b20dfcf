// Checkpoint count table

module ibs_ckpt_table #(
    parameter  int unsigned LINES   = 256,
    parameter  int unsigned LANES   = 16,
    localparam int unsigned LINE_W  = $clog2(LINES),
    localparam int unsigned COUNT_W = 32
) (
    input logic clk,
    input logic rst_n,

    // Lane writes, each lane with its own line
    input logic [LANES-1:0] we,
    input logic [LANES-1:0][LINE_W-1:0] waddr,
    input logic [LANES-1:0][COUNT_W-1:0] wdata,

    // Line reads, data three cycles after the request
    input logic re,
    input logic [LINE_W-1:0] raddr,
    output logic rvalid,
    output logic [LINE_W-1:0] rline,
    output logic [LANES-1:0][COUNT_W-1:0] rdata,
    output logic corrected,
    output logic uncorrectable
);

  logic [LANES-1:0][COUNT_W-1:0] read_data;
  logic [LANES-1:0] lane_corrected;
  logic [LANES-1:0] lane_uncorrectable;
  logic request_pending;
  logic read_pending;
  logic [LINE_W-1:0] request_line;
  logic [LINE_W-1:0] read_line;

  // One RAM per lane, so lanes of different lines can be written in one cycle
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    ibs_ckpt_lane #(
        .LINES  (LINES),
        .COUNT_W(COUNT_W)
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .we(we[lane]),
        .waddr(waddr[lane]),
        .wdata(wdata[lane]),
        .re(re),
        .raddr(raddr),
        .rdata(read_data[lane]),
        .corrected(lane_corrected[lane]),
        .uncorrectable(lane_uncorrectable[lane])
    );
  end

  // Register the corrected line
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_pending <= 1'b0;
      read_pending <= 1'b0;
      rvalid <= 1'b0;
    end else begin
      request_pending <= re;
      read_pending <= request_pending;
      rvalid <= read_pending;
    end
  end

  always_ff @(posedge clk) begin
    if (re) begin
      request_line <= raddr;
    end
    if (request_pending) begin
      read_line <= request_line;
    end
    if (read_pending) begin
      rline <= read_line;
      rdata <= read_data;
      corrected <= |lane_corrected;
      uncorrectable <= |lane_uncorrectable;
    end
  end

endmodule
