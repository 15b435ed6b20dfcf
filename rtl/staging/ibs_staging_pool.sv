// Staging payload line pool

module ibs_staging_pool #(
    parameter  int unsigned LINES   = 32768,
    parameter  int unsigned SUPPLY  = 32,
    localparam int unsigned LINE_W  = $clog2(LINES),
    localparam int unsigned COUNT_W = LINE_W + 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          start,
           ibs_alloc_if.stg               alloc,
    input  logic                          ret_valid,
    input  logic            [ LINE_W-1:0] ret_line,
    input  logic                          check,
    output logic                          check_done,
    output logic                          lost,
    output logic            [COUNT_W-1:0] found,
    output logic                          ecc_corr,
    output logic                          ecc_uncorr,
    output logic                          idle
);
  import ibs_pkg::*;

  localparam int unsigned SUPPLY_PTR_W = $clog2(SUPPLY);
  localparam int unsigned SUPPLY_CNT_W = $clog2(SUPPLY + 1);
  localparam int unsigned FREE_CW_W = LINE_W + ibs_secded_pkg::chk_bits(LINE_W);

  // Three lines per list row, so that a row of 63 bits fills a 64-bit macro at full size
  localparam int unsigned PACK = 3;
  localparam int unsigned PACK_W = 2;
  localparam int unsigned ROW_W = PACK * FREE_CW_W;
  localparam int unsigned ROWS = (LINES + PACK - 1) / PACK;
  localparam int unsigned ROW_PTR_W = $clog2(ROWS);
  localparam int unsigned ROW_CNT_W = $clog2(ROWS + 1);

  // Register returned lines before they are encoded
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

  // Recycled lines pass a gather register, the list RAM and a scatter register, oldest first
  logic [PACK-1:0][FREE_CW_W-1:0] gather;
  logic [PACK_W-1:0] gather_count;
  logic [PACK_W-1:0] gather_base;
  logic [ROW_PTR_W-1:0] wr_ptr;
  logic [ROW_PTR_W-1:0] rd_ptr;
  logic [ROW_CNT_W-1:0] rows;
  logic row_write;
  logic row_read;
  logic row_valid;
  logic [PACK-1:0][FREE_CW_W-1:0] row_data;
  logic [PACK-1:0][FREE_CW_W-1:0] scatter;
  logic [PACK_W-1:0] scatter_count;
  logic load_scatter;

  // Fresh lines come from a counter until it is spent
  logic [COUNT_W-1:0] fresh;
  logic supply_room;
  logic advance;
  logic fetch_fresh;
  logic take_scatter;
  logic take_row;
  logic take_gather;
  logic fetch_list;
  logic list_q;
  logic fresh_q;
  logic [LINE_W-1:0] fresh_line_q;
  logic [FREE_CW_W-1:0] list_cw_q;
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
  assign advance = fresh == COUNT_W'(LINES) && supply_room;

  // Take from the scatter register, then the row read last, and from the gather register
  // only when nothing older is left. A full gather is being written and waits.
  assign take_scatter = advance && scatter_count != '0;
  assign take_row = advance && scatter_count == '0 && row_valid;
  assign take_gather = advance && scatter_count == '0 && !row_valid && rows == '0 &&
      gather_count != '0 && gather_count != PACK_W'(PACK);
  assign fetch_list = take_scatter || take_row || take_gather;

  // Refill the scatter register as it empties, and read the next row as the last one moves
  assign load_scatter = advance && row_valid && scatter_count <= PACK_W'(1);
  assign row_read = advance && rows != '0 && (!row_valid || load_scatter);
  assign row_write = gather_count == PACK_W'(PACK);

  // Slot that a returned line fills, after this cycle's write or take
  always_comb begin
    if (row_write) begin
      gather_base = '0;
    end else begin
      gather_base = gather_count - PACK_W'(take_gather);
    end
  end

  // Gather three lines into a row
  always_ff @(posedge clk) begin
    if (take_gather) begin
      for (int unsigned slot = 0; slot + 1 < PACK; slot++) begin
        gather[slot] <= gather[slot+1];
      end
    end
    if (ret_q) begin
      gather[gather_base] <= ret_cw;
    end
  end

  // Shift the scatter register, or load it from the row read
  always_ff @(posedge clk) begin
    if (load_scatter && scatter_count == '0) begin
      for (int unsigned slot = 0; slot + 1 < PACK; slot++) begin
        scatter[slot] <= row_data[slot+1];
      end
    end else if (load_scatter) begin
      scatter <= row_data;
    end else if (take_scatter) begin
      for (int unsigned slot = 0; slot + 1 < PACK; slot++) begin
        scatter[slot] <= scatter[slot+1];
      end
    end
  end

  // Pointers and occupancy
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      gather_count <= '0;
      wr_ptr <= '0;
      rd_ptr <= '0;
      rows <= '0;
      row_valid <= 1'b0;
      scatter_count <= '0;
      fresh <= '0;
      list_q <= 1'b0;
      fresh_q <= 1'b0;
    end else begin
      gather_count <= gather_base + PACK_W'(ret_q);
      if (row_write) begin
        wr_ptr <= wr_ptr == ROW_PTR_W'(ROWS - 1) ? '0 : wr_ptr + 1'b1;
      end
      if (row_read) begin
        rd_ptr <= rd_ptr == ROW_PTR_W'(ROWS - 1) ? '0 : rd_ptr + 1'b1;
      end
      rows <= rows + ROW_CNT_W'(row_write) - ROW_CNT_W'(row_read);
      if (row_read) begin
        row_valid <= 1'b1;
      end else if (load_scatter) begin
        row_valid <= 1'b0;
      end
      if (load_scatter) begin
        scatter_count <= scatter_count == '0 ? PACK_W'(PACK - 1) : PACK_W'(PACK);
      end else if (take_scatter) begin
        scatter_count <= scatter_count - 1'b1;
      end
      fresh   <= fresh + COUNT_W'(fetch_fresh);
      list_q  <= fetch_list;
      fresh_q <= fetch_fresh;
    end
  end

  always_ff @(posedge clk) begin
    fresh_line_q <= fresh[LINE_W-1:0];
  end

  // Hold the codeword taken for the supply
  always_ff @(posedge clk) begin
    if (take_scatter) begin
      list_cw_q <= scatter[0];
    end else if (take_row) begin
      list_cw_q <= row_data[0];
    end else if (take_gather) begin
      list_cw_q <= gather[0];
    end
  end

  // Register the row write in the macro tiles to avoid driving every row from one net
  ibs_ram_1r1w #(
      .WIDTH    (ROW_W),
      .DEPTH    (ROWS),
      .REG_WRITE(1'b1)
  ) u_list (
      .clk  (clk),
      .we   (row_write),
      .waddr(wr_ptr),
      .wdata(gather),
      .re   (row_read),
      .raddr(rd_ptr),
      .rdata(row_data)
  );

  ibs_secded_dec #(
      .DATA_W(LINE_W)
  ) u_dec (
      .cw           (list_cw_q),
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
  logic [COUNT_W-1:0] row_lines;
  logic [COUNT_W-1:0] held_lines;
  logic [COUNT_W-1:0] free_lines;

  assign row_lines = COUNT_W'(PACK) * (COUNT_W'(rows) + COUNT_W'(row_valid));
  assign held_lines = COUNT_W'(gather_count) + COUNT_W'(scatter_count) +
      COUNT_W'(supply_count) + COUNT_W'(fresh_q) + COUNT_W'(list_q);
  assign free_lines = COUNT_W'(LINES) - fresh + row_lines + held_lines;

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

  assign idle = !ret_q && !row_write && !list_q && !fresh_q;

endmodule
