// Top-level testbench

module tb_top #(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned DEEP_LEVELS = 7,
    parameter int unsigned KEY_W = 132
);
  import tb_pkg::*;
  import ibs_pkg::*;

  localparam int unsigned RESET_CYCLES = 16;

  // The ports follow rst_n this many clock edges late
  localparam int unsigned RESET_LATENCY = 3;
  localparam int unsigned POLL_GAP = 128;
  localparam int unsigned SETTLE_CYCLES = 256;
  localparam int unsigned REPORT_EVERY = 20_000;
  localparam int unsigned MAX_MISMATCH_PRINT = 16;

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

  `include "tb_top_dut.svh"

  // Tell records from output data by the write manager's flag. The port-only
  // bench cannot see it, so it refuses the rate measures that need it.
  logic aw_record;
`ifdef IBS_GATE
  assign aw_record = 1'b0;
`else
  assign aw_record = u_dut.u_write_mgr.aw_record;
`endif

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
      .awrecord(aw_record),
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
  string case_name;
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
  bit rate_enabled;
  real rate_min;
  bit first_write_enabled;
  bit tail_rate_enabled;
  int unsigned tail_entries;
  real tail_limit;
  real tail_floor;
  longint unsigned first_write_max;
  bit key_seen[string];
  expect_line_t expect_lines[$];
  mask_t expect_write[addr_t];
  int unsigned entry_bytes_first;

  // Run state
  longint unsigned doorbell_cycle;
  longint unsigned watch_start;
  bit watch_armed = 1'b0;
  string watch_phase;
  int unsigned irq_events;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Fail the run when one phase outlives max_cycles
  always @(posedge clk) begin
    if (watch_armed && cycle - watch_start > max_cycles) begin
      $display("FAIL %s: watchdog expired after %0d cycles in %s", case_name, max_cycles,
               watch_phase);
      $fatal(1, "watchdog");
    end
  end

  function automatic void watch(string phase);
    watch_start = cycle;
    watch_phase = phase;
    watch_armed = 1'b1;
  endfunction

  function automatic void fail_now(string reason);
    $display("FAIL %s: %s", case_name, reason);
    $fflush();
    $fatal(1, reason);
  endfunction

  // Split a line on blanks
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

  function automatic logic [511:0] parse_hex(string text, string what);
    logic [511:0] value = '0;
    if (text.len() == 0 || text.len() > 128)
      fail_now($sformatf("bad hex number '%s' in %s", text, what));
    for (int i = 0; i < text.len(); i++) begin
      byte c = text.getc(i);
      logic [3:0] digit;
      if (c >= "0" && c <= "9") digit = 4'(c - "0");
      else if (c >= "a" && c <= "f") digit = 4'(c - "a" + 10);
      else if (c >= "A" && c <= "F") digit = 4'(c - "A" + 10);
      else fail_now($sformatf("bad hex number '%s' in %s", text, what));
      value = {value[507:0], digit};
    end
    return value;
  endfunction

  // Read a number, hex for addresses and decimal otherwise unless it has 0x
  function automatic longint unsigned parse_num(string text, bit hex, string what);
    longint unsigned value = 0;
    if (text.len() > 2 && text.substr(0, 1) == "0x")
      return 64'(parse_hex(text.substr(2, text.len() - 1), what));
    if (hex) return 64'(parse_hex(text, what));
    if (text.len() == 0) fail_now($sformatf("missing number in %s", what));
    for (int i = 0; i < text.len(); i++) begin
      byte c = text.getc(i);
      if (c < "0" || c > "9") fail_now($sformatf("bad decimal number '%s' in %s", text, what));
      value = value * 10 + 64'(c - "0");
    end
    return value;
  endfunction

  function automatic void need_args(token_q tokens, int count, string line);
    if (tokens.size() != count + 1)
      fail_now($sformatf("job.txt: '%s' takes %0d value(s)", tokens[0], count));
  endfunction

  // Parse job.txt
  function automatic void load_job();
    string path = {case_dir, "/job.txt"};
    string line;
    int fd = $fopen(path, "r");
    string required[$] = '{
        "sq_base",
        "sq_size",
        "cq_base",
        "cq_size",
        "eq_base",
        "eq_size",
        "timeout",
        "num_desc",
        "expect_sq_head",
        "expect_cq_tail",
        "expect_eq_tail",
        "max_cycles"
    };
    if (fd == 0) fail_now($sformatf("cannot open %s", path));
    while ($fgets(
        line, fd
    )) begin
      token_q tokens = split(line);
      string  key;
      if (tokens.size() == 0 || tokens[0].getc(0) == "#") continue;
      key = tokens[0];
      key_seen[key] = 1'b1;
      case (key)
