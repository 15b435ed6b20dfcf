// Macro tiling check

module tb_ram_case #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 1024,
    parameter bit ONE_PORT = 1'b0,
    parameter int unsigned CYCLES = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;

  ibs_ram_tile #(
      .WIDTH   (WIDTH),
      .DEPTH   (DEPTH),
      .ONE_PORT(ONE_PORT)
  ) u_dut (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known;
  bit compare;

  // Draw a random word of any width
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // Keep addresses in a small window so reads often meet recent writes
  function automatic logic [ADDR_W-1:0] random_address();
    if ($urandom_range(3) == 0) begin
      return ADDR_W'($urandom_range(DEPTH - 1));
    end
    return ADDR_W'($urandom_range(DEPTH - 1 < 7 ? DEPTH - 1 : 7));
  endfunction

  initial begin
    done = 1'b0;
    errors = 0;
    compare = 1'b0;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    $display("case %0d x %0d %s: %0d cycles", DEPTH, WIDTH, ONE_PORT ? "1rw" : "1r1w", CYCLES);

    // Fill the whole memory once
    for (int unsigned address = 0; address < DEPTH; address++) begin
      @(negedge clk);
      we = 1'b1;
      waddr = ADDR_W'(address);
      wdata = random_word();
      model[address] = wdata;
      written[address] = 1'b1;
    end
    @(negedge clk);
    we = 1'b0;

    // Random reads and writes
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (compare && expected_known && rdata !== expected) begin
        errors++;
        if (errors < 5) begin
          $display("ERROR %0d x %0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
        end
      end
      we = $urandom_range(1) == 1;
      re = $urandom_range(2) != 0;
      if (ONE_PORT && we) begin
        re = 1'b0;
      end
      waddr = random_address();
      raddr = ONE_PORT ? waddr : random_address();
      if (ONE_PORT && !we && $urandom_range(3) == 0) begin
        re = 1'b0;
      end
      wdata = random_word();

      // Model the edge: the read sees the word before this write
      if (re) begin
        expected = model[raddr];
        expected_known = written[raddr];
        compare = 1'b1;
      end
      if (we) begin
        model[waddr] = wdata;
      end
    end
    @(negedge clk);
    we   = 1'b0;
    re   = 1'b0;
    $display("case %0d x %0d finished with %0d mismatches", DEPTH, WIDTH, errors);
    done = 1'b1;
  end

endmodule

module tb_ram_tile;

  localparam int unsigned CASES = 7;
  localparam int unsigned WATCHDOG = 200000;

  logic clk = 1'b0;
  logic [CASES-1:0] done;
  int errors[CASES];

  always #5 clk = !clk;

  tb_ram_case #(
      .WIDTH(548),
      .DEPTH(256),
      .ONE_PORT(1'b1)
  ) u_payload (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0])
  );
  tb_ram_case #(
      .WIDTH(147),
      .DEPTH(32)
  ) u_tree_32 (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1])
  );
  tb_ram_case #(
      .WIDTH(151),
      .DEPTH(256)
  ) u_run_state (
      .clk(clk),
      .done(done[2]),
      .errors(errors[2])
  );
  tb_ram_case #(
      .WIDTH(9),
      .DEPTH(512)
  ) u_queue (
      .clk(clk),
      .done(done[3]),
      .errors(errors[3])
  );
  tb_ram_case #(
      .WIDTH(694),
      .DEPTH(16)
  ) u_wide (
      .clk(clk),
      .done(done[4]),
      .errors(errors[4])
  );
  tb_ram_case #(
      .WIDTH(20),
      .DEPTH(4096),
      .ONE_PORT(1'b1)
  ) u_deep (
      .clk(clk),
      .done(done[5]),
      .errors(errors[5])
  );
  tb_ram_case #(
      .WIDTH(141),
      .DEPTH(2048)
  ) u_keys (
      .clk(clk),
      .done(done[6]),
      .errors(errors[6])
  );

  initial begin
    int total;
    int unsigned cycles;
    cycles = 0;
    while (!(&done)) begin
      @(posedge clk);
      cycles++;
      if (cycles == WATCHDOG) begin
        $display("FAIL tb_ram_tile: watchdog after %0d cycles", WATCHDOG);
        $finish;
      end
    end
    total = 0;
    for (int index = 0; index < CASES; index++) begin
      total += errors[index];
    end
    if (total == 0) begin
      $display("PASS tb_ram_tile: %0d memory shapes match the reference model", CASES);
    end else begin
      $display("FAIL tb_ram_tile: %0d mismatches", total);
    end
    $finish;
  end

endmodule
