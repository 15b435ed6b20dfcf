// Staging half-state table

module ibs_staging_table #(
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned LEVELS = 12
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              flush,
    input  logic [LEVELS-1:0] sweep_addr,
    input  logic              we,
    input  logic [LEVELS-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [LEVELS-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  logic sweeping;
  logic read_en;
  logic [LEVELS-1:0] read_addr;
  logic write_en;
  logic [LEVELS-1:0] write_addr;
  logic [WIDTH-1:0] write_data;

  // Every table keeps its own sweep flag and port registers, so that no flop drives the pins of
  // more than one macro bank. The keep attribute stops synthesis from merging the copies.
  (* keep *)
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      sweeping <= 1'b1;
    end else if (&sweep_addr) begin
      sweeping <= 1'b0;
    end
  end

  // Register the read request
  (* keep *)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_en <= 1'b0;
    end else begin
      read_en <= re;
    end
  end

  (* keep *)
  always_ff @(posedge clk) begin
    read_addr <= raddr;
  end

  // Register the write, the sweep first
  (* keep *)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_en <= 1'b0;
    end else begin
      write_en <= sweeping || we;
    end
  end

  (* keep *)
  always_ff @(posedge clk) begin
    write_addr <= sweeping ? sweep_addr : waddr;
    write_data <= sweeping ? '0 : wdata;
  end

  ibs_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(2 ** LEVELS)
  ) u_ram (
      .clk  (clk),
      .we   (write_en),
      .waddr(write_addr),
      .wdata(write_data),
      .re   (read_en),
      .raddr(read_addr),
      .rdata(rdata)
  );

endmodule
