// Single-port RAM wrapper

module ibs_ram_1rw #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 1024,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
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
        .WIDTH   (WIDTH),
        .DEPTH   (DEPTH),
        .ONE_PORT(1'b1)
    ) u_tile (
        .clk  (clk),
        .we   (en && we),
        .waddr(addr),
        .wdata(wdata),
        .re   (en && !we),
        .raddr(addr),
        .rdata(rdata)
    );
  end else begin : g_model
    logic [WIDTH-1:0] mem[DEPTH];

    // Read or write one word
    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end
  end

endmodule
