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

  localparam int unsigned CW_W = COUNT_W + ibs_secded_pkg::chk_bits(COUNT_W);

  logic [LANES-1:0][CW_W-1:0] write_cw;
  logic [LANES-1:0][CW_W-1:0] read_cw;
  logic [LANES-1:0][COUNT_W-1:0] read_data;
  logic [LANES-1:0] lane_corrected;
  logic [LANES-1:0] lane_uncorrectable;
  logic [LANES-1:0] lane_re;
  logic [LANES-1:0][LINE_W-1:0] lane_raddr;
  logic request_pending;
  logic read_pending;
  logic [LINE_W-1:0] request_line;
  logic [LINE_W-1:0] read_line;

  // Register the read request once per lane. One shared request net would drive the address
  // pins of every macro of the table, so each lane gets its own copy, kept apart from the others
  // by the keep attribute, which stops Yosys from merging the equal registers.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_request
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        lane_re[lane] <= 1'b0;
      end else begin
        lane_re[lane] <= re;
      end
    end

    (* keep *)
    always_ff @(posedge clk) begin
      if (re) begin
        lane_raddr[lane] <= raddr;
      end
    end
  end

  // One RAM per lane, so lanes of different lines can be written in one cycle
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    ibs_secded_enc #(
        .DATA_W(COUNT_W)
    ) u_enc (
        .data(wdata[lane]),
        .cw  (write_cw[lane])
    );

    ibs_ram_1r1w #(
        .WIDTH(CW_W),
        .DEPTH(LINES)
    ) u_ram (
        .clk  (clk),
        .we   (we[lane]),
        .waddr(waddr[lane]),
        .wdata(write_cw[lane]),
        .re   (lane_re[lane]),
        .raddr(lane_raddr[lane]),
        .rdata(read_cw[lane])
    );

    ibs_secded_dec #(
        .DATA_W(COUNT_W)
    ) u_dec (
        .cw(read_cw[lane]),
        .data(read_data[lane]),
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