`ifdef IBS_GATE
        "measure_rate", "measure_tail_rate", "measure_first_write":
        fail_now($sformatf("job.txt: key '%s' is not supported by the port-only bench", key));
`endif
        "sq_base": begin
          need_args(tokens, 1, line);
          sq_base = 48'(parse_num(tokens[1], 1'b1, key));
        end
        "cq_base": begin
          need_args(tokens, 1, line);
          cq_base = 48'(parse_num(tokens[1], 1'b1, key));
        end
        "eq_base": begin
          need_args(tokens, 1, line);
          eq_base = 48'(parse_num(tokens[1], 1'b1, key));
        end
        "sq_size": begin
          need_args(tokens, 1, line);
          sq_size = 32'(parse_num(tokens[1], 1'b0, key));
        end
        "cq_size": begin
          need_args(tokens, 1, line);
          cq_size = 32'(parse_num(tokens[1], 1'b0, key));
        end
        "eq_size": begin
          need_args(tokens, 1, line);
          eq_size = 32'(parse_num(tokens[1], 1'b0, key));
        end
        "timeout": begin
          need_args(tokens, 1, line);
          timeout_default = (tokens[1] == "default");
          if (!timeout_default) timeout_value = 32'(parse_num(tokens[1], 1'b0, key));
        end
        "num_desc": begin
          need_args(tokens, 1, line);
          num_desc = 32'(parse_num(tokens[1], 1'b0, key));
        end
        "expect_sq_head": begin
          need_args(tokens, 1, line);
          expect_sq_head = 32'(parse_num(tokens[1], 1'b0, key));
        end
        "expect_cq_tail": begin
          need_args(tokens, 1, line);
          expect_cq_tail = 32'(parse_num(tokens[1], 1'b0, key));
        end
        "expect_eq_tail": begin
          need_args(tokens, 1, line);
          expect_eq_tail = 32'(parse_num(tokens[1], 1'b0, key));
        end
        "max_cycles": begin
          need_args(tokens, 1, line);
          max_cycles = parse_num(tokens[1], 1'b0, key);
        end
        "rd_latency": begin
          need_args(tokens, 1, line);
          rd_latency = 32'(parse_num(tokens[1], 1'b0, key));
        end
        "rd_gap_pct": begin
          need_args(tokens, 1, line);
          rd_gap_pct = 32'(parse_num(tokens[1], 1'b0, key));
        end
        "rd_interleave": begin
          need_args(tokens, 1, line);
          rd_interleave = parse_num(tokens[1], 1'b0, key) != 0;
        end
        "ar_ready_pct": begin
          need_args(tokens, 1, line);
          ar_ready_pct = 32'(parse_num(tokens[1], 1'b0, key));
        end
        "aw_ready_pct": begin
          need_args(tokens, 1, line);
          aw_ready_pct = 32'(parse_num(tokens[1], 1'b0, key));
        end
        "w_ready_pct": begin
          need_args(tokens, 1, line);
          w_ready_pct = 32'(parse_num(tokens[1], 1'b0, key));
        end
        "b_latency": begin
          need_args(tokens, 1, line);
          b_latency = 32'(parse_num(tokens[1], 1'b0, key));
        end
        "b_hold_output": begin
          need_args(tokens, 1, line);
          b_hold_output = parse_num(tokens[1], 1'b0, key) != 0;
        end
        "rd_slverr": begin
          need_args(tokens, 2, line);
          rd_slverr_attempts[48'(parse_num(tokens[1], 1'b1, key))] =
              32'(parse_num(tokens[2], 1'b0, key));
        end
        "rd_slverr_beat": begin
          need_args(tokens, 2, line);
          rd_slverr_beat[48'(parse_num(tokens[1], 1'b1, key))] = 32'(parse_num(tokens[2], 1'b0, key));
        end
        "rd_latency_jitter": begin
          need_args(tokens, 1, line);
          rd_latency_jitter = 32'(parse_num(tokens[1], 1'b0, key));
        end
        "rd_decerr": begin
          need_args(tokens, 1, line);
          rd_decerr_addr[48'(parse_num(tokens[1], 1'b1, key))] = 1'b1;
        end
        "rd_noresp": begin
          need_args(tokens, 1, line);
          rd_noresp_addr[48'(parse_num(tokens[1], 1'b1, key))] = 1'b1;
        end
        "wr_bresp": begin
          need_args(tokens, 2, line);
          wr_bresp_addr[48'(parse_num(tokens[1], 1'b1, key))] = 2'(parse_num(tokens[2], 1'b0, key));
        end
        "wr_nob": begin
          need_args(tokens, 1, line);
          wr_nob_addr[48'(parse_num(tokens[1], 1'b1, key))] = 1'b1;
        end
        "expect_counter": begin
          counter_check_t check;
          need_args(tokens, 2, line);
          check.addr  = 12'(parse_num(tokens[1], 1'b1, key));
          check.value = 32'(parse_num(tokens[2], 1'b0, key));
          counter_checks.push_back(check);
        end
        "measure_rate": begin
          need_args(tokens, 1, line);
          rate_enabled = 1'b1;
          rate_min = tokens[1].atoreal();
          if (rate_min <= 0.0) fail_now($sformatf("job.txt: bad measure_rate '%s'", tokens[1]));
        end
        "rd_late": begin
          need_args(tokens, 1, line);
          rd_late = 32'(parse_num(tokens[1], 1'b0, key));
        end
        "measure_tail_rate": begin
          need_args(tokens, 3, line);
          tail_rate_enabled = 1'b1;
          tail_entries = 32'(parse_num(tokens[1], 1'b0, key));
          tail_limit = tokens[2].atoreal();
          tail_floor = tokens[3].atoreal();
          if (tail_entries == 0 || tail_floor <= 0.0)
            fail_now("job.txt: measure_tail_rate takes <entries> <stated limit> <floor>");
        end
        "measure_first_write": begin
          need_args(tokens, 1, line);
          first_write_enabled = 1'b1;
          first_write_max = parse_num(tokens[1], 1'b0, key);
        end
        "check_write_ids": begin
          need_args(tokens, 1, line);
          write_ids_check = 1'b1;
          write_ids_switches_expected = 32'(parse_num(tokens[1], 1'b0, key));
        end
        "late_window": begin
          need_args(tokens, 3, line);
          late_window_given = 1'b1;
          late_window_lo = 48'(parse_num(tokens[1], 1'b1, key));
          late_window_hi = 48'(parse_num(tokens[2], 1'b1, key));
          late_window_record = 48'(parse_num(tokens[3], 1'b1, key));
        end
        "notes": ;
        "stop", "report_rate", "stage_ecc2", "expect_rd_ids_peak", "expect_rd_reuse_next",
            "expect_rd_interleaved", "expect_rd_out_of_order": begin
          string problem = u_dut.u_port_mon.parse_key(line);
          if (problem != "") fail_now($sformatf("job.txt: %s", problem));
        end
