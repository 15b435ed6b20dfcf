// Show-ahead line FIFO in a RAM wrapper

module ibs_out_ram_fifo #(
    parameter  int unsigned WIDTH = 576,
    parameter  int unsigned DEPTH = 32,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic             push,
    input  logic [WIDTH-1:0] wdata,
    output logic             full,
    input  logic             pop,
    output logic [WIDTH-1:0] rdata,
    output logic             valid,
    output logic             empty
);

  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [CNT_W-1:0] ram_count;
  logic read_issue;
  logic read_pending;
  logic [WIDTH-1:0] ram_rdata;
  logic [WIDTH-1:0] head;
  logic [WIDTH-1:0] second;
  logic [1:0] buf_count;

  assign full = ram_count == CNT_W'(DEPTH);
  assign valid = buf_count != 2'd0;
  assign rdata = head;
  assign empty = ram_count == '0 && !read_pending && buf_count == 2'd0;

  // Prefetch only while the two-entry output buffer can take the word
  assign read_issue = ram_count != '0 && (3'(buf_count) + 3'(read_pending) - 3'(pop)) <= 3'd1;

  ibs_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .we   (push),
      .waddr(wr_ptr),
      .wdata(wdata),
      .re   (read_issue),
      .raddr(rd_ptr),
      .rdata(ram_rdata)
  );

  // Track pointers and RAM occupancy
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      ram_count <= '0;
      read_pending <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (read_issue) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      ram_count <= ram_count + CNT_W'(push) - CNT_W'(read_issue);
      read_pending <= read_issue;
    end
  end

  // Fill the output buffer, head first
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      buf_count <= 2'd0;
    end else begin
      buf_count <= buf_count + 2'(read_pending) - 2'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      head <= second;
    end
    if (read_pending) begin
      if (buf_count == 2'd0 || (buf_count == 2'd1 && pop)) begin
        head <= ram_rdata;
      end else begin
        second <= ram_rdata;
      end
    end
  end

endmodule
