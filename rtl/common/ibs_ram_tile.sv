// ASAP7 macro tiling

module ibs_ram_tile #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 1024,
    parameter bit ONE_PORT = 1'b0,
    parameter bit REG_WRITE = 1'b0,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  // Macro table
  localparam int unsigned MACROS = 12;
  localparam int unsigned FIRST_TWO_PORT = 9;
  localparam int unsigned MACRO_DEPTH[MACROS] = '{
      256,
      64,
      2048,
      128,
      256,
      256,
      64,
      64,
      64,
      128,
      64,
      32
  };
  localparam int unsigned MACRO_WIDTH[MACROS] = '{256, 256, 39, 64, 34, 32, 28, 25, 21, 64, 64, 46};

  // Footprint in square micrometres with a 2 um halo on every side, so that
  // many small macros are not preferred over a few large ones
  localparam int unsigned MACRO_FOOTPRINT[MACROS] = '{
      3278,
      1892,
      4151,
      530,
      595,
      569,
      186,
      171,
      145,
      465,
      396,
      210
  };

  // A macro index needs only the low bits of its integer argument.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned tiles(input int unsigned index);
    return ((WIDTH + MACRO_WIDTH[index] - 1) / MACRO_WIDTH[index]) *
        ((DEPTH + MACRO_DEPTH[index] - 1) / MACRO_DEPTH[index]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Pick the macro with the smallest total footprint
  function automatic int unsigned pick_macro();
    int unsigned best;
    best = ONE_PORT ? 0 : FIRST_TWO_PORT;
    for (int unsigned index = best + 1; index < MACROS; index++) begin
      if (tiles(index) * MACRO_FOOTPRINT[index] < tiles(best) * MACRO_FOOTPRINT[best]) begin
        best = index;
      end
    end
    return best;
  endfunction

  localparam int unsigned MACRO = pick_macro();
  localparam int unsigned MW = MACRO_WIDTH[MACRO];
  localparam int unsigned MD = MACRO_DEPTH[MACRO];
  localparam int unsigned MA = $clog2(MD);
  localparam int unsigned COLS = (WIDTH + MW - 1) / MW;
  localparam int unsigned ROWS = (DEPTH + MD - 1) / MD;
  localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;

  // Rows that share one copy of the write registers
  localparam int unsigned PIN_LIMIT = 16;
  localparam int unsigned GROUP_ROWS = COLS >= PIN_LIMIT ? 1 : PIN_LIMIT / COLS;
  localparam int unsigned GROUPS = REG_WRITE ? (ROWS + GROUP_ROWS - 1) / GROUP_ROWS : 1;

  if (REG_WRITE && ONE_PORT) begin : g_bad_reg_write
    $error("ibs_ram_tile: a registered write needs a macro with its own write port");
  end

  // Split addresses into macro row and word
  logic [MA-1:0] raddr_word;
  logic [ROW_W-1:0] raddr_row;

  if (ROWS > 1) begin : g_rows
    assign raddr_word = raddr[MA-1:0];
    assign raddr_row  = raddr[ADDR_W-1:MA];
  end else begin : g_one_row
    assign raddr_word = MA'(raddr);
    assign raddr_row  = '0;
  end

  // Remember which row was read
  logic [ROW_W-1:0] read_row;

  always_ff @(posedge clk) begin
    if (re) begin
      read_row <= raddr_row;
    end
  end

  // Write port of each group of rows
  logic group_we[GROUPS];
  logic [ADDR_W-1:0] group_waddr[GROUPS];
  logic [WIDTH-1:0] group_wdata[GROUPS];

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    // Give every group its own write registers, so that no net drives the pins of more
    // than about PIN_LIMIT macros. Keep them apart, or Yosys merges the copies.
    if (REG_WRITE) begin : g_reg
      (* keep *) logic we_r;
      (* keep *) logic [ADDR_W-1:0] waddr_r;
      (* keep *) logic [WIDTH-1:0] wdata_r;

      // The wrappers have no reset. we_r follows the user's reset write enable a cycle later.
      always_ff @(posedge clk) begin
        we_r <= we;
        waddr_r <= waddr;
        wdata_r <= wdata;
      end

      assign group_we[g] = we_r;
      assign group_waddr[g] = waddr_r;
      assign group_wdata[g] = wdata_r;
    end else begin : g_direct
      assign group_we[g] = we;
      assign group_waddr[g] = waddr;
      assign group_wdata[g] = wdata;
    end
  end

  // Forward the write that lands at the same edge as a read of its word
  logic forward_q;
  logic [WIDTH-1:0] forward_data;
  logic [WIDTH-1:0] macro_rdata;

  if (REG_WRITE) begin : g_forward
    logic pending_we;
    logic [ADDR_W-1:0] pending_waddr;
    logic [WIDTH-1:0] pending_wdata;

    always_ff @(posedge clk) begin
      pending_we <= we;
      pending_waddr <= waddr;
      pending_wdata <= wdata;
    end

    always_ff @(posedge clk) begin
      if (re) begin
        forward_q <= pending_we && pending_waddr == raddr;
      end
      if (re && pending_we && pending_waddr == raddr) begin
        forward_data <= pending_wdata;
      end
    end
  end else begin : g_no_forward
    assign forward_q = 1'b0;
    assign forward_data = '0;
  end

  // Pad columns of the last macro are written with zero and never read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [COLS*MW-1:0] row_rdata  [ROWS];
  logic [COLS*MW-1:0] rdata_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rdata_wide = row_rdata[read_row];
  assign macro_rdata = rdata_wide[WIDTH-1:0];
  assign rdata = forward_q ? forward_data : macro_rdata;

  // Macro array
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    localparam int unsigned GROUP = REG_WRITE ? r / GROUP_ROWS : 0;

    logic row_we;
    logic row_re;
    logic [MA-1:0] waddr_word;
    logic [COLS*MW-1:0] wdata_wide;

    assign wdata_wide = (COLS * MW)'(group_wdata[GROUP]);
    assign row_re = re && raddr_row == ROW_W'(r);

    if (ROWS > 1) begin : g_decode
      assign waddr_word = group_waddr[GROUP][MA-1:0];
      assign row_we = group_we[GROUP] && group_waddr[GROUP][ADDR_W-1:MA] == ROW_W'(r);
    end else begin : g_single
      assign waddr_word = MA'(group_waddr[GROUP]);
      assign row_we = group_we[GROUP];
    end

    for (genvar c = 0; c < COLS; c++) begin : g_col
      logic [MW-1:0] col_wdata;
      logic [MW-1:0] col_rdata;

      assign col_wdata = wdata_wide[c*MW+:MW];
      assign row_rdata[r][c*MW+:MW] = col_rdata;

      case (MACRO)
        0: begin : g_m
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_we || row_re),
              .we_in  (row_we),
              .addr_in(row_we ? waddr_word : raddr_word),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end
        1: begin : g_m
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_we || row_re),
              .we_in  (row_we),
              .addr_in(row_we ? waddr_word : raddr_word),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end
        2: begin : g_m
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_we || row_re),
              .we_in  (row_we),
              .addr_in(row_we ? waddr_word : raddr_word),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end
        3: begin : g_m
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_we || row_re),
              .we_in  (row_we),
              .addr_in(row_we ? waddr_word : raddr_word),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end
        4: begin : g_m
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (row_we || row_re),
              .we_in  (row_we),
              .addr_in(row_we ? waddr_word : raddr_word),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end
        5: begin : g_m
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_we || row_re),
              .we_in  (row_we),
              .addr_in(row_we ? waddr_word : raddr_word),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end
        6: begin : g_m
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (row_we || row_re),
              .we_in  (row_we),
              .addr_in(row_we ? waddr_word : raddr_word),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end
        7: begin : g_m
          fakeram7_64x25 u_macro (
              .clk    (clk),
              .ce_in  (row_we || row_re),
              .we_in  (row_we),
              .addr_in(row_we ? waddr_word : raddr_word),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end
        8: begin : g_m
          fakeram7_64x21 u_macro (
              .clk    (clk),
              .ce_in  (row_we || row_re),
              .we_in  (row_we),
              .addr_in(row_we ? waddr_word : raddr_word),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end
        9: begin : g_m
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_re),
              .wen_in   (row_we),
              .raddr_in (raddr_word),
              .waddr_in (waddr_word),
              .wdata_in (col_wdata),
              .wmask_in ('1),
              .rdata_out(col_rdata)
          );
        end
        10: begin : g_m
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_re),
              .wen_in   (row_we),
              .raddr_in (raddr_word),
              .waddr_in (waddr_word),
              .wdata_in (col_wdata),
              .wmask_in ('1),
              .rdata_out(col_rdata)
          );
        end
        default:
        begin : g_m
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_re),
              .wen_in   (row_we),
              .raddr_in (raddr_word),
              .waddr_in (waddr_word),
              .wdata_in (col_wdata),
              .wmask_in ('1),
              .rdata_out(col_rdata)
          );
        end
      endcase
    end
  end

endmodule
