// Payload pool proof harness

module ibs_pool_formal #(
    parameter  int unsigned LINES  = 16,
    localparam int unsigned LINE_W = $clog2(LINES)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              start,
    input logic              take,
    input logic [       2:0] take_count,
    input logic              issue,
    input logic              ret_valid,
    input logic [LINE_W-1:0] ret_line
);
  import ibs_pkg::*;

  localparam int unsigned WAIT_BOUND = 8;
  localparam int unsigned PICK_AHEAD = 4;

  // The proof needs a known first cycle, which only this harness may rely on.
  /* verilator lint_off PROCASSINIT */
  logic init = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic core_rst_n;

  ibs_alloc_if alloc_bus ();

  // Only allocation and returns matter to the properties.
  /* verilator lint_off UNUSEDSIGNAL */
  logic check_done;
  logic lost;
  logic [LINE_W:0] found;
  logic ecc_corr;
  logic ecc_uncorr;
  logic idle;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [LINES-1:0] in_use;
  logic [LINES-1:0] ahead_lines;
  logic [2:0] ahead;
  logic issue_ok;
  logic take_ok;
  logic ret_ok;
  logic [$clog2(LINES+1)-1:0] used;
  logic [3:0] wait_cycles;

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  assign core_rst_n = rst_n && !init;

  // The read side takes at most what is offered, one burst per take into a pick-ahead of four
  // bursts, whose lines stay held until the burst is issued. Only issued lines come back.
  assign issue_ok = issue && ahead != '0;
  assign take_ok = take && take_count != '0 && take_count <= 3'd4 &&
      6'(take_count) <= alloc_bus.count && (32'(ahead) < PICK_AHEAD || issue_ok);
  assign ret_ok = ret_valid && in_use[ret_line] && !ahead_lines[ret_line] && !start;
  assign alloc_bus.take = take_ok && !start;
  assign alloc_bus.take_count = take_count;

  ibs_staging_pool #(
      .LINES (LINES),
      .SUPPLY(8)
  ) u_dut (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .start     (start),
      .alloc     (alloc_bus.stg),
      .ret_valid (ret_ok),
      .ret_line  (ret_line),
      .check     (1'b0),
      .check_done(check_done),
      .lost      (lost),
      .found     (found),
      .ecc_corr  (ecc_corr),
      .ecc_uncorr(ecc_uncorr),
      .idle      (idle)
  );

  // Own record of the lines in use and of those held by the pick-ahead. An issue hands every
  // burst of the pick-ahead to the bus at once, which keeps the harness small.
  always_ff @(posedge clk) begin
    if (!core_rst_n || start) begin
      in_use <= '0;
      ahead_lines <= '0;
      ahead <= '0;
    end else begin
      automatic logic [LINES-1:0] held = issue_ok ? '0 : ahead_lines;
      for (int k = 0; k < 4; k++) begin
        if (alloc_bus.take && k < int'(take_count)) begin
          in_use[alloc_bus.line[k][LINE_W-1:0]] <= 1'b1;
          held[alloc_bus.line[k][LINE_W-1:0]] = 1'b1;
        end
      end
      ahead_lines <= held;
      ahead <= issue_ok ? 3'(alloc_bus.take) : ahead + 3'(alloc_bus.take);
      if (ret_ok) begin
        in_use[ret_line] <= 1'b0;
      end
    end
  end

  always_comb begin
    used = '0;
    for (int l = 0; l < LINES; l++) begin
      used = used + $bits(used)'(in_use[l]);
    end
  end

  // Count the cycles in which four lines are free, fewer are offered and none is taken
  always_ff @(posedge clk) begin
    if (!core_rst_n || start || alloc_bus.take || alloc_bus.count >= 6'd4 ||
        32'(used) + 4 > LINES) begin
      wait_cycles <= '0;
    end else if (wait_cycles != '1) begin
      wait_cycles <= wait_cycles + 1'b1;
    end
  end

  // No line is handed out while in use, nor twice in one take, and a chunk's four lines are
  // offered within the bound whenever the pool holds them and nothing else is taken
  always @(posedge clk) begin
    if (core_rst_n && !start && alloc_bus.take) begin
      for (int k = 0; k < 4; k++) begin
        if (k < int'(take_count)) begin
          assert (!in_use[alloc_bus.line[k][LINE_W-1:0]]);
          for (int j = 0; j < k; j++) begin
            assert (alloc_bus.line[j] != alloc_bus.line[k]);
          end
        end
      end
    end
    if (core_rst_n) begin
      assert (32'(wait_cycles) <= WAIT_BOUND);
      assert (32'(ahead) <= PICK_AHEAD);
      assert ((ahead_lines & ~in_use) == '0);
    end
  end

endmodule
