// Leaf placement testbench

module tb_rf_place #(
    parameter int unsigned LEVELS = 12
);
  import ibs_pkg::*;

  localparam int unsigned KEY_W = 132;
  localparam int unsigned WAYS = 16;
  localparam int unsigned LANE_W = LEVELS - 1;
  localparam int unsigned GRP_W = LEVELS - 3;
  localparam int unsigned HALF_LEAVES = 2 ** LANE_W;
  localparam int unsigned LOC_W = PTAG_LINE_W + PTAG_POS_W;
  localparam int unsigned TRIALS = 40;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic stop = 1'b0;
  logic sweep_go = 1'b0;
  logic [1:0][LANE_W:0] used_lanes = '0;
  logic sweeping;
  logic [LANE_W:0] short_lanes = '0;
  logic in_valid = 1'b0;
  logic [WAYS-1:0][KEY_W-1:0] in_key = '0;
  logic [WAYS-1:0][LOC_W-1:0] in_loc = '0;
  logic [1:0] in_tile = '0;
  logic [GRP_W-1:0] in_group = '0;
  logic [4:0] in_count = '0;
  logic in_last_all = 1'b0;
  logic in_next_short = 1'b0;
  logic busy;
  logic wr_valid;
  logic [LEVELS-1:0] wr_run;
  logic wr_half;
  logic [3:0][KEY_W-1:0] wr_key;
  logic [3:0][TAG_W-1:0] wr_tag;
  logic avail_valid;
  logic [LEVELS-1:0] avail_run;
  logic [2:0] avail_first;
  logic [2:0] avail_count;
  logic avail_last;
  logic avail_eot;

  always #5 clk = !clk;

  ibs_rf_place_wrap #(
      .LEVELS(LEVELS),
      .KEY_W (KEY_W)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .stop         (stop),
      .sweep_go     (sweep_go),
      .used_lanes   (used_lanes),
      .sweeping     (sweeping),
      .short_lanes  (short_lanes),
      .in_valid     (in_valid),
      .in_key       (in_key),
      .in_loc       (in_loc),
      .in_tile      (in_tile),
      .in_group     (in_group),
      .in_count     (in_count),
      .in_last_all  (in_last_all),
      .in_next_short(in_next_short),
      .busy         (busy),
      .wr_valid     (wr_valid),
      .wr_run       (wr_run),
      .wr_half      (wr_half),
      .wr_key       (wr_key),
      .wr_tag       (wr_tag),
      .avail_valid  (avail_valid),
      .avail_run    (avail_run),
      .avail_first  (avail_first),
      .avail_count  (avail_count),
      .avail_last   (avail_last),
      .avail_eot    (avail_eot)
  );

  longint now = 0;
  int errors = 0;

  // Announcements and writes seen
  int empty_leaves[$];
  longint empty_times[$];
  int placed_leaves[$];
  int placed_counts[$];
  int written_leaves[$];
  logic [KEY_W-1:0] written_keys[$];
  longint stop_at = -1;
  int empties_after_stop;

  function automatic void fail(string text);
    errors++;
    if (errors < 20) $display("ERROR %0d: %s", now, text);
  endfunction

  // Record the outputs and the first cycle in which the unit sees the stop
  always @(posedge clk) begin
    now <= now + 1;
    if (stop && stop_at < 0) stop_at = now;
    if (rst_n && avail_valid) begin
      if (avail_count == '0) begin
        if (!avail_last || avail_eot || avail_first != '0) begin
          fail($sformatf("empty leaf %0d with first %0d last %0b eot %0b", avail_run, avail_first,
                         avail_last, avail_eot));
        end
        empty_leaves.push_back(int'(avail_run));
        empty_times.push_back(now);
        if (stop_at >= 0 && now > stop_at) empties_after_stop++;
      end else begin
        placed_leaves.push_back(int'(avail_run));
        placed_counts.push_back(int'(avail_count));
      end
    end
    if (rst_n && wr_valid) begin
      if (sweeping) fail("leaf write during the sweep");
      written_leaves.push_back(int'(wr_run));
      for (int i = 0; i < 4; i++) written_keys.push_back(wr_key[i]);
    end
  end

  function automatic void clear_seen();
    empty_leaves.delete();
    empty_times.delete();
    placed_leaves.delete();
    placed_counts.delete();
    written_leaves.delete();
    written_keys.delete();
    stop_at = -1;
    empties_after_stop = 0;
  endfunction

  // Leaves of both halves past the lanes that a tile reaches, in sweep order
  function automatic void expected_sweep(int used[2], ref int leaves[$]);
    leaves.delete();
    for (int h = 0; h < 2; h++) begin
      for (int lane = used[h]; lane < int'(HALF_LEAVES); lane++) begin
        leaves.push_back(h * HALF_LEAVES + lane);
      end
    end
  endfunction

  // Compare the empty announcements with the expected sweep or with its start
  function automatic void check_sweep(int used[2], bit whole, string name);
    int leaves[$];
    expected_sweep(used, leaves);
    if (whole && empty_leaves.size() != leaves.size()) begin
      fail($sformatf("%s: %0d empty leaves, expected %0d", name, empty_leaves.size(),
                     leaves.size()));
    end
    if (empty_leaves.size() > leaves.size()) begin
      fail($sformatf("%s: %0d empty leaves, more than the %0d unreached", name,
                     empty_leaves.size(), leaves.size()));
    end
    foreach (empty_leaves[i]) begin
      if (i < leaves.size() && empty_leaves[i] != leaves[i]) begin
        fail($sformatf("%s: empty leaf %0d is %0d, expected %0d", name, i, empty_leaves[i],
                       leaves[i]));
        break;
      end
      if (i > 0 && empty_leaves[i] / HALF_LEAVES == empty_leaves[i-1] / HALF_LEAVES &&
          empty_times[i] != empty_times[i-1] + 1) begin
        fail($sformatf("%s: empty leaf %0d follows the one before after %0d cycles", name,
                       empty_leaves[i], empty_times[i] - empty_times[i-1]));
        break;
      end
    end
  endfunction

  // Start a sweep, holding the used lanes for its whole length as the former does
  task automatic start_sweep(int used[2]);
    used_lanes[0] <= (LANE_W + 1)'(used[0]);
    used_lanes[1] <= (LANE_W + 1)'(used[1]);
    @(posedge clk);
    sweep_go <= 1'b1;
    @(posedge clk);
    sweep_go <= 1'b0;
  endtask

  task automatic wait_idle(int limit, string name);
    int cycles = 0;
    @(posedge clk);
    while ((sweeping || busy) && cycles < limit) begin
      @(posedge clk);
      cycles++;
    end
    if (sweeping || busy) fail($sformatf("%s: still busy after %0d cycles", name, limit));
  endtask

  // End a job as the engine does, with stop still high in the flush cycle
  task automatic flush_job();
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    stop  <= 1'b0;
    @(posedge clk);
  endtask

  // Sweep without a stop
  task automatic whole_sweep(int used[2]);
    string name = $sformatf("sweep after lanes %0d and %0d", used[0], used[1]);
    clear_seen();
    start_sweep(used);
    wait_idle(2 * HALF_LEAVES + 8, name);
    check_sweep(used, 1, name);
    $display("%s: %0d empty leaves", name, empty_leaves.size());
  endtask

  // Stop a sweep a number of cycles after the unit takes sweep_go, or one cycle before it for -1
  task automatic stopped_sweep(int used[2], int delay);
    string name = $sformatf("stop %0d cycles after sweep_go, lanes %0d and %0d", delay, used[0],
                            used[1]);
    int announced;
    if (delay < 0) name = $sformatf("stop a cycle before sweep_go, lanes %0d and %0d", used[0], used[1]);
    clear_seen();
    used_lanes[0] <= (LANE_W + 1)'(used[0]);
    used_lanes[1] <= (LANE_W + 1)'(used[1]);
    if (delay < 0) stop <= 1'b1;
    @(posedge clk);
    sweep_go <= 1'b1;
    if (delay == 0) stop <= 1'b1;
    @(posedge clk);
    sweep_go <= 1'b0;
    if (delay > 0) begin
      repeat (delay - 1) @(posedge clk);
      stop <= 1'b1;
      @(posedge clk);
    end

    // The unit must drop sweeping at once and go idle after the announcement in flight. A stop
    // set ahead of sweep_go was seen a cycle earlier, so it skips the wait.
    if (delay >= 0) @(posedge clk);
    if (sweeping) fail($sformatf("%s: sweeping one cycle after the stop", name));
    @(posedge clk);
    if (busy) fail($sformatf("%s: busy two cycles after the stop", name));
    repeat (4) @(posedge clk);
    if (empties_after_stop > 1) begin
      fail($sformatf("%s: %0d empty leaves after the stop", name, empties_after_stop));
    end
    check_sweep(used, 0, name);

    // A sweep_go while the job is stopped starts nothing
    sweep_go <= 1'b1;
    @(posedge clk);
    sweep_go <= 1'b0;
    announced = empty_leaves.size();
    repeat (8) @(posedge clk);
    if (sweeping || empty_leaves.size() != announced) begin
      fail($sformatf("%s: swept while stopped", name));
    end
    if (sweeping || busy) fail($sformatf("%s: not idle at the flush", name));
    $display("%s: %0d empty leaves, %0d after the stop", name, empty_leaves.size(),
             empties_after_stop);
    flush_job();
  endtask

  // A sorted group sent while the job is stopped is still written and announced
  task automatic stopped_group(int count);
    string name = $sformatf("group of %0d entries after a stop", count);
    int leaves = (count + 3) / 4;
    logic [1:0] tile = 2'($urandom);
    logic [GRP_W-1:0] group = GRP_W'($urandom);
    clear_seen();
    stop <= 1'b1;
    @(posedge clk);
    for (int i = 0; i < int'(WAYS); i++) in_key[i] <= {$urandom, $urandom, $urandom, $urandom, $urandom};
    in_loc <= '0;
    in_tile <= tile;
    in_group <= group;
    in_count <= 5'(count);
    in_valid <= 1'b1;
    @(posedge clk);
    in_valid <= 1'b0;
    wait_idle(16, name);
    if (written_leaves.size() != leaves || placed_leaves.size() != leaves) begin
      fail($sformatf("%s: %0d writes and %0d announcements, expected %0d", name,
                     written_leaves.size(), placed_leaves.size(), leaves));
    end
    foreach (placed_leaves[i]) begin
      int expect_count = count - 4 * i < 4 ? count - 4 * i : 4;
      int expect_leaf = tile[0] * HALF_LEAVES + int'(group) * 4 + i;
      if (placed_leaves[i] != expect_leaf || placed_counts[i] != expect_count) begin
        fail($sformatf("%s: leaf %0d count %0d, expected %0d %0d", name, placed_leaves[i],
                       placed_counts[i], expect_leaf, expect_count));
      end
    end
    for (int i = 0; i < 4 * written_leaves.size() && i < count; i++) begin
      if (written_keys[i] != in_key[i]) fail($sformatf("%s: key %0d differs", name, i));
    end
    if (empty_leaves.size() != 0) fail($sformatf("%s: empty leaves announced", name));
    $display("%s: %0d leaves written and announced", name, leaves);
    flush_job();
  endtask

  initial begin
    int seed;
    int edges[4][2] = '{'{0, 0}, '{HALF_LEAVES, HALF_LEAVES}, '{HALF_LEAVES, 0}, '{1, HALF_LEAVES}};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("leaf placement: LEVELS %0d, %0d lanes per half, seed %0d", LEVELS, HALF_LEAVES, seed);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    $display("== sweeps without a stop");
    foreach (edges[i]) whole_sweep(edges[i]);
    for (int t = 0; t < 4; t++) begin
      int used[2];
      used[0] = $urandom_range(HALF_LEAVES);
      used[1] = $urandom_range(used[0]);
      whole_sweep(used);
    end

    $display("== stops before and during the sweep, each followed by a flush and a whole sweep");
    for (int t = 0; t < int'(TRIALS); t++) begin
      int used[2];
      int span;
      int delay;
      used[0] = $urandom_range(HALF_LEAVES);
      used[1] = t % 4 == 0 ? 0 : $urandom_range(used[0]);
      span = 2 * HALF_LEAVES - used[0] - used[1] + 3;
      delay = t == 0 ? -1 : t == 1 ? 0 : t == 2 ? 1 : $urandom_range(span);
      stopped_sweep(used, delay);
      used[0] = $urandom_range(HALF_LEAVES);
      used[1] = $urandom_range(used[0]);
      whole_sweep(used);
    end

    $display("== groups placed after a stop");
    stopped_group(16);
    stopped_group(5);
    stopped_group(1);

    $display("leaf placement: %0d errors", errors);
    if (errors != 0) $fatal(1, "FAIL tb_rf_place");
    $display("PASS tb_rf_place");
    $finish;
  end

endmodule
