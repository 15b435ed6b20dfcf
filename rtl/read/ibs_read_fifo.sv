// Deep FIFO with a two-stage read

module ibs_read_fifo #(
    parameter  int unsigned WIDTH = 8,
    parameter  int unsigned DEPTH = 256,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push,
    input  logic [WIDTH-1:0] wdata,
    input  logic             pop,
    output logic [WIDTH-1:0] rdata,
    output logic             empty,
    output logic             drained
);

  // Four words held ahead cover the two-stage read. A queue of up to four words never enters
  // the table and keeps the timing of a flop FIFO.
  localparam int unsigned AHEAD = 4;
  localparam int unsigned AHEAD_W = $clog2(AHEAD + 1);

  logic [DEPTH-1:0][WIDTH-1:0] entries;
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [CNT_W-1:0] stored;
  logic store;
  logic bypass;
  logic fetch;
  logic fetch_q;
  logic [WIDTH-1:0] fetch_data;
  logic [AHEAD_W-1:0] ahead_count;

  // Pass a push straight on while nothing older is stored or on its way
  assign bypass  = push && stored == '0 && !fetch_q && 32'(ahead_count) - 32'(pop) < AHEAD;
  assign store   = push && !bypass;
  assign fetch   = stored != '0 && 32'(ahead_count) + 32'(fetch_q) - 32'(pop) < AHEAD;
  assign drained = stored == '0 && !fetch_q && empty;

  // Pointers and occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr  <= '0;
      rd_ptr  <= '0;
      stored  <= '0;
      fetch_q <= 1'b0;
    end else begin
      if (store) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (fetch) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      stored  <= stored + CNT_W'(store) - CNT_W'(fetch);
      fetch_q <= fetch;
    end
  end

  // Storage
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    always_ff @(posedge clk) begin
      if (store && wr_ptr == PTR_W'(entry)) begin
        entries[entry] <= wdata;
      end
    end
  end

  ibs_read_split #(
      .WIDTH(WIDTH),
      .COUNT(DEPTH)
  ) u_read (
      .clk    (clk),
      .entries(entries),
      .index  (rd_ptr),
      .value  (fetch_data)
  );

  // Unused FIFO status outputs are left open.
  /* verilator lint_off PINCONNECTEMPTY */
  ibs_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(AHEAD)
  ) u_ahead (
      .clk  (clk),
      .rst_n(rst_n),
      .push (bypass || fetch_q),
      .wdata(fetch_q ? fetch_data : wdata),
      .pop  (pop),
      .rdata(rdata),
      .full (),
      .empty(empty),
      .count(ahead_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