`ifdef IBS_GATE
        default: fail_now($sformatf("job.txt: key '%s' is unknown or needs the design internals", key));
`else
        default:
        if (!ckpt_parse(tokens, line) && !fcst_parse(tokens, line) && !seq_parse(tokens, line)
            && !rules_parse(tokens, line) && !soak_parse(tokens, line)
            && !idle_budget_parse(tokens, line))
          fail_now($sformatf("job.txt: unknown key '%s'", key));
`endif
      endcase
    end
    $fclose(fd);
    foreach (required[i]) begin
      if (!key_seen.exists(required[i]))
        fail_now($sformatf("job.txt: missing key '%s'", required[i]));
    end
  endfunction

  // Load mem.hex into the memory model
  function automatic void load_mem();
    string path = {case_dir, "/mem.hex"};
    string line;
    int lines = 0;
    int fd = $fopen(path, "r");
    if (fd == 0) fail_now($sformatf("cannot open %s", path));
    while ($fgets(
        line, fd
    )) begin
      token_q tokens = split(line);
      addr_t  addr;
      if (tokens.size() == 0) continue;
      if (tokens.size() != 2) fail_now($sformatf("mem.hex: bad line '%s'", line));
      addr = 48'(parse_hex(tokens[0], "mem.hex address"));
      if (addr[5:0] != 6'd0) fail_now($sformatf("mem.hex: address %h not 64-byte aligned", addr));
      mem_lines[addr] = parse_hex(tokens[1], "mem.hex data");
      lines++;
    end
    $fclose(fd);
    progress($sformatf("loaded %0d memory lines from %s", lines, path));
  endfunction

  // Load expect.hex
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
      entry.addr  = 48'(parse_hex(tokens[0], "expect.hex address"));
      entry.data  = parse_hex(tokens[1], "expect.hex data");
      entry.match = 64'(parse_hex(tokens[2], "expect.hex match"));
      entry.write = 64'(parse_hex(tokens[3], "expect.hex write"));
      if (entry.addr[5:0] != 6'd0)
        fail_now($sformatf("expect.hex: address %h not 64-byte aligned", entry.addr));
      expect_lines.push_back(entry);
      if (expect_write.exists(entry.addr)) expect_write[entry.addr] |= entry.write;
      else expect_write[entry.addr] = entry.write;
    end
    $fclose(fd);
    progress($sformatf("loaded %0d expected lines", expect_lines.size()));
  endfunction

  // Check that every VALID and READY output is low
  function automatic void check_outputs_quiet(string when);
    if (s_axil_awready || s_axil_wready || s_axil_bvalid || s_axil_arready || s_axil_rvalid)
      error($sformatf("AXI-Lite VALID or READY high %s", when));
    if (m_axi_rd_arvalid || m_axi_rd_rready)
      error($sformatf("read port VALID or READY high %s", when));
    if (m_axi_wr_awvalid || m_axi_wr_wvalid || m_axi_wr_bready)
      error($sformatf("write port VALID or READY high %s", when));
    if (irq) error($sformatf("irq high %s", when));
  endfunction

  task automatic csr_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    static int unsigned order = 0;
    u_axil.write(addr, data, strb, axil_order_e'(order));
    order = (order + 1) % 3;
  endtask

  task automatic csr_read(logic [11:0] addr, output logic [31:0] data);
    u_axil.read(addr, data);
  endtask

  task automatic csr_expect(logic [11:0] addr, logic [31:0] value, string name);
    logic [31:0] data;
    csr_read(addr, data);
    if (data !== value)
      error($sformatf("%s (0x%03h) reads 0x%08h, expected 0x%08h", name, addr, data, value));
  endtask

  // Reset the block, optionally with a CSR access in the first cycle after release
  task automatic apply_reset(bit first_access);
    longint unsigned release_cycle;
    logic [31:0] id_value;
    logic [1:0] bresp_first;
    longint unsigned accept_cycle;
    @(negedge clk);
    rst_n = 1'b0;
    u_axil.idle();
    repeat (RESET_LATENCY) @(negedge clk);
    check_outputs_quiet($sformatf("%0d cycles into reset", RESET_LATENCY));
    repeat (RESET_CYCLES - RESET_LATENCY) @(negedge clk);
    check_outputs_quiet("at the end of reset");
    rst_n = 1'b1;
    @(negedge clk);
    release_cycle = cycle;
    accept_cycle = release_cycle + RESET_LATENCY - 1;
    if (!first_access) begin
      progress("reset released");
      return;
    end

    // Present a read and a write as soon as reset ends. Counting the cycle after
    // the first edge with rst_n high as 0, the ports take them in cycle
    // RESET_LATENCY - 1 and never earlier.
    progress("reset released with an AXI-Lite read and write waiting");
    u_axil.read_issue(REG_ID);
    u_axil.write_issue(REG_IRQ_ENABLE, 32'h7, 4'hF, 1'b1, 1'b1);
    fork
      u_axil.read_finish(REG_ID, id_value);
      u_axil.write_finish(REG_IRQ_ENABLE, 32'h7, 4'hF, ORDER_TOGETHER, bresp_first);
      check_first_ready();
    join
    if (u_axil.read_accept_cycle != accept_cycle)
      error($sformatf(
            "AR accepted in cycle %0d after reset, expected %0d",
            u_axil.read_accept_cycle - release_cycle,
            RESET_LATENCY - 1
            ));
    if (u_axil.write_accept_cycle != accept_cycle)
      error($sformatf(
            "AW and W accepted in cycle %0d after reset, expected %0d",
            u_axil.write_accept_cycle - release_cycle,
            RESET_LATENCY - 1
            ));
    if (id_value !== REG_ID_VALUE)
      error($sformatf("ID read in the first cycle after reset gave 0x%08h", id_value));
    if (bresp_first !== RESP_OKAY) error($sformatf("first-cycle write got BRESP %0d", bresp_first));
    csr_expect(REG_IRQ_ENABLE, 32'h7, "IRQ_ENABLE after the first-cycle write");
    progress("first-cycle access checked");
  endtask

  // Check that RREADY and BREADY rise exactly when the ports first accept
  task automatic check_first_ready();
    for (int unsigned i = 0; i < RESET_LATENCY; i++) begin
      bit open = (i == RESET_LATENCY - 1);
      if (m_axi_rd_rready !== open || m_axi_wr_bready !== open)
        error($sformatf(
              "RREADY %b and BREADY %b in cycle %0d after reset", m_axi_rd_rready, m_axi_wr_bready, i));
      if (!open) @(negedge clk);
    end
  endtask

  // Program the rings and ring the doorbell
  task automatic start_jobs();
    start_jobs_program();

    // Ring the doorbell
    first_out_aw = -1;
    u_axil.write(REG_SQ_TAIL, num_desc % (1 << sq_size));
    doorbell_cycle = u_axil.write_accept_cycle;
    watch($sformatf("the job (CQ_TAIL expected %0d)", expect_cq_tail));
    progress($sformatf(
             "doorbell in cycle %0d: SQ_TAIL = %0d", doorbell_cycle, num_desc % (1 << sq_size)));
  endtask

  task automatic start_jobs_program();
    logic [31:0] data;
    csr_expect(REG_ID, REG_ID_VALUE, "ID");
    csr_read(REG_CONFIG, data);
    progress($sformatf("CONFIG 0x%08h", data));
    if (data[3:0] != 4'(LEVELS) || data[7:4] != 4'(DEEP_LEVELS) || data[15:8] != 8'(KEY_W) || data[23:16] != 8'(AXI_ID_W))
      error($sformatf("CONFIG 0x%08h does not match the build", data));

    csr_write(REG_SQ_BASE_LO, sq_base[31:0]);
    csr_write(REG_SQ_BASE_HI, {16'd0, sq_base[47:32]});
    csr_write(REG_SQ_SIZE, sq_size);
    csr_write(REG_CQ_BASE_LO, cq_base[31:0]);
    csr_write(REG_CQ_BASE_HI, {16'd0, cq_base[47:32]});
    csr_write(REG_CQ_SIZE, cq_size);
    csr_write(REG_EQ_BASE_LO, eq_base[31:0]);
    csr_write(REG_EQ_BASE_HI, {16'd0, eq_base[47:32]});
    csr_write(REG_EQ_SIZE, eq_size);
    csr_expect(REG_SQ_BASE_LO, {sq_base[31:6], 6'd0}, "SQ_BASE_LO");
    csr_expect(REG_SQ_BASE_HI, {16'd0, sq_base[47:32]}, "SQ_BASE_HI");
    csr_expect(REG_CQ_SIZE, cq_size, "CQ_SIZE");
    csr_expect(REG_EQ_BASE_LO, {eq_base[31:6], 6'd0}, "EQ_BASE_LO");

    // Write TIMEOUT one half at a time to exercise the strobes
    if (timeout_default) begin
      csr_expect(REG_TIMEOUT, TIMEOUT_RESET, "TIMEOUT reset value");
    end else begin
      csr_write(REG_TIMEOUT, {16'hDEAD, timeout_value[15:0]}, 4'b0011);
      csr_write(REG_TIMEOUT, {timeout_value[31:16], 16'hBEEF}, 4'b1100);
      csr_expect(REG_TIMEOUT, timeout_value, "TIMEOUT");
    end

    csr_write(REG_IRQ_ENABLE, 32'h7);
    csr_write(REG_CTRL, 32'h1);
    csr_expect(REG_CTRL, 32'h1, "CTRL");
    irq_events = 0;
  endtask

  // Poll CQ_TAIL and service the interrupt until the last record is in
  task automatic wait_done();
    logic [31:0] tail;
    logic [31:0] status;
    longint unsigned next_report = cycle + REPORT_EVERY;
    forever begin
      csr_read(REG_CQ_TAIL, tail);
      if (tail == expect_cq_tail) break;
      for (int i = 0; i < POLL_GAP && !irq && !u_dut.u_port_mon.stop_due; i++) @(negedge clk);
      if (u_dut.u_port_mon.stop_due) csr_write(REG_CTRL, u_dut.u_port_mon.take_stop());
      if (irq) begin
        csr_read(REG_IRQ_STATUS, status);
        if (status[2:0] == 3'd0) error("irq high with IRQ_STATUS clear");
        irq_events++;
        csr_write(REG_IRQ_STATUS, status);
      end
      if (cycle >= next_report) begin
        progress($sformatf(
                 "waiting: CQ_TAIL %0d of %0d, %0d reads and %0d writes outstanding",
                 tail,
                 expect_cq_tail,
                 rd_outstanding,
                 wr_outstanding
                 ));
        next_report = cycle + REPORT_EVERY;
      end
    end
    progress($sformatf("CQ_TAIL reached %0d", tail));

    // Let the block go idle and the write model drain
    do csr_read(REG_STATUS, status); while (status[0]);
    while (wr_outstanding != 0) @(negedge clk);
    repeat (SETTLE_CYCLES) @(negedge clk);
    progress("block idle");
    watch("the final checks");
  endtask

  task automatic check_registers();
    logic [31:0] status;
    csr_expect(REG_SQ_HEAD, expect_sq_head, "SQ_HEAD");
    csr_expect(REG_CQ_TAIL, expect_cq_tail, "CQ_TAIL");
    csr_expect(REG_EQ_TAIL, expect_eq_tail, "EQ_TAIL");
    foreach (counter_checks[i]) begin
      csr_expect(counter_checks[i].addr, counter_checks[i].value, $sformatf(
                 "counter 0x%03h", counter_checks[i].addr));
    end

    // Check the interrupt against IRQ_STATUS, then clear it
    csr_read(REG_IRQ_STATUS, status);
    if (status[2:0] != 3'd0) irq_events++;
    if (expect_cq_tail != 0 && irq_events == 0) error("no completion interrupt seen");
    if (irq !== (status[2:0] != 3'd0)) error($sformatf("irq %b with IRQ_STATUS 0x%h", irq, status));
    csr_write(REG_IRQ_STATUS, status);
    repeat (4) @(negedge clk);
    csr_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after clear");
    if (irq !== 1'b0) error("irq still high after IRQ_STATUS was cleared");
    progress($sformatf("registers checked, %0d interrupt events", irq_events));
  endtask

  function automatic void check_memory();
    int unsigned mismatches = 0;
    int unsigned stray = 0;
    foreach (expect_lines[i]) begin
      line_t actual = mem_read(expect_lines[i].addr);
      for (int b = 0; b < 64; b++) begin
        if (expect_lines[i].match[b] && actual[8*b+:8] !== expect_lines[i].data[8*b+:8]) begin
          if (mismatches < MAX_MISMATCH_PRINT)
            error($sformatf(
                  "byte %h reads %h, expected %h",
                  expect_lines[i].addr + 48'(b),
                  actual[8*b+:8],
                  expect_lines[i].data[8*b+:8]
                  ));
          mismatches++;
        end
      end
    end
    foreach (mem_written[line]) begin
      mask_t allowed = expect_write.exists(line) ? expect_write[line] : '0;
      mask_t bad = mem_written[line] & ~allowed;
      if (bad != '0) begin
        if (stray < MAX_MISMATCH_PRINT)
          error($sformatf("forbidden bytes written in line %h, mask %h", line, bad));
        stray++;
      end
    end
    if (mismatches > 0) error($sformatf("%0d bytes differ from expect.hex", mismatches));
    if (stray > 0) error($sformatf("%0d lines have forbidden bytes written", stray));
    progress($sformatf(
             "memory checked: %0d expected lines, %0d lines written",
             expect_lines.size(),
             mem_written.size()
             ));
  endfunction

  function automatic void report_measures();
    if (rate_enabled) begin
      real whole = 0.0;
      real window = 0.0;
      bit merge = mem_byte(sq_base) == 8'd1;
      int unsigned beats = out_w_cycles.size();
      int unsigned low = beats / 10;
      int unsigned high = beats - 1 - low;
      if (beats < 2 || entry_bytes_first == 0) begin
        error("measure_rate: fewer than two output W beats or unknown entry size");
      end else begin
        whole = real'(beats) * real'(64 / entry_bytes_first) / real'(last_out_w - first_out_w + 1);
        window = real'(high - low) * real'(64 / entry_bytes_first)
            / real'(out_w_cycles[high] - out_w_cycles[low]);
      end

      // Judge a merge over the steady-state window and a run formation over its whole output
      if (merge) begin
        $display("MEASURE %s_rate %.4f entries/cycle (steady-state window, target >= %.4f)",
                 case_name, window, rate_min);
        $display("MEASURE %s_rate_whole %.4f entries/cycle (whole output, no verdict)", case_name,
                 whole);
        if (window < rate_min)
          error($sformatf("steady-state merge rate %.4f below %.4f", window, rate_min));
      end else begin
        $display("MEASURE %s_rate %.4f entries/cycle (whole output, target >= %.4f)", case_name,
                 whole, rate_min);
        $display(
            "MEASURE %s_rate_middle %.4f entries/cycle (middle 80%% of output beats, no verdict)",
            case_name, window);
        if (whole < rate_min) error($sformatf("rate %.4f below %.4f", whole, rate_min));
      end
    end
    if (tail_rate_enabled) report_tail_rate();
`ifndef IBS_GATE
    fcst_report();
