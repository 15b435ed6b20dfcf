// Deep read FIFO testbench

module tb_read_fifo;

  localparam int unsigned WIDTH = 8;
  localparam int unsigned DEPTH = 256;
  localparam int unsigned AHEAD = 4;
  localparam int unsigned RANDOM_CYCLES = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic push;
  logic [WIDTH-1:0] wdata;
  logic pop;
  logic [WIDTH-1:0] rdata;
  logic empty;
  logic drained;

  logic [WIDTH-1:0] model[$];
  bit deep;
  int unsigned errors = 0;
  int unsigned pushes = 0;
  int unsigned pops = 0;
  int unsigned deep_entries = 0;
  int unsigned push_percent;
  int unsigned pop_percent;
  int unsigned seed = 1;

  ibs_read_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .push   (push),
      .wdata  (wdata),
      .pop    (pop),
      .rdata  (rdata),
      .empty  (empty),
      .drained(drained)
  );

  always #1 clk = ~clk;

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) begin
      $display("FAIL tb_read_fifo: %s (model holds %0d words)", what, model.size());
    end
  endtask

  // Check the outputs against the model, then update the model at the edge
  always @(posedge clk) begin
    if (!rst_n) begin
      model.delete();
      deep = 1'b0;
    end else begin
      if (drained != (model.size() == 0)) begin
        fail($sformatf("drained is %0b", drained));
      end
      if (!empty && model.size() == 0) begin
        fail("head shown with nothing queued");
      end
      if (!empty && model.size() != 0 && rdata != model[0]) begin
        fail($sformatf("head %0h, expected %0h", rdata, model[0]));
      end
      if (!deep && empty != (model.size() == 0)) begin
        fail("a queue of at most four words lost the timing of a flop FIFO");
      end
      if (pop && empty) begin
        fail("bench popped an empty head");
      end

      if (pop && !empty) begin
        void'(model.pop_front());
        pops++;
      end
      if (push) begin
        model.push_back(wdata);
        pushes++;
      end
      if (model.size() > AHEAD) begin
        deep = 1'b1;
        deep_entries++;
      end else if (model.size() == 0) begin
        deep = 1'b0;
      end
    end
  end

  // Drive one cycle of random traffic
  task automatic random_cycle();
    @(negedge clk);
    pop   = !empty && ($urandom_range(99) < pop_percent);
    push  = model.size() < DEPTH - 1 && ($urandom_range(99) < push_percent);
    wdata = WIDTH'($urandom);
  endtask

  initial begin
    int unsigned start;
    int unsigned drain_cycles;

    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    push  = 1'b0;
    pop   = 1'b0;
    wdata = '0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Run random traffic at several push and pop rates
    $display("running random traffic, seed %0d", seed);
    for (int unsigned step = 0; step < RANDOM_CYCLES; step++) begin
      if (step % 5_000 == 0) begin
        push_percent = $urandom_range(100, 10);
        pop_percent  = $urandom_range(100, 10);
      end
      random_cycle();
    end
    $display("random traffic done: %0d pushes, %0d pops, %0d cycles with more than %0d words",
             pushes, pops, deep_entries, AHEAD);
    if (deep_entries == 0) begin
      fail("random traffic never queued more than four words");
    end

    // Fill the queue, then drain it with one pop per cycle
    $display("running fill and drain");
    while (model.size() < DEPTH - 1) begin
      @(negedge clk);
      pop   = 1'b0;
      push  = 1'b1;
      wdata = WIDTH'($urandom);
    end
    @(negedge clk);
    push = 1'b0;
    pop = 1'b0;
    drain_cycles = 0;
    while (model.size() != 0) begin
      @(negedge clk);
      pop = !empty;
      drain_cycles++;
    end
    @(negedge clk);
    pop = 1'b0;
    $display("MEASURE read_fifo_drain_cycles %0d cycles for %0d words (at most %0d)", drain_cycles,
             DEPTH - 1, DEPTH + 2);
    if (drain_cycles > DEPTH + 2) begin
      fail($sformatf("drain of %0d words took %0d cycles", DEPTH - 1, drain_cycles));
    end

    // Push and pop every cycle with words stored
    $display("running steady traffic through the table");
    for (int unsigned step = 0; step < 2 * AHEAD + 8; step++) begin
      @(negedge clk);
      pop   = 1'b0;
      push  = 1'b1;
      wdata = WIDTH'($urandom);
    end
    start = pops;
    for (int unsigned step = 0; step < 1_000; step++) begin
      @(negedge clk);
      pop   = !empty;
      push  = 1'b1;
      wdata = WIDTH'($urandom);
    end
    @(negedge clk);
    push = 1'b0;
    pop  = 1'b0;
    $display("MEASURE read_fifo_steady_pops %0d pops in 1000 cycles (target 1000)", pops - start);
    if (pops - start != 1_000) begin
      fail("steady traffic lost a pop");
    end

    // Reset with words stored, then check the queue is empty
    $display("running reset with words stored");
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    if (!empty || !drained) begin
      fail("queue not empty after reset");
    end
    repeat (2_000) random_cycle();

    if (errors == 0) begin
      $display("PASS tb_read_fifo seed %0d: %0d pushes, %0d pops", seed, pushes, pops);
    end else begin
      $display("FAIL tb_read_fifo seed %0d: %0d errors", seed, errors);
      $fatal(1, "tb_read_fifo failed");
    end
    $finish;
  end

endmodule
