// Two-port RAM wrapper, one read and one write port

module ibs_ram_1r1w #(
    parameter  int unsigned WIDTH     = 64,
    parameter  int unsigned DEPTH     = 1024,
    // Only the macro tiling registers the write, because the model has no fan-out to split.
    /* verilator lint_off UNUSEDPARAM */
    parameter  bit          REG_WRITE = 1'b0,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned ADDR_W    = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  // Map deep or large memories onto ASAP7 macros in the layout build
`ifdef IBS_ASAP7
  localparam int unsigned FLOP_DEPTH_MAX = 64;
  localparam int unsigned FLOP_BITS_MAX = 4096;

  // A flop table deeper than 64 words needs a read multiplexer wider than one stage allows at
  // 450 MHz, so it goes onto macros however few bits it holds.
  localparam bit USE_MACRO = DEPTH > FLOP_DEPTH_MAX || WIDTH * DEPTH > FLOP_BITS_MAX;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    ibs_ram_tile #(
        .WIDTH    (WIDTH),
        .DEPTH    (DEPTH),
        .ONE_PORT (1'b0),
        .REG_WRITE(REG_WRITE)
    ) u_tile (
        .clk  (clk),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata)
    );
  end else begin : g_model
    logic [WIDTH-1:0] mem[DEPTH];

    // Write port
    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
    end

    // Read port, old data on a same-address collision
    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem[raddr];
      end
    end
  end

endmodule
