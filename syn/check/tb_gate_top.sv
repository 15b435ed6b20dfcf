// Merge test on the synthesized netlist

module tb_gate_top #(
    parameter int unsigned LEVELS = 8
);
  import tb_pkg::*;
  import ibs_pkg::*;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned POLL_GAP = 128;
  localparam int unsigned SETTLE_CYCLES = 256;
  localparam int unsigned REPORT_EVERY = 5_000;

  typedef string token_q[$];

  typedef struct {
    logic [11:0] addr;
    logic [31:0] value;
  } counter_check_t;

  typedef struct {
    addr_t addr;
    line_t data;
    mask_t match;
    mask_t write;
  } expect_line_t;

  logic clk;
  logic rst_n;
  logic irq;

  logic [11:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [11:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;

  logic [6:0] m_axi_rd_arid;
  logic [47:0] m_axi_rd_araddr;
  logic [7:0] m_axi_rd_arlen;
  logic [2:0] m_axi_rd_arsize;
  logic [1:0] m_axi_rd_arburst;
  logic [3:0] m_axi_rd_arcache;
  logic [2:0] m_axi_rd_arprot;
  logic m_axi_rd_arvalid;
  logic m_axi_rd_arready;
  logic [6:0] m_axi_rd_rid;
  logic [511:0] m_axi_rd_rdata;
  logic [1:0] m_axi_rd_rresp;
  logic m_axi_rd_rlast;
  logic m_axi_rd_rvalid;
  logic m_axi_rd_rready;

  logic [6:0] m_axi_wr_awid;
  logic [47:0] m_axi_wr_awaddr;
  logic [7:0] m_axi_wr_awlen;
  logic [2:0] m_axi_wr_awsize;
  logic [1:0] m_axi_wr_awburst;
  logic [3:0] m_axi_wr_awcache;
  logic [2:0] m_axi_wr_awprot;
  logic m_axi_wr_awvalid;
  logic m_axi_wr_awready;
  logic [511:0] m_axi_wr_wdata;
  logic [63:0] m_axi_wr_wstrb;
  logic m_axi_wr_wlast;
  logic m_axi_wr_wvalid;
  logic m_axi_wr_wready;
  logic [6:0] m_axi_wr_bid;
  logic [1:0] m_axi_wr_bresp;
  logic m_axi_wr_bvalid;
  logic m_axi_wr_bready;

  // The netlist has no parameters, so only the RTL build of this bench sets them
`ifdef IBS_GATE
  ibs_top u_dut (
`else
  ibs_top #(
      .LEVELS(LEVELS)
  ) u_dut (
`endif
      .clk             (clk),
      .rst_n           (rst_n),
      .irq             (irq),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awprot   (s_axil_awprot),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arprot   (s_axil_arprot),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .m_axi_rd_arid   (m_axi_rd_arid),
      .m_axi_rd_araddr (m_axi_rd_araddr),
      .m_axi_rd_arlen  (m_axi_rd_arlen),
      .m_axi_rd_arsize (m_axi_rd_arsize),
      .m_axi_rd_arburst(m_axi_rd_arburst),
      .m_axi_rd_arcache(m_axi_rd_arcache),
      .m_axi_rd_arprot (m_axi_rd_arprot),
      .m_axi_rd_arvalid(m_axi_rd_arvalid),
      .m_axi_rd_arready(m_axi_rd_arready),
      .m_axi_rd_rid    (m_axi_rd_rid),
      .m_axi_rd_rdata  (m_axi_rd_rdata),
      .m_axi_rd_rresp  (m_axi_rd_rresp),
      .m_axi_rd_rlast  (m_axi_rd_rlast),
      .m_axi_rd_rvalid (m_axi_rd_rvalid),
      .m_axi_rd_rready (m_axi_rd_rready),
      .m_axi_wr_awid   (m_axi_wr_awid),
      .m_axi_wr_awaddr (m_axi_wr_awaddr),
      .m_axi_wr_awlen  (m_axi_wr_awlen),
      .m_axi_wr_awsize (m_axi_wr_awsize),
      .m_axi_wr_awburst(m_axi_wr_awburst),
      .m_axi_wr_awcache(m_axi_wr_awcache),
      .m_axi_wr_awprot (m_axi_wr_awprot),
      .m_axi_wr_awvalid(m_axi_wr_awvalid),
      .m_axi_wr_awready(m_axi_wr_awready),
      .m_axi_wr_wdata  (m_axi_wr_wdata),
      .m_axi_wr_wstrb  (m_axi_wr_wstrb),
      .m_axi_wr_wlast  (m_axi_wr_wlast),
      .m_axi_wr_wvalid (m_axi_wr_wvalid),
      .m_axi_wr_wready (m_axi_wr_wready),
      .m_axi_wr_bid    (m_axi_wr_bid),
      .m_axi_wr_bresp  (m_axi_wr_bresp),
      .m_axi_wr_bvalid (m_axi_wr_bvalid),
      .m_axi_wr_bready (m_axi_wr_bready)
  );

  tb_axi_rd_sub u_rd_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .arid   (m_axi_rd_arid),
      .araddr (m_axi_rd_araddr),
      .arlen  (m_axi_rd_arlen),
      .arsize (m_axi_rd_arsize),
      .arburst(m_axi_rd_arburst),
      .arcache(m_axi_rd_arcache),
      .arprot (m_axi_rd_arprot),
      .arvalid(m_axi_rd_arvalid),
      .arready(m_axi_rd_arready),
      .rid    (m_axi_rd_rid),
      .rdata  (m_axi_rd_rdata),
      .rresp  (m_axi_rd_rresp),
      .rlast  (m_axi_rd_rlast),
      .rvalid (m_axi_rd_rvalid),
      .rready (m_axi_rd_rready)
  );

  tb_axi_wr_sub u_wr_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (m_axi_wr_awid),
      .awaddr (m_axi_wr_awaddr),
      .awlen  (m_axi_wr_awlen),
      .awsize (m_axi_wr_awsize),
      .awburst(m_axi_wr_awburst),
      .awcache(m_axi_wr_awcache),
      .awprot (m_axi_wr_awprot),
      .awvalid(m_axi_wr_awvalid),
      .awready(m_axi_wr_awready),
      .wdata  (m_axi_wr_wdata),
      .wstrb  (m_axi_wr_wstrb),
      .wlast  (m_axi_wr_wlast),
      .wvalid (m_axi_wr_wvalid),
      .wready (m_axi_wr_wready),
      .bid    (m_axi_wr_bid),
      .bresp  (m_axi_wr_bresp),
      .bvalid (m_axi_wr_bvalid),
      .bready (m_axi_wr_bready)
  );

  tb_axil_drv u_axil (
      .clk    (clk),
      .awaddr (s_axil_awaddr),
      .awprot (s_axil_awprot),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .bresp  (s_axil_bresp),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .araddr (s_axil_araddr),
      .arprot (s_axil_arprot),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready)
  );

  // Case settings
  string case_dir;
  string case_name = "tb_gate_top";
  addr_t sq_base;
  addr_t cq_base;
  addr_t eq_base;
  int unsigned sq_size;
  int unsigned cq_size;
  int unsigned eq_size;
  bit timeout_default;
  logic [31:0] timeout_value;
  int unsigned num_desc;
  int unsigned expect_sq_head;
  int unsigned expect_cq_tail;
  int unsigned expect_eq_tail;
  longint unsigned max_cycles;
  counter_check_t counter_checks[$];
  expect_line_t expect_lines[$];
  mask_t expect_write[addr_t];
  longint unsigned watch_start;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (max_cycles != 0 && cycle - watch_start > max_cycles) begin
      $display("FAIL %s: watchdog expired after %0d cycles", case_name, max_cycles);
      $fatal(1, "watchdog");
    end
  end

  function automatic void fail_now(string reason);
    $display("FAIL %s: %s", case_name, reason);
    $fflush();
    $fatal(1, reason);
  endfunction

  function automatic token_q split(string line);
    token_q tokens;
    string  word = "";
    for (int i = 0; i < line.len(); i++) begin
      byte c = line.getc(i);
      if (c == " " || c == "\t" || c == "\n" || c == 8'd13) begin
        if (word.len() > 0) tokens.push_back(word);
        word = "";
      end else begin
        word = {word, string'(c)};
      end
    end
    if (word.len() > 0) tokens.push_back(word);
    return tokens;
  endfunction

  function automatic logic [511:0] parse_hex(string text);
    logic [511:0] value = '0;
    if (text.len() == 0 || text.len() > 128) fail_now($sformatf("bad hex number '%s'", text));
    for (int i = 0; i < text.len(); i++) begin
      byte c = text.getc(i);
      logic [3:0] digit;
      if (c >= "0" && c <= "9") digit = 4'(c - "0");
      else if (c >= "a" && c <= "f") digit = 4'(c - "a" + 10);
      else if (c >= "A" && c <= "F") digit = 4'(c - "A" + 10);
      else fail_now($sformatf("bad hex number '%s'", text));
      value = {value[507:0], digit};
    end
    return value;
  endfunction

  function automatic longint unsigned parse_dec(string text);
    longint unsigned value = 0;
    if (text.len() == 0) fail_now("missing number");
    for (int i = 0; i < text.len(); i++) begin
      byte c = text.getc(i);
      if (c < "0" || c > "9") fail_now($sformatf("bad decimal number '%s'", text));
      value = value * 10 + 64'(c - "0");
    end
    return value;
  endfunction

  // Read job.txt, refusing every key that needs the white-box bench
  function automatic void load_job();
    string path = {case_dir, "/job.txt"};
    string line;
    int fd = $fopen(path, "r");
    if (fd == 0) fail_now($sformatf("cannot open %s", path));
    while ($fgets(
        line, fd
    )) begin
      token_q tokens = split(line);
      string  key;
      if (tokens.size() == 0 || tokens[0].getc(0) == "#") continue;
      key = tokens[0];
      if (key != "notes" && tokens.size() < 2) fail_now($sformatf("job.txt: '%s' has no value", key));
      case (key)
        "sq_base": sq_base = 48'(parse_hex(tokens[1]));
        "cq_base": cq_base = 48'(parse_hex(tokens[1]));
        "eq_base": eq_base = 48'(parse_hex(tokens[1]));
        "sq_size": sq_size = 32'(parse_dec(tokens[1]));
        "cq_size": cq_size = 32'(parse_dec(tokens[1]));
        "eq_size": eq_size = 32'(parse_dec(tokens[1]));
        "timeout": begin
          timeout_default = tokens[1] == "default";
          if (!timeout_default) timeout_value = 32'(parse_dec(tokens[1]));
        end
        "num_desc": num_desc = 32'(parse_dec(tokens[1]));
        "expect_sq_head": expect_sq_head = 32'(parse_dec(tokens[1]));
        "expect_cq_tail": expect_cq_tail = 32'(parse_dec(tokens[1]));
        "expect_eq_tail": expect_eq_tail = 32'(parse_dec(tokens[1]));
        "max_cycles": max_cycles = parse_dec(tokens[1]);
        "rd_latency": rd_latency = 32'(parse_dec(tokens[1]));
        "rd_gap_pct": rd_gap_pct = 32'(parse_dec(tokens[1]));
        "rd_interleave": rd_interleave = parse_dec(tokens[1]) != 0;
        "ar_ready_pct": ar_ready_pct = 32'(parse_dec(tokens[1]));
        "aw_ready_pct": aw_ready_pct = 32'(parse_dec(tokens[1]));
        "w_ready_pct": w_ready_pct = 32'(parse_dec(tokens[1]));
        "b_latency": b_latency = 32'(parse_dec(tokens[1]));
        "expect_counter": begin
          counter_check_t check;
          if (tokens.size() != 3) fail_now("job.txt: expect_counter takes two values");
          check.addr  = 12'(parse_hex(tokens[1]));
          check.value = 32'(parse_dec(tokens[2]));
          counter_checks.push_back(check);
        end
        "notes", "measure_rate", "measure_first_write": ;
        default: fail_now($sformatf("job.txt: key '%s' is not supported on the netlist", key));
      endcase
    end
    $fclose(fd);
  endfunction

  function automatic void load_mem();
    string path = {case_dir, "/mem.hex"};
    string line;
    int fd = $fopen(path, "r");
    if (fd == 0) fail_now($sformatf("cannot open %s", path));
    while ($fgets(
        line, fd
    )) begin
      token_q tokens = split(line);
      if (tokens.size() == 0) continue;
      if (tokens.size() != 2) fail_now($sformatf("mem.hex: bad line '%s'", line));
      mem_lines[48'(parse_hex(tokens[0]))] = parse_hex(tokens[1]);
    end
    $fclose(fd);
  endfunction

  function automatic void load_expect();
    string path = {case_dir, "/expect.hex"};
    string line;
    int fd = $fopen(path, "r");
    if (fd == 0) fail_now($sformatf("cannot open %s", path));
    while ($fgets(
        line, fd
    )) begin
      token_q tokens = split(line);
      expect_line_t entry;
      if (tokens.size() == 0) continue;
      if (tokens.size() != 4) fail_now($sformatf("expect.hex: bad line '%s'", line));
      entry.addr  = 48'(parse_hex(tokens[0]));
      entry.data  = parse_hex(tokens[1]);
      entry.match = 64'(parse_hex(tokens[2]));
      entry.write = 64'(parse_hex(tokens[3]));
      expect_lines.push_back(entry);
      if (expect_write.exists(entry.addr)) expect_write[entry.addr] |= entry.write;
      else expect_write[entry.addr] = entry.write;
    end
    $fclose(fd);
  endfunction

  task automatic csr_expect(logic [11:0] addr, logic [31:0] value, string name);
    logic [31:0] data;
    u_axil.read(addr, data);
    if (data !== value)
      error($sformatf("%s (0x%03h) reads 0x%08h, expected 0x%08h", name, addr, data, value));
  endtask

  // Program the rings and ring the doorbell
  task automatic start_job();
    logic [31:0] data;
    csr_expect(REG_ID, REG_ID_VALUE, "ID");
    u_axil.read(REG_CONFIG, data);
    progress($sformatf("CONFIG 0x%08h", data));
    if (data[3:0] != 4'(LEVELS)) error($sformatf("CONFIG 0x%08h is not a %0d-level build", data, LEVELS));
    u_axil.write(REG_SQ_BASE_LO, sq_base[31:0]);
    u_axil.write(REG_SQ_BASE_HI, {16'd0, sq_base[47:32]});
    u_axil.write(REG_SQ_SIZE, sq_size);
    u_axil.write(REG_CQ_BASE_LO, cq_base[31:0]);
    u_axil.write(REG_CQ_BASE_HI, {16'd0, cq_base[47:32]});
    u_axil.write(REG_CQ_SIZE, cq_size);
    u_axil.write(REG_EQ_BASE_LO, eq_base[31:0]);
    u_axil.write(REG_EQ_BASE_HI, {16'd0, eq_base[47:32]});
    u_axil.write(REG_EQ_SIZE, eq_size);
    if (!timeout_default) u_axil.write(REG_TIMEOUT, timeout_value);
    u_axil.write(REG_IRQ_ENABLE, 32'h7);
    u_axil.write(REG_CTRL, 32'h1);
    u_axil.write(REG_SQ_TAIL, num_desc % (1 << sq_size));
    progress("doorbell rung");
  endtask

  // Poll CQ_TAIL, clearing interrupts, until the last record is in
  task automatic wait_done();
    logic [31:0] tail;
    logic [31:0] status;
    longint unsigned next_report = cycle + REPORT_EVERY;
    forever begin
      u_axil.read(REG_CQ_TAIL, tail);
      if (tail == expect_cq_tail) break;
      for (int i = 0; i < POLL_GAP && !irq; i++) @(negedge clk);
      if (irq) begin
        u_axil.read(REG_IRQ_STATUS, status);
        u_axil.write(REG_IRQ_STATUS, status);
      end
      if (cycle >= next_report) begin
        progress($sformatf("waiting: CQ_TAIL %0d of %0d", tail, expect_cq_tail));
        next_report = cycle + REPORT_EVERY;
      end
    end
    do u_axil.read(REG_STATUS, status); while (status[0]);
    while (wr_outstanding != 0) @(negedge clk);
    repeat (SETTLE_CYCLES) @(negedge clk);
    progress("block idle");
  endtask

  task automatic check_registers();
    csr_expect(REG_SQ_HEAD, expect_sq_head, "SQ_HEAD");
    csr_expect(REG_CQ_TAIL, expect_cq_tail, "CQ_TAIL");
    csr_expect(REG_EQ_TAIL, expect_eq_tail, "EQ_TAIL");
    foreach (counter_checks[i])
      csr_expect(counter_checks[i].addr, counter_checks[i].value,
                 $sformatf("counter 0x%03h", counter_checks[i].addr));
  endtask

  function automatic void check_memory();
    int unsigned mismatches = 0;
    foreach (expect_lines[i]) begin
      line_t actual = mem_read(expect_lines[i].addr);
      for (int b = 0; b < 64; b++) begin
        if (expect_lines[i].match[b] && actual[8*b+:8] !== expect_lines[i].data[8*b+:8])
          mismatches++;
      end
    end
    foreach (mem_written[line]) begin
      mask_t allowed = expect_write.exists(line) ? expect_write[line] : '0;
      if ((mem_written[line] & ~allowed) != '0)
        error($sformatf("forbidden bytes written in line %h", line));
    end
    if (mismatches > 0) error($sformatf("%0d bytes differ from expect.hex", mismatches));
    progress($sformatf("memory checked: %0d expected lines", expect_lines.size()));
  endfunction

  initial begin
    rst_n = 1'b0;
    if (!$value$plusargs("case=%s", case_dir)) fail_now("no +case=<dir> given");
    progress($sformatf("case %s", case_dir));
    load_job();
    load_mem();
    load_expect();

    // Reset
    u_axil.idle();
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    progress("reset released");

    watch_start = cycle;
    start_job();
    wait_done();
    check_registers();
    check_memory();
    if (errors != 0) fail_now($sformatf("%0d errors", errors));
    $display("PASS %s", case_name);
    $fflush();
    $finish;
  end

endmodule
