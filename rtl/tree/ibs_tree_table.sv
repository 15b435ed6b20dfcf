// Tree state table

module ibs_tree_table #(
    parameter  int unsigned             WIDTH     = 4,
    parameter  int unsigned             DEPTH     = 512,
    parameter  int unsigned             PORTS     = 2,
    parameter  bit          [PORTS-1:0] FORWARD   = '1,
    parameter  bit                      REG_WRITE = 1'b0,
    localparam int unsigned             ADDR_W    = $clog2(DEPTH)
) (
    input  logic clk,
    input  logic rst_n,
    input  logic clear,
    output logic clearing,

    // Write port
    input logic              we,
    input logic [ADDR_W-1:0] waddr,
    input logic [ WIDTH-1:0] wdata,

    // Read ports, answered one cycle later
    input  logic [PORTS-1:0]             re,
    input  logic [PORTS-1:0][ADDR_W-1:0] raddr,
    output logic [PORTS-1:0][ WIDTH-1:0] rdata,
    output logic [PORTS-1:0]             rbad
);

  localparam int unsigned WORD_W = WIDTH + 1;

  logic ram_we;
  logic [ADDR_W-1:0] ram_waddr;
  logic [WORD_W-1:0] ram_wdata;
  logic [WORD_W-1:0] ram_rdata[PORTS];

  // Sweep every word to zero after reset and flush
  logic [ADDR_W-1:0] sweep_addr;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      clearing   <= 1'b1;
      sweep_addr <= '0;
    end else if (clearing) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (sweep_addr == ADDR_W'(DEPTH - 1)) begin
        clearing <= 1'b0;
      end
    end
  end

  // Give the sweep the write port
  always_comb begin
    if (clearing) begin
      ram_we = 1'b1;
      ram_waddr = sweep_addr;
      ram_wdata = '0;
    end else begin
      ram_we = we;
      ram_waddr = waddr;
      ram_wdata = {^wdata, wdata};
    end
  end

  // Keep one copy per read port
  for (genvar p = 0; p < PORTS; p++) begin : g_copy
    logic copy_we;
    logic [ADDR_W-1:0] copy_waddr;
    logic [WORD_W-1:0] copy_wdata;

    // Give every copy its own write registers, so no net drives the pins of more than one copy
    if (REG_WRITE) begin : g_reg
      (* keep *) logic we_r;
      (* keep *) logic [ADDR_W-1:0] waddr_r;
      (* keep *) logic [WORD_W-1:0] wdata_r;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          we_r <= 1'b0;
        end else begin
          we_r <= ram_we;
        end
      end

      always_ff @(posedge clk) begin
        waddr_r <= ram_waddr;
        wdata_r <= ram_wdata;
      end

      assign copy_we = we_r;
      assign copy_waddr = waddr_r;
      assign copy_wdata = wdata_r;
    end else begin : g_direct
      assign copy_we = ram_we;
      assign copy_waddr = ram_waddr;
      assign copy_wdata = ram_wdata;
    end

    ibs_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk  (clk),
        .we   (copy_we),
        .waddr(copy_waddr),
        .wdata(copy_wdata),
        .re   (re[p]),
        .raddr(raddr[p]),
        .rdata(ram_rdata[p])
    );
  end

  // Register the writes that a read cannot see yet: the one of its own cycle, and with
  // registered writes also the one of the cycle before
  logic we_q;
  logic [ADDR_W-1:0] waddr_q;
  logic [WIDTH-1:0] wdata_q;
  logic we_late;
  logic [ADDR_W-1:0] waddr_late;
  logic [WIDTH-1:0] wdata_late;
  logic swept_q;
  logic [PORTS-1:0] check_q;
  logic [PORTS-1:0][ADDR_W-1:0] raddr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      we_q <= 1'b0;
      waddr_q <= '0;
      wdata_q <= '0;
      we_late <= 1'b0;
      waddr_late <= '0;
      wdata_late <= '0;
      swept_q <= 1'b0;
      check_q <= '0;
      raddr_q <= '0;
    end else begin
      we_q <= ram_we;
      waddr_q <= ram_waddr;
      wdata_q <= ram_wdata[WIDTH-1:0];
      we_late <= REG_WRITE && we_q;
      waddr_late <= waddr_q;
      wdata_late <= wdata_q;
      swept_q <= clearing;
      check_q <= clearing || REG_WRITE && swept_q ? '0 : re;
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (re[p]) begin
          raddr_q[p] <= raddr[p];
        end
      end
    end
  end

  // Forward the writes in flight, newest first, and check parity of the stored word. With
  // registered writes the last swept word is still being written in the first cycle after the
  // sweep, so reads issued then are not checked.
  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (FORWARD[p] && we_q && waddr_q == raddr_q[p]) begin
        rdata[p] = wdata_q;
      end else if (FORWARD[p] && we_late && waddr_late == raddr_q[p]) begin
        rdata[p] = wdata_late;
      end else begin
        rdata[p] = ram_rdata[p][WIDTH-1:0];
      end
      rbad[p] = check_q[p] && ^ram_rdata[p];
    end
  end

endmodule
