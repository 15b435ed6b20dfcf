// Reset on one port

  localparam logic [11:0] REG_RD_STRAY = 12'h120;
  localparam logic [11:0] REG_WR_STRAY = 12'h12C;

  string reset_port = "";
  bit reset_watch = 1'b0;
  bit reset_seen_low = 1'b0;
  int unsigned edges_low = 0;
  int unsigned edges_high = 0;
  longint unsigned release_at = 0;
  longint first_stray_cycle = -1;
  int unsigned reset_quiet_cycles = 0;

  // Count the edges since rst_n last changed
  always @(posedge clk) begin
    if (!rst_n) begin
      edges_low  <= edges_high > 0 ? 1 : edges_low + 1;
      edges_high <= 0;
    end else begin
      edges_high <= edges_high + 1;
    end
  end

  // Check every VALID and READY output from RESET_LATENCY edges into the reset
  // until the ports accept again
  always @(negedge clk) begin
    if (reset_watch && edges_low >= RESET_LATENCY && edges_high < RESET_LATENCY) begin
      check_outputs_quiet($sformatf("%0d edges into reset and %0d after it", edges_low, edges_high));
      reset_quiet_cycles++;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) reset_seen_low <= 1'b1;
    else if (reset_seen_low) begin
      reset_seen_low <= 1'b0;
      release_at <= cycle + 1;
    end
  end

  // Note the first late response taken after the reset
  always @(posedge clk) begin
    if (rst_n && first_stray_cycle < 0
        && ((m_axi_rd_rvalid && m_axi_rd_rready && u_rd_mem.stray_beat)
        || (m_axi_wr_bvalid && m_axi_wr_bready && u_wr_mem.stray_b)))
      first_stray_cycle = longint'(cycle);
  end

  // Add late responses to the counter that must count them
  function automatic void expect_more(logic [11:0] addr, int unsigned count);
    foreach (counter_checks[i]) begin
      if (counter_checks[i].addr == addr) begin
        counter_checks[i].value += count;
        return;
      end
    end
    counter_checks.push_back('{addr: addr, value: count});
  endfunction

  // Wait until the chosen port carries traffic
  task automatic wait_port_traffic(string port);
    forever begin
      @(negedge clk);
      case (port)
        "rd": if (m_axi_rd_rvalid && rd_outstanding >= 2) return;
        "wr": if (m_axi_wr_wvalid && wr_outstanding >= 2) return;
        "axil": if (rd_outstanding > 0 || wr_outstanding > 0) return;
        default: fail_now($sformatf("unknown reset port '%s'", port));
      endcase
    end
  endtask

  // Start the case, reset it while the port is busy, and check the first cycle after
  task automatic reset_on_port(string port, int unsigned reset_at);
    int unsigned strays;
    logic [31:0] value;
    bit late = !$test$plusargs("reset_no_late");
    start_jobs();
    repeat (reset_at) @(negedge clk);
    wait_port_traffic(port);

    // Leave an AXI-Lite write and read waiting for their responses
    if (port == "axil") begin
      u_axil.write_held(REG_TIMEOUT, 32'h0000_1234);
      u_axil.read_held(REG_ID);
      progress("AXI-Lite write and read responses held at the reset");
    end
    progress($sformatf(
             "reset on the %s port: %0d reads and %0d writes outstanding",
             port,
             rd_outstanding,
             wr_outstanding
             ));
    u_rd_mem.strays_after_reset = late && port == "rd";
    u_wr_mem.strays_after_reset = late && port == "wr";
    u_rd_mem.strays_sent = 0;
    u_wr_mem.strays_sent = 0;
    first_stray_cycle = -1;
    reset_quiet_cycles = 0;
    reset_watch = 1'b1;
    watch("the reset on one port");
    apply_reset(1'b1);
    reset_watch = 1'b0;
    u_rd_mem.strays_after_reset = 1'b0;
    u_wr_mem.strays_after_reset = 1'b0;
    if (reset_quiet_cycles < RESET_CYCLES)
      error($sformatf("outputs checked in %0d cycles around the reset only", reset_quiet_cycles));

    // Late responses go out in the first cycle and must be dropped and counted
    strays = (port == "rd") ? u_rd_mem.strays_sent : u_wr_mem.strays_sent;
    if (late && port != "axil") begin
      if (strays == 0) error($sformatf("no late response was taken on the %s port", port));
      else if (first_stray_cycle != longint'(release_at + RESET_LATENCY - 1))
        error($sformatf(
              "first late response taken in cycle %0d, the ports first accept in cycle %0d",
              first_stray_cycle,
              release_at + RESET_LATENCY - 1
              ));
      expect_more(port == "rd" ? REG_RD_STRAY : REG_WR_STRAY, strays);
      progress($sformatf(
               "%0d late responses taken on the %s port from cycle %0d", strays, port,
               first_stray_cycle));
    end

    // A write accepted before the reset leaves no trace
    if (port == "axil") csr_expect(REG_TIMEOUT, TIMEOUT_RESET, "TIMEOUT after the reset");
    csr_read(REG_STATUS, value);
    if (value[0]) error($sformatf("STATUS 0x%08h shows a job after the reset", value));
    clear_run_state();
    load_mem();
  endtask
