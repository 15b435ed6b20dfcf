// Sorting network testbench

module tb_rf_sort_net;

  localparam int unsigned KEY_W = 132;
  localparam int unsigned WAYS = 16;
  localparam int unsigned META_W = 20;
  localparam int unsigned DATA_W = 17;
  localparam int unsigned RANDOM_GROUPS = 40000;
  localparam int unsigned WATCHDOG = 1000000;

  typedef logic [KEY_W-1:0] key_t;
  typedef logic [DATA_W-1:0] data_t;

  typedef struct {
    key_t  key [WAYS];
    data_t data[WAYS];
    int    count;
  } group_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid;
  logic [WAYS-1:0] in_pad;
  logic [WAYS-1:0][KEY_W-1:0] in_key;
  logic [WAYS-1:0][DATA_W-1:0] in_data;
  logic [META_W-1:0] in_meta;
  logic out_valid;
  logic [WAYS-1:0][KEY_W-1:0] out_key;
  logic [WAYS-1:0][3:0] out_pos;
  logic [WAYS-1:0][DATA_W-1:0] out_data;
  logic [META_W-1:0] out_meta;
  logic busy;

  always #5 clk = !clk;

  ibs_rf_sort_net #(
      .KEY_W (KEY_W),
      .META_W(META_W),
      .DATA_W(DATA_W)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_pad   (in_pad),
      .in_key   (in_key),
      .in_data  (in_data),
      .in_meta  (in_meta),
      .out_valid(out_valid),
      .out_key  (out_key),
      .out_pos  (out_pos),
      .out_data (out_data),
      .out_meta (out_meta),
      .busy     (busy)
  );

  group_t sent[$];
  int errors = 0;
  int checked = 0;
  int cycles = 0;
  int sent_count = 0;

  // Stable order of the real entries, pads behind them in position order
  function automatic void expect_order(group_t group, output int order[WAYS]);
    int n = 0;
    bit used  [WAYS];
    for (int i = 0; i < WAYS; i++) used[i] = 0;
    for (int k = 0; k < group.count; k++) begin
      int best = -1;
      for (int i = 0; i < group.count; i++) begin
        if (!used[i] && (best < 0 || group.key[i] < group.key[best])) best = i;
      end
      used[best] = 1;
      order[n++] = best;
    end
    for (int i = group.count; i < WAYS; i++) order[n++] = i;
  endfunction

  // Compare each output group with the reference order
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $fatal(1, "FAIL watchdog after %0d cycles", cycles);
    end
    if (rst_n && out_valid) begin
      group_t group;
      int order[WAYS];
      group = sent.pop_front();
      expect_order(group, order);
      if (out_meta != META_W'(checked)) begin
        errors++;
        if (errors < 10) $display("ERROR group %0d: meta %0d", checked, out_meta);
      end
      for (int i = 0; i < group.count; i++) begin
        if (out_pos[i] != 4'(order[i]) || out_key[i] != group.key[order[i]]
            || out_data[i] != group.data[order[i]]) begin
          errors++;
          if (errors < 10) begin
            $display("ERROR group %0d way %0d: pos %0d key %h data %h, expected pos %0d key %h data %h",
                     checked, i, out_pos[i], out_key[i], out_data[i], order[i],
                     group.key[order[i]], group.data[order[i]]);
          end
        end
      end
      checked++;
    end
  end

  task automatic send(group_t group, int gap);
    sent.push_back(group);
    in_valid <= 1'b1;
    in_meta  <= META_W'(sent_count);
    sent_count++;
    for (int i = 0; i < WAYS; i++) begin
      in_key[i] <= group.key[i];
      in_data[i] <= group.data[i];
      in_pad[i] <= i >= group.count;
    end
    @(posedge clk);
    if (gap > 0) begin
      in_valid <= 1'b0;
      repeat (gap) @(posedge clk);
    end
  endtask

  // Random key from a small alphabet in one of the two compare halves
  function automatic key_t random_key(int mode);
    key_t value = '0;
    case (mode)
      0: value = key_t'($urandom_range(3));
      1: value = key_t'($urandom_range(3)) << 120;
      2: value = {$urandom, $urandom, $urandom, $urandom, $urandom};
      default: value = (key_t'($urandom_range(1)) << 70) | key_t'($urandom_range(1)) << 66;
    endcase
    return value;
  endfunction

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    in_valid = 1'b0;
    in_pad   = '0;
    in_key   = '0;
    in_data  = '0;
    in_meta  = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Every 0-1 key pattern, which by the 0-1 principle covers every order of 16 keys
    $display("sort net: all %0d 0-1 patterns, back to back", 1 << WAYS);
    for (int pattern = 0; pattern < (1 << WAYS); pattern++) begin
      group_t group;
      group.count = WAYS;
      for (int i = 0; i < WAYS; i++) begin
        group.key[i]  = key_t'((pattern >> i) & 1);
        group.data[i] = data_t'($urandom);
      end
      send(group, 0);
    end

    // Short groups, equal keys and keys that differ in either compare half
    $display("sort net: %0d random groups with equal keys and short groups", RANDOM_GROUPS);
    for (int n = 0; n < RANDOM_GROUPS; n++) begin
      group_t group;
      automatic int mode = $urandom_range(3);
      group.count = $urandom_range(4) == 0 ? $urandom_range(1, WAYS) : WAYS;
      for (int i = 0; i < WAYS; i++) begin
        group.key[i]  = random_key(mode);
        group.data[i] = data_t'($urandom);
      end
      send(group, $urandom_range(3) == 0 ? $urandom_range(20) : 0);
    end

    // Drain
    in_valid <= 1'b0;
    @(posedge clk);
    while (busy) @(posedge clk);
    repeat (4) @(posedge clk);
    if (sent.size() != 0) begin
      errors++;
      $display("ERROR %0d groups never left the network", sent.size());
    end
    $display("sort net: %0d groups checked, %0d errors", checked, errors);
    if (errors != 0) $fatal(1, "FAIL tb_rf_sort_net");
    $display("PASS tb_rf_sort_net");
    $finish;
  end

endmodule
