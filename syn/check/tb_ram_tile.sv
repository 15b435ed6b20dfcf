// Macro tiling check

module tb_ram_case #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 1024,
    parameter bit ONE_PORT = 1'b0,
    parameter bit REG_WRITE = 1'b0,
    parameter bit WRAPPER = 1'b0,
    parameter bit MACRO = 1'b1,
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

  bit                wrapper_macro;

  if (!WRAPPER) begin : g_tile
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

    assign wrapper_macro = 1'b1;
  end else if (ONE_PORT) begin : g_1rw
    // The steps never read and write in one cycle of a one-port case
    ibs_ram_1rw #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk  (clk),
        .en   (we || re),
        .we   (we),
        .addr (we ? waddr : raddr),
        .wdata(wdata),
        .rdata(rdata)
    );

    assign wrapper_macro = u_dut.USE_MACRO;
  end else begin : g_1r1w
    ibs_ram_1r1w #(
        .WIDTH    (WIDTH),
        .DEPTH    (DEPTH),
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

    assign wrapper_macro = u_dut.USE_MACRO;
  end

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
    if (WRAPPER) begin
      name = {name, MACRO ? string'(" wrapper on macros") : string'(" wrapper on flops")};
    end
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

    // Check that the wrapper picked the expected storage
    #1;
    if (wrapper_macro !== MACRO) begin
      errors++;
      $display("ERROR %s: wrapper maps onto %s", case_name(),
               wrapper_macro ? string'("macros") : string'("flops"));
    end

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

  localparam int unsigned CASES = 18;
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

  // Small memories deeper than 64 words, and the deepest that stays on flops
  tb_ram_case #(
      .WIDTH  (13),
      .DEPTH  (256),
      .WRAPPER(1'b1)
  ) u_key_half (
      .clk(clk),
      .done(done[9]),
      .errors(errors[9])
  );
  tb_ram_case #(
      .WIDTH  (15),
      .DEPTH  (256),
      .WRAPPER(1'b1)
  ) u_key_used (
      .clk(clk),
      .done(done[10]),
      .errors(errors[10])
  );
  tb_ram_case #(
      .WIDTH  (32),
      .DEPTH  (128),
      .WRAPPER(1'b1)
  ) u_leaf_arrive (
      .clk(clk),
      .done(done[11]),
      .errors(errors[11])
  );
  tb_ram_case #(
      .WIDTH  (10),
      .DEPTH  (128),
      .WRAPPER(1'b1)
  ) u_leaf_pop (
      .clk(clk),
      .done(done[12]),
      .errors(errors[12])
  );
  tb_ram_case #(
      .WIDTH  (2),
      .DEPTH  (2048),
      .WRAPPER(1'b1)
  ) u_woken (
      .clk(clk),
      .done(done[13]),
      .errors(errors[13])
  );
  tb_ram_case #(
      .WIDTH  (5),
      .DEPTH  (512),
      .WRAPPER(1'b1)
  ) u_skipped (
      .clk(clk),
      .done(done[14]),
      .errors(errors[14])
  );
  tb_ram_case #(
      .WIDTH(13),
      .DEPTH(256),
      .ONE_PORT(1'b1),
      .WRAPPER(1'b1)
  ) u_one_port_narrow (
      .clk(clk),
      .done(done[15]),
      .errors(errors[15])
  );
  tb_ram_case #(
      .WIDTH(44),
      .DEPTH(256),
      .ONE_PORT(1'b1),
      .WRAPPER(1'b1)
  ) u_one_port_rows (
      .clk(clk),
      .done(done[16]),
      .errors(errors[16])
  );
  tb_ram_case #(
      .WIDTH  (39),
      .DEPTH  (64),
      .WRAPPER(1'b1),
      .MACRO  (1'b0)
  ) u_lane (
      .clk(clk),
      .done(done[17]),
      .errors(errors[17])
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