`endif
    u_dut.u_port_mon.report(case_name, entry_bytes_first, rate_enabled);
    if (first_write_enabled) begin
      longint delay = (first_out_aw < 0) ? -1 : first_out_aw - longint'(doorbell_cycle);
      $display("MEASURE %s_first_write %0d cycles (target <= %0d)", case_name, delay,
               first_write_max);
      if (delay < 0) error("measure_first_write: no output AW seen");
      else if (longint'(first_write_max) < delay)
        error($sformatf("first write after %0d cycles", delay));
    end
  endfunction

  // Rate over the last entries of the output, where the root drains one run at a time
  function automatic void report_tail_rate();
    int unsigned beats = out_w_cycles.size();
    int unsigned per_beat = (entry_bytes_first == 0) ? 0 : 64 / entry_bytes_first;
    int unsigned tail_beats = (per_beat == 0) ? 0 : tail_entries / per_beat;
    real rate;
    if (tail_beats == 0 || beats <= tail_beats) begin
      error("measure_tail_rate: output shorter than the tail or unknown entry size");
      return;
    end
    rate = real'(tail_beats * per_beat)
        / real'(out_w_cycles[beats-1] - out_w_cycles[beats-1-tail_beats]);
    $display("MEASURE %s_tail_rate %.4f entries/cycle over the last %0d entries (stated limit %.3f, floor %.3f)",
             case_name, rate, tail_beats * per_beat, tail_limit, tail_floor);
    if (rate < tail_floor) error($sformatf("tail rate %.4f below %.3f", rate, tail_floor));
  endfunction

  // Give the verdict of the case and stop
  task automatic finish_case();
    write_ids_final();
`ifndef IBS_GATE
    idle_budget_final();
