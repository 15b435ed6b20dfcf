// Staging payload line pool

module ibs_staging_pool #(
    parameter  int unsigned LINES  = 32768,
    parameter  int unsigned SUPPLY = 32,
    localparam int unsigned LINE_W = $clog2(LINES),
    localparam int unsigned COUNT_W  = LINE_W + 1
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                start,
           ibs_alloc_if.stg                     alloc,
    input  logic                                ret_valid,
    input  logic [                LINE_W-1:0]   ret_line,
    input  logic                                check,
    output logic                                check_done,
    output logic                                lost,
    output logic [                 COUNT_W-1:0]   found,
    output logic                                ecc_corr,
    output logic                                ecc_uncorr,
    output logic                                idle
);
  import ibs_pkg::*;

  localparam int unsigned SUPPLY_PTR_W = $clog2(SUPPLY);
  localparam int unsigned SUPPLY_CNT_W = $clog2(SUPPLY + 1);
  localparam int unsigned FREE_CW_W = LINE_W + ibs_secded_pkg::chk_bits(LINE_W);

  // Register returned lines before the list write
  logic ret_q;
  logic [LINE_W-1:0] ret_line_q;
  logic [FREE_CW_W-1:0] ret_cw;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      ret_q <= 1'b0;
    end else begin
      ret_q <= ret_valid;
    end
  end

  always_ff @(posedge clk) begin
    ret_line_q <= ret_line;
  end

  ibs_secded_enc #(
      .DATA_W(LINE_W)
  ) u_enc (
      .data(ret_line_q),
      .cw  (ret_cw)
  );

  // Recycled lines in a FIFO, fresh lines from a counter
  logic [LINE_W-1:0] wr_ptr;
  logic [LINE_W-1:0] rd_ptr;
  logic [COUNT_W-1:0] stored;
  logic [COUNT_W-1:0] fresh;
  logic supply_room;
  logic fetch_fresh;
  logic fetch_list;
  logic list_q;
  logic fresh_q;
  logic [LINE_W-1:0] fresh_line_q;
  logic [FREE_CW_W-1:0] list_cw;
  logic [LINE_W-1:0] list_line;
  logic list_corr;
  logic list_uncorr;

  logic [SUPPLY-1:0][LINE_W-1:0] supply;
  logic [SUPPLY_PTR_W-1:0] supply_rd;
  logic [SUPPLY_PTR_W-1:0] supply_wr;
  logic [SUPPLY_CNT_W-1:0] supply_count;
  logic [SUPPLY_CNT_W-1:0] supply_next;
  logic push;
  logic [LINE_W-1:0] push_line;

  // Fetch one line per cycle while the supply, with the line in flight, has room
  assign supply_room = 32'(supply_count) + 32'(list_q) + 32'(fresh_q) < SUPPLY;
  assign fetch_fresh = fresh != COUNT_W'(LINES) && supply_room;
  assign fetch_list = fresh == COUNT_W'(LINES) && stored != '0 && supply_room;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      wr_ptr  <= '0;
      rd_ptr  <= '0;
      stored  <= '0;
      fresh   <= '0;
      list_q  <= 1'b0;
      fresh_q <= 1'b0;
    end else begin
      if (ret_q) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (fetch_list) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      stored  <= stored + COUNT_W'(ret_q) - COUNT_W'(fetch_list);
      fresh   <= fresh + COUNT_W'(fetch_fresh);
      list_q  <= fetch_list;
      fresh_q <= fetch_fresh;
    end
  end

  always_ff @(posedge clk) begin
    fresh_line_q <= fresh[LINE_W-1:0];
  end

  ibs_ram_1r1w #(
      .WIDTH(FREE_CW_W),
      .DEPTH(LINES)
  ) u_list (
      .clk  (clk),
      .we   (ret_q),
      .waddr(wr_ptr),
      .wdata(ret_cw),
      .re   (fetch_list),
      .raddr(rd_ptr),
      .rdata(list_cw)
  );

  ibs_secded_dec #(
      .DATA_W(LINE_W)
  ) u_dec (
      .cw           (list_cw),
      .data         (list_line),
      .corrected    (list_corr),
      .uncorrectable(list_uncorr)
  );

  // An uncorrectable word is not handed out
  assign push = fresh_q || (list_q && !list_uncorr);
  assign push_line = fresh_q ? fresh_line_q : list_line;
  assign supply_next = supply_count + SUPPLY_CNT_W'(push) -
      (alloc.take ? SUPPLY_CNT_W'(alloc.take_count) : '0);

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      supply_rd <= '0;
      supply_wr <= '0;
      supply_count <= '0;
      ecc_corr <= 1'b0;
      ecc_uncorr <= 1'b0;
    end else begin
      if (push) begin
        supply_wr <= supply_wr + 1'b1;
      end
      if (alloc.take) begin
        supply_rd <= supply_rd + SUPPLY_PTR_W'(alloc.take_count);
      end
      supply_count <= supply_next;
      ecc_corr <= list_q && list_corr;
      ecc_uncorr <= list_q && list_uncorr;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      supply[supply_wr] <= push_line;
    end
  end

  // Offer the four oldest lines
  assign alloc.count = 6'(supply_count);

  for (genvar k = 0; k < 4; k++) begin : g_offer
    assign alloc.line[k] = PTAG_LINE_W'(supply[supply_rd+SUPPLY_PTR_W'(k)]);
  end

  // Count the free lines once the drained job has returned them all
  logic [COUNT_W-1:0] free_lines;

  assign free_lines = COUNT_W'(LINES) - fresh + stored + COUNT_W'(supply_count) + COUNT_W'(fresh_q) +
      COUNT_W'(list_q);

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      check_done <= 1'b0;
      lost <= 1'b0;
      found <= '0;
    end else if (check && !check_done && !ret_q && !ret_valid) begin
      check_done <= 1'b1;
      lost <= free_lines != COUNT_W'(LINES);
      found <= free_lines;
    end
  end

  assign idle = !ret_q && !list_q && !fresh_q;

endmodule
