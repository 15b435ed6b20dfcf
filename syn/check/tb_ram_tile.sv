// Macro tiling check

module tb_ram_case #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 1024,
    parameter bit ONE_PORT = 1'b0,
    parameter bit REG_WRITE = 1'b0,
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
      .WIDTH    (WIDTH),
      .DEPTH    (DEPTH),
      .ONE_PORT (ONE_PORT),
      .REG_WRITE(REG_WRITE)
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
  bit last_we;
  logic [ADDR_W-1:0] last_waddr;
  int unsigned after_write_reads;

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

  // Check the read of the last cycle, then drive one cycle
  task automatic step(input bit write, input logic [ADDR_W-1:0] write_address,
                      input logic [WIDTH-1:0] write_word, input bit read,
                      input logic [ADDR_W-1:0] read_address);
    @(negedge clk);
    if (compare && expected_known && rdata !== expected) begin
      errors++;
      if (errors < 5) begin
        $display("ERROR %s: read %h, expected %h", case_name(), rdata, expected);
      end
    end
    we = write;
    waddr = write_address;
    wdata = write_word;
    re = read;
    raddr = read_address;

    // Model the edge: the read sees the word before this write
    if (re) begin
      expected = model[raddr];
      expected_known = written[raddr];
      compare = 1'b1;
      if (last_we && last_waddr == raddr) begin
        after_write_reads++;
      end
    end
    if (we) begin
      model[waddr]   = wdata;
      written[waddr] = 1'b1;
    end
    last_we = we;
    last_waddr = waddr;
  endtask

  // Name the case in its messages
  function automatic string case_name();
    string name;
    name = $sformatf("%0d x %0d", DEPTH, WIDTH);
    name = {name, ONE_PORT ? string'(" 1rw") : string'(" 1r1w")};
    if (REG_WRITE) begin
      name = {name, " registered"};
    end
    return name;
  endfunction

  initial begin
    logic [ADDR_W-1:0] address;
    logic [WIDTH-1:0] word;
    bit write;
    bit read;

    done = 1'b0;
    errors = 0;
    compare = 1'b0;
    last_we = 1'b0;
    last_waddr = '0;
    after_write_reads = 0;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    $display("case %s: %0d cycles", case_name(), CYCLES);

    // Fill the whole memory once
    for (int unsigned fill = 0; fill < DEPTH; fill++) begin
      step(1'b1, ADDR_W'(fill), random_word(), 1'b0, '0);
    end
    step(1'b0, '0, '0, 1'b0, '0);

    // Read each word in the cycle of its write, the cycle after and the one after that
    for (int unsigned trial = 0; trial < 16; trial++) begin
      address = random_address();
      word = random_word();
      step(1'b1, address, word, !ONE_PORT, address);
      step(1'b0, '0, '0, 1'b1, address);
      step(1'b0, '0, '0, 1'b1, address);
    end

    // Write one word twice in a row and read it after each write
    for (int unsigned trial = 0; trial < 16; trial++) begin
      address = random_address();
      step(1'b1, address, random_word(), 1'b0, '0);
      step(1'b1, address, random_word(), !ONE_PORT, address);
      step(1'b0, '0, '0, 1'b1, address);
      step(1'b0, '0, '0, 1'b0, '0);
      step(1'b0, '0, '0, 1'b0, '0);
    end

    // Random reads and writes
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      write = $urandom_range(1) == 1;
      read  = $urandom_range(2) != 0;
      if (ONE_PORT && write) begin
        read = 1'b0;
      end
      address = random_address();
      if (ONE_PORT && !write && $urandom_range(3) == 0) begin
        read = 1'b0;
      end
      step(write, address, random_word(), read, ONE_PORT ? address : random_address());
    end
    step(1'b0, '0, '0, 1'b0, '0);
    $display("case %s finished with %0d mismatches, %0d reads in the cycle after a write",
             case_name(), errors, after_write_reads);
    if (after_write_reads == 0) begin
      errors++;
      $display("ERROR %s: no read in the cycle after a write of its word", case_name());
    end
    done = 1'b1;
  end

endmodule

module tb_ram_tile;

  localparam int unsigned CASES = 9;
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
  tb_ram_case #(
      .WIDTH(63),
      .DEPTH(10923),
      .REG_WRITE(1'b1)
  ) u_free_list (
      .clk(clk),
      .done(done[7]),
      .errors(errors[7])
  );
  tb_ram_case #(
      .WIDTH(141),
      .DEPTH(2048),
      .REG_WRITE(1'b1)
  ) u_keys_registered (
      .clk(clk),
      .done(done[8]),
      .errors(errors[8])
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
