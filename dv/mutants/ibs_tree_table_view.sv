// Tree table as its readers see it

module ibs_tree_table_view #(
    parameter  int unsigned WIDTH  = 4,
    parameter  int unsigned DEPTH  = 8,
    parameter  int unsigned PORTS  = 2,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              clear,
    output logic                              clearing,
    input  logic                              we,
    input  logic [ ADDR_W-1:0]                waddr,
    input  logic [  WIDTH-1:0]                wdata,
    input  logic [  PORTS-1:0]                re,
    input  logic [  PORTS-1:0][ADDR_W-1:0]    raddr,
    output logic [  PORTS-1:0][ WIDTH-1:0]    rdata,
    output logic [  PORTS-1:0]                rbad
);

  logic [PORTS-1:0][WIDTH-1:0] table_rdata;
  logic used;

  ibs_tree_table #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .PORTS(PORTS)
  ) u_table (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .clearing(clearing),
      .we      (we),
      .waddr   (waddr),
      .wdata   (wdata),
      .re      (re),
      .raddr   (raddr),
      .rdata   (table_rdata),
      .rbad    (rbad)
  );

  // Hide the data of reads issued during the sweep, which no reader uses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used <= 1'b0;
    end else begin
      used <= !clearing;
    end
  end

  assign rdata = used ? table_rdata : '0;

endmodule
