// FIFO in RAM

module ibs_ram_fifo #(
    parameter  int unsigned WIDTH = 13,
    parameter  int unsigned DEPTH = 8192,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push,
    input  logic [WIDTH-1:0] wdata,
    input  logic             pop,
    output logic [WIDTH-1:0] rdata,
    output logic             full,
    output logic             empty,
    output logic             drained
);

  // Two words read ahead cover the RAM read latency, so a pop per cycle is sustained
  localparam int unsigned AHEAD = 2;
  localparam int unsigned AHEAD_W = $clog2(AHEAD + 1);

  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [CNT_W-1:0] ram_count;
  logic [CNT_W-1:0] total;
  logic fetch;
  logic fetch_q;
  logic [WIDTH-1:0] ram_rdata;
  logic [AHEAD_W-1:0] ahead_count;

  // Read ahead while the buffer has room for the word
  assign fetch = ram_count != '0 && 32'(ahead_count) + 32'(fetch_q) - 32'(pop) < AHEAD;
  assign full = total == CNT_W'(DEPTH);
  assign drained = total == '0;

  // Pointers and occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      ram_count <= '0;
      total <= '0;
      fetch_q <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (fetch) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      ram_count <= ram_count + CNT_W'(push) - CNT_W'(fetch);
      total <= total + CNT_W'(push) - CNT_W'(pop);
      fetch_q <= fetch;
    end
  end

  ibs_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .we   (push),
      .waddr(wr_ptr),
      .wdata(wdata),
      .re   (fetch),
      .raddr(rd_ptr),
      .rdata(ram_rdata)
  );

  // Unused FIFO status outputs are left open.
  /* verilator lint_off PINCONNECTEMPTY */
  ibs_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(AHEAD)
  ) u_ahead (
      .clk  (clk),
      .rst_n(rst_n),
      .push (fetch_q),
      .wdata(ram_rdata),
      .pop  (pop),
      .rdata(rdata),
      .full (),
      .empty(empty),
      .count(ahead_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
