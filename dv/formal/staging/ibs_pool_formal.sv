// Payload pool proof harness

module ibs_pool_formal #(
    parameter  int unsigned LINES  = 16,
    localparam int unsigned LINE_W = $clog2(LINES)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              start,
    input logic [       1:0] esz,
    input logic              take,
    input logic [       2:0] take_count,
    input logic              take_run,
    input logic              issue,
    input logic              ret_valid,
    input logic [LINE_W-1:0] ret_line
);
  import ibs_pkg::*;

  localparam int unsigned WAIT_BOUND = 8;
  localparam int unsigned PICK_AHEAD = 4;
  localparam int unsigned RUNS = 2;
  localparam int unsigned HELD_W = LINE_W + 1;
  localparam int unsigned CHARGE_W = LINE_W + 3;

  typedef logic [HELD_W-1:0] held_t;
  typedef logic [CHARGE_W-1:0] charge_t;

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
  logic [LINES-1:0] owner;
  logic [2:0] ahead;
  logic [2:0] unit;
  held_t held[RUNS];
  charge_t admit_count;
  charge_t admit_after;
  logic [1:0] dry_runs;
  logic take_dry;
  logic take_room;
  logic issue_ok;
  logic take_ok;
  logic ret_ok;
  logic [$clog2(LINES+1)-1:0] used;
  logic [3:0] wait_cycles;
  logic [3:0] dry_wait_cycles;

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  assign core_rst_n = rst_n && !init;

  // Chunk size in lines, fixed for a job
  always_ff @(posedge clk) begin
    if (!core_rst_n || start) begin
      unit <= esz == 2'd0 ? 3'd1 : esz == 2'd1 ? 3'd2 : 3'd4;
    end
  end

  // Admission count over two runs that both have chunks left, with no entries past their pop.
  // A run that holds no line is dry and is charged one chunk already.
  always_comb begin
    admit_count = '0;
    dry_runs = '0;
    for (int r = 0; r < RUNS; r++) begin
      admit_count += charge_t'(32'(held[r]) > 32'(unit) ? 32'(held[r]) : 32'(unit));
      dry_runs += 2'(held[r] == '0);
    end
  end

  // Charge of a take, nothing for a dry run
  always_comb begin
    automatic int unsigned now = 32'(held[take_run]) > 32'(unit) ? 32'(held[take_run]) : 32'(unit);
    automatic int unsigned next = 32'(held[take_run]) + 32'(take_count);
    next = next > 32'(unit) ? next : 32'(unit);
    admit_after = charge_t'(32'(admit_count) - now + next);
  end

  assign take_dry = held[take_run] == '0;
  assign take_room = 32'(admit_after) <= LINES;

  // The read side takes at most what is offered, one chunk of at most one unit per take into a
  // pick-ahead of four bursts, whose lines stay held until the burst is issued. A take needs
  // room unless its run is dry, which is how the dry FIFO is served while admission is full.
  // Only issued lines come back.
  assign issue_ok = issue && ahead != '0;
  assign take_ok = take && take_count != '0 && take_count <= unit &&
      6'(take_count) <= alloc_bus.count && (32'(ahead) < PICK_AHEAD || issue_ok) &&
      (take_dry || take_room);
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

  // Own record of the lines in use, their runs and those held by the pick-ahead. An issue hands
  // every burst of the pick-ahead to the bus at once, which keeps the harness small.
  always_ff @(posedge clk) begin
    if (!core_rst_n || start) begin
      in_use <= '0;
      ahead_lines <= '0;
      ahead <= '0;
      for (int r = 0; r < RUNS; r++) begin
        held[r] <= '0;
      end
    end else begin
      automatic logic [LINES-1:0] pending = issue_ok ? '0 : ahead_lines;
      automatic held_t count[RUNS];
      for (int r = 0; r < RUNS; r++) begin
        count[r] = held[r];
      end
      for (int k = 0; k < 4; k++) begin
        if (alloc_bus.take && k < int'(take_count)) begin
          in_use[alloc_bus.line[k][LINE_W-1:0]] <= 1'b1;
          owner[alloc_bus.line[k][LINE_W-1:0]] <= take_run;
          pending[alloc_bus.line[k][LINE_W-1:0]] = 1'b1;
        end
      end
      if (alloc_bus.take) begin
        count[take_run] += held_t'(take_count);
      end
      if (ret_ok) begin
        in_use[ret_line] <= 1'b0;
        count[owner[ret_line]] -= 1'b1;
      end
      ahead_lines <= pending;
      ahead <= issue_ok ? 3'(alloc_bus.take) : ahead + 3'(alloc_bus.take);
      for (int r = 0; r < RUNS; r++) begin
        held[r] <= count[r];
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

  // Count the cycles in which a dry run waits with room in the pick-ahead, fewer than one
  // chunk of lines is offered and none is taken
  always_ff @(posedge clk) begin
    if (!core_rst_n || start || alloc_bus.take || dry_runs == '0 || 32'(ahead) >= PICK_AHEAD ||
        alloc_bus.count >= 6'(unit)) begin
      dry_wait_cycles <= '0;
    end else if (dry_wait_cycles != '1) begin
      dry_wait_cycles <= dry_wait_cycles + 1'b1;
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

  // Admission never passes the pool, the lines in use leave one chunk free for every dry run,
  // and a dry run finds its chunk offered within the bound
  always @(posedge clk) begin
    if (core_rst_n && !start) begin
      assert (32'(admit_count) <= LINES);
      assert (32'(used) + 32'(dry_runs) * 32'(unit) <= 32'(admit_count));
      assert (32'(dry_wait_cycles) <= WAIT_BOUND);
    end
  end

endmodule