`endif
    if (errors != 0) fail_now($sformatf("%0d errors", errors));
    $display("PASS %s", case_name);
    $fflush();
    $finish;
  endtask

  function automatic string base_name(string path);
    int last = path.len() - 1;
    while (last > 0 && path.getc(last) == "/") last--;
    for (int i = last; i >= 0; i--) begin
      if (path.getc(i) == "/") return path.substr(i + 1, last);
    end
    return path.substr(0, last);
  endfunction

`ifndef IBS_GATE
  `include "tb_ckpt.svh"
  `include "tb_ckpt_phases.svh"
  `include "tb_ckpt_faults.svh"
  `include "tb_fcst.svh"
  `include "tb_job_rules.svh"
`endif
  `include "tb_checks.svh"
  `include "tb_write_ids.svh"
`ifndef IBS_GATE
  `include "tb_seq.svh"
  `include "tb_soak.svh"
  `include "tb_idle_budget.svh"
`endif

  // Hold the assertions off until the first reset has reached every unit. The
  // reset registers start from random values, so a unit can run a cycle or two
  // from a random state before it.
  initial begin
    $assertoff;
    repeat (RESET_LATENCY) @(negedge clk);
    $asserton;
  end

  initial begin
    int  reset_at;
    bit  reset_first;
    byte esz;
    rst_n = 1'b0;
    case_name = "tb_top";
    if (!$value$plusargs("case=%s", case_dir)) fail_now("no +case=<dir> given");
    case_name = base_name(case_dir);
    void'($value$plusargs("name=%s", case_name));
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    reset_first = $test$plusargs("reset_first");
    void'($value$plusargs("reset_port=%s", reset_port));
    progress($sformatf("case %s from %s", case_name, case_dir));

    load_job();
    load_mem();
    load_expect();
    watch("reset and setup");
    esz = mem_byte(sq_base + 48'd1);
    entry_bytes_first = (esz == 0) ? 16 : (esz == 1) ? 32 : (esz == 2) ? 64 : 0;

    apply_reset(reset_first);

`ifndef IBS_GATE
    // Run a checkpoint plan instead of the static case
    if (ckpt_mode) begin
      ckpt_load_order();
      run_ckpt_plan();
      finish_case();
    end

    // Ring the doorbells of a job sequence at their planned times
    if (seq_mode) begin
      run_seq();
      finish_case();
    end

    // Run the soak's jobs with their gaps, stops and faults
    if (soak_mode) begin
      soak_run();
      finish_case();
    end
`endif

    // Reset while one port is busy, then run the case again
    if (reset_port != "") begin
      reset_on_port(reset_port, reset_at);
    end else if (reset_at > 0) begin

      // Interrupt a first run of the case with a reset while bursts are in flight
      start_jobs();
      repeat (reset_at) @(negedge clk);
      while (rd_outstanding == 0 && wr_outstanding == 0) @(negedge clk);
      progress($sformatf(
               "reset in mid-traffic: %0d reads and %0d writes outstanding",
               rd_outstanding,
               wr_outstanding
               ));
      watch("the mid-traffic reset");
      apply_reset(1'b1);
      clear_run_state();
      load_mem();
    end

    start_jobs();
    wait_done();
    check_late_window();
    write_ids_counters("at the end");
    check_registers();
    check_memory();
    report_measures();
    finish_case();
  end

endmodule
