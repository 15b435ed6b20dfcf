// CSR block testbench

`timescale 1ns / 1ps

module tb_csr;
  import ibs_pkg::*;

  localparam int unsigned LEVELS = 12;
  localparam int unsigned DEEP_LEVELS = 7;
  localparam int unsigned KEY_W = 132;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned ERR_COUNTERS = 25;

  // Register names and addresses as software sees them
  localparam logic [11:0] A_JOBS_DONE = 12'h180;
  localparam logic [11:0] A_JOBS_FAILED = 12'h184;
  localparam logic [11:0] A_BUSY_LO = 12'h188;
  localparam logic [11:0] A_BUSY_HI = 12'h18C;
  localparam logic [11:0] A_OUT_LO = 12'h190;
  localparam logic [11:0] A_OUT_HI = 12'h194;
  localparam logic [11:0] A_PRED_HOLD = 12'h198;
  localparam logic [11:0] A_RD_BEATS = 12'h19C;
  localparam logic [11:0] A_FIRST_WRITE = 12'h1A0;
  localparam logic [11:0] A_TREE_DEFER = 12'h1A4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  evt_t evt;
  logic irq;

  logic [11:0] awaddr;
  logic awvalid;
  logic awready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [11:0] araddr;
  logic arvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned abort_pulses = 0;
  int unsigned preempt_pulses = 0;
  longint unsigned cycle = 0;

  ibs_csr_if csr_bus ();

  ibs_csr #(
      .LEVELS(LEVELS),
      .DEEP_LEVELS(DEEP_LEVELS),
      .KEY_W(KEY_W)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .csr(csr_bus.csr),
      .evt(evt),
      .irq(irq),
      .s_axil_awaddr(awaddr),
      .s_axil_awprot(3'd0),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wdata(wdata),
      .s_axil_wstrb(wstrb),
      .s_axil_wvalid(wvalid),
      .s_axil_wready(wready),
      .s_axil_bresp(bresp),
      .s_axil_bvalid(bvalid),
      .s_axil_bready(bready),
      .s_axil_araddr(araddr),
      .s_axil_arprot(3'd0),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_rdata(rdata),
      .s_axil_rresp(rresp),
      .s_axil_rvalid(rvalid),
      .s_axil_rready(rready)
  );

  always #1 clk = ~clk;

  // Count cycles and command pulses
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && csr_bus.abort) abort_pulses <= abort_pulses + 1;
    if (rst_n && csr_bus.preempt) preempt_pulses <= preempt_pulses + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_csr: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // Check ready and valid outputs while reset is held
  logic reset_applied = 1'b0;
  always @(posedge clk) reset_applied <= !rst_n;

  always @(negedge clk) begin
    #0.5;
    if (!rst_n && reset_applied && (awready || wready || arready)) begin
      $display("ERROR ready high during reset");
      errors++;
    end
    if (!rst_n && reset_applied && (bvalid || rvalid || irq)) begin
      $display("ERROR valid or irq high during reset");
      errors++;
    end
  end

  task automatic check(input string what, input logic ok);
    checks++;
    if (!ok) begin
      $display("ERROR %s", what);
      errors++;
    end
  endtask

  task automatic check_eq(input string what, input logic [63:0] seen, input logic [63:0] expected);
    check($sformatf("%s: seen %h expected %h", what, seen, expected), seen === expected);
  endtask

  // Put every input in its idle state
  task automatic clear_inputs();
    awvalid = 1'b0;
    awaddr = '0;
    wvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    bready = 1'b0;
    arvalid = 1'b0;
    araddr = '0;
    rready = 1'b0;
    evt = '0;
    csr_bus.busy = 1'b0;
    csr_bus.draining = 1'b0;
    csr_bus.cq_full_wait = 1'b0;
    csr_bus.wr_ids_retired = 1'b0;
    csr_bus.cur_opcode = '0;
    csr_bus.cur_tag = '0;
    csr_bus.sq_head = '0;
    csr_bus.cq_tail = '0;
    csr_bus.eq_tail = '0;
    csr_bus.rf_active = 1'b0;
    csr_bus.rf_tiles = '0;
    csr_bus.job_start = 1'b0;
    csr_bus.enable_clr = 1'b0;
    csr_bus.cq_written = 1'b0;
    csr_bus.eq_written = 1'b0;
    csr_bus.eq_dropped = 1'b0;
    csr_bus.job_good = 1'b0;
    csr_bus.job_failed = 1'b0;
    csr_bus.ckpt_info = '0;
    csr_bus.ckpt_cycles = '0;
    csr_bus.ckpt_cycles_valid = 1'b0;
  endtask

  task automatic reset_dut(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    clear_inputs();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Drive AW, W and B, each after its own delay in cycles
  task automatic axil_write(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb = 4'hF, input int aw_delay = 0,
                            input int w_delay = 0, input int b_delay = 0);
    fork
      begin
        repeat (aw_delay) @(negedge clk);
        awaddr  = addr;
        awvalid = 1'b1;
        forever begin
          logic taken;
          #0.5 taken = awready;
          @(negedge clk);
          if (taken) break;
        end
        awvalid = 1'b0;
      end
      begin
        repeat (w_delay) @(negedge clk);
        wdata  = data;
        wstrb  = strb;
        wvalid = 1'b1;
        forever begin
          logic taken;
          #0.5 taken = wready;
          @(negedge clk);
          if (taken) break;
        end
        wvalid = 1'b0;
      end
    join
    repeat (b_delay) @(negedge clk);
    bready = 1'b1;
    forever begin
      logic taken;
      #0.5 taken = bvalid;
      if (taken) check_eq("bresp", 64'(bresp), 64'(RESP_OKAY));
      @(negedge clk);
      if (taken) break;
    end
    bready = 1'b0;
  endtask

  // Drive AW and W together without taking B
  task automatic axil_send(input logic [11:0] addr, input logic [31:0] data);
    awaddr  = addr;
    awvalid = 1'b1;
    wdata   = data;
    wstrb   = 4'hF;
    wvalid  = 1'b1;
    forever begin
      logic taken;
      #0.5 taken = awready && wready;
      @(negedge clk);
      if (taken) break;
    end
    awvalid = 1'b0;
    wvalid  = 1'b0;
  endtask

  // Drive AR and take R after a delay
  task automatic axil_read(input logic [11:0] addr, output logic [31:0] data,
                           input int r_delay = 0);
    araddr  = addr;
    arvalid = 1'b1;
    forever begin
      logic taken;
      #0.5 taken = arready;
      @(negedge clk);
      if (taken) break;
    end
    arvalid = 1'b0;
    repeat (r_delay) @(negedge clk);
    rready = 1'b1;
    forever begin
      logic taken;
      #0.5 taken = rvalid;
      if (taken) begin
        data = rdata;
        check_eq("rresp", 64'(rresp), 64'(RESP_OKAY));
      end
      @(negedge clk);
      if (taken) break;
    end
    rready = 1'b0;
  endtask

  task automatic read_check(input logic [11:0] addr, input logic [31:0] expected,
                            input string what = "");
    logic [31:0] value;
    axil_read(addr, value);
    check_eq($sformatf("read %03h %s", addr, what), 64'(value), 64'(expected));
  endtask

  // Pulse one event bit for one cycle
  task automatic pulse_event(input int unsigned index);
    evt_t bits;
    bits = '0;
    bits[index] = 1'b1;
    evt = bits;
    @(negedge clk);
    evt = '0;
  endtask

  // Error counter events in address order
  function automatic int unsigned err_event_bit(input int unsigned counter);
    evt_t bits;
    bits = '0;
    unique case (counter)
      0: bits.ecc_pay_corr = 1'b1;
      1: bits.ecc_pay_uncorr = 1'b1;
      2: bits.ecc_key_corr = 1'b1;
      3: bits.ecc_key_uncorr = 1'b1;
      4: bits.rd_retry = 1'b1;
      5: bits.rd_slverr = 1'b1;
      6: bits.rd_decerr = 1'b1;
      7: bits.rd_timeout = 1'b1;
      8: bits.rd_stray = 1'b1;
      9: bits.wr_err = 1'b1;
      10: bits.wr_timeout = 1'b1;
      11: bits.wr_stray = 1'b1;
      12: bits.in_order = 1'b1;
      13: bits.out_order = 1'b1;
      14: bits.err_dropped = 1'b1;
      15: bits.state_corr = 1'b1;
      16: bits.state_uncorr = 1'b1;
      17: bits.tree_parity = 1'b1;
      18: bits.ckpt_corr = 1'b1;
      19: bits.ckpt_uncorr = 1'b1;
      20: bits.tree_table = 1'b1;
      21: bits.free_corr = 1'b1;
      22: bits.order_corr = 1'b1;
      23: bits.out_corr = 1'b1;
      default: bits.offset_corr = 1'b1;
    endcase
    for (int i = 0; i < $bits(evt_t); i++) begin
      if (bits[i]) return i;
    end
    return 0;
  endfunction

  // Wait for the cycle in which the pending write is applied
  task automatic wait_write_fire();
    do begin
      @(negedge clk);
      #0.5;
    end while (!u_dut.write_fire);
  endtask

  // Read a 64-bit counter as LO then HI
  task automatic read_pair(input logic [11:0] lo_addr, output logic [63:0] value);
    logic [31:0] lo;
    logic [31:0] hi;
    axil_read(lo_addr, lo);
    repeat (24) @(negedge clk);
    axil_read(lo_addr + 12'h4, hi);
    value = {hi, lo};
  endtask

  // Reset values
  task automatic test_reset_values();
    logic [11:0] unlisted[8] = '{
        12'h01C,
        12'h034,
        12'h03C,
        12'h054,
        12'h0FC,
        12'h148,
        12'h1A8,
        12'hFFC
    };
    $display("checking reset values");
    read_check(REG_ID, REG_ID_VALUE, "ID");
    read_check(REG_CONFIG, {8'd0, 8'd7, 8'(KEY_W), 4'(DEEP_LEVELS), 4'(LEVELS)}, "CONFIG");
    read_check(REG_TIMEOUT, 32'h0010_0000, "TIMEOUT");
    for (logic [11:0] a = 12'h008; a <= 12'h070; a += 12'h4) begin
      if (a != REG_TIMEOUT) read_check(a, 32'd0, "ring and control");
    end
    for (logic [11:0] a = 12'h100; a <= 12'h144; a += 12'h4) read_check(a, 32'd0, "error counter");
    for (logic [11:0] a = 12'h180; a <= 12'h1A4; a += 12'h4) read_check(a, 32'd0, "perf counter");
    foreach (unlisted[i]) read_check(unlisted[i], 32'd0, "unlisted");
    check("irq low after reset", irq == 1'b0);
  endtask

  // Access types and write masks
  task automatic test_access_types();
    $display("checking access types");
    axil_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    read_check(REG_IRQ_ENABLE, 32'h7);
    axil_write(REG_IRQ_ENABLE, 32'h0);
    axil_write(REG_TIMEOUT, 32'hFFFF_FFFF);
    read_check(REG_TIMEOUT, 32'hFFFF_FFFF);
    check_eq("timeout out", 64'(csr_bus.timeout), 64'hFFFF_FFFF);
    axil_write(REG_SQ_BASE_LO, 32'hFFFF_FFFF);
    read_check(REG_SQ_BASE_LO, 32'hFFFF_FFC0);
    axil_write(REG_SQ_BASE_HI, 32'hFFFF_FFFF);
    read_check(REG_SQ_BASE_HI, 32'h0000_FFFF);
    axil_write(REG_SQ_SIZE, 32'hFFFF_FFFF);
    read_check(REG_SQ_SIZE, 32'hF);
    axil_write(REG_SQ_TAIL, 32'hFFFF_FFFF);
    read_check(REG_SQ_TAIL, 32'hFFFF);
    check_eq("sq_base out", 64'(csr_bus.sq_base), 64'hFFFF_FFFF_FFC0);
    axil_write(REG_CQ_BASE_LO, 32'h1234_5678);
    axil_write(REG_CQ_BASE_HI, 32'h0000_9ABC);
    axil_write(REG_CQ_SIZE, 32'h3);
    axil_write(REG_CQ_HEAD, 32'hABCD_0005);
    read_check(REG_CQ_BASE_LO, 32'h1234_5640);
    read_check(REG_CQ_BASE_HI, 32'h9ABC);
    read_check(REG_CQ_SIZE, 32'h3);
    read_check(REG_CQ_HEAD, 32'h0005);
    check_eq("cq_base out", 64'(csr_bus.cq_base), 64'h9ABC_1234_5640);
    check_eq("cq_head out", 64'(csr_bus.cq_head), 64'h5);
    axil_write(REG_EQ_BASE_LO, 32'h0000_0FC0);
    axil_write(REG_EQ_BASE_HI, 32'h0000_0001);
    axil_write(REG_EQ_SIZE, 32'h2);
    axil_write(REG_EQ_HEAD, 32'h0000_0003);
    check_eq("eq_base out", 64'(csr_bus.eq_base), 64'h0001_0000_0FC0);
    check_eq("eq_size out", 64'(csr_bus.eq_size), 64'h2);
    check_eq("eq_head out", 64'(csr_bus.eq_head), 64'h3);

    // Read-only registers ignore writes
    axil_write(REG_ID, 32'h0);
    read_check(REG_ID, REG_ID_VALUE, "ID after write");
    axil_write(REG_CONFIG, 32'h0);
    read_check(REG_CONFIG, {8'd0, 8'd7, 8'(KEY_W), 4'(DEEP_LEVELS), 4'(LEVELS)},
               "CONFIG after write");
    csr_bus.sq_head = 16'h0011;
    csr_bus.cq_tail = 16'h0022;
    csr_bus.eq_tail = 16'h0033;
    axil_write(REG_SQ_HEAD, 32'hFFFF);
    axil_write(REG_CQ_TAIL, 32'hFFFF);
    axil_write(REG_EQ_TAIL, 32'hFFFF);
    axil_write(REG_STATUS, 32'hFFFF_FFFF);
    read_check(REG_SQ_HEAD, 32'h11);
    read_check(REG_CQ_TAIL, 32'h22);
    read_check(REG_EQ_TAIL, 32'h33);

    // Checkpoint status and the stop-to-record time
    $display("checking CKPT_INFO and CKPT_CYCLES");
    csr_bus.ckpt_info = 4'b1001;
    axil_write(REG_CKPT_INFO, 32'h0);
    read_check(REG_CKPT_INFO, 32'h9, "CKPT_INFO mirrors the engine");
    csr_bus.ckpt_info = '0;
    read_check(12'h1AC, 32'h0, "CKPT_CYCLES after reset");
    @(negedge clk);
    csr_bus.ckpt_cycles = 32'd2345;
    csr_bus.ckpt_cycles_valid = 1'b1;
    @(negedge clk);
    csr_bus.ckpt_cycles_valid = 1'b0;
    csr_bus.ckpt_cycles = 32'd7;
    read_check(12'h1AC, 32'd2345, "CKPT_CYCLES holds the last stop");
    axil_write(12'h1AC, 32'h1);
    read_check(12'h1AC, 32'h0, "CKPT_CYCLES cleared by a write");
    read_check(REG_STATUS, 32'h0);
    axil_write(12'h0FC, 32'hFFFF_FFFF);
    read_check(12'h0FC, 32'h0, "unlisted after write");

    // Status mirrors the engine
    csr_bus.busy = 1'b1;
    csr_bus.draining = 1'b1;
    csr_bus.cq_full_wait = 1'b1;
    csr_bus.cur_opcode = 8'h01;
    csr_bus.cur_tag = 16'hBEEF;
    read_check(REG_STATUS, 32'hBEEF_0107, "STATUS fields");
    csr_bus.wr_ids_retired = 1'b1;
    read_check(REG_STATUS, 32'hBEEF_010F, "STATUS with WR_IDS_RETIRED");
    csr_bus.wr_ids_retired = 1'b0;
    csr_bus.rf_active = 1'b1;
    csr_bus.rf_tiles = 16'h0123;
    axil_write(REG_RF_STATUS, 32'h0);
    read_check(REG_RF_STATUS, 32'h0123_0001, "RF_STATUS fields");
    csr_bus.rf_active = 1'b0;
    csr_bus.rf_tiles = '0;
    csr_bus.busy = 1'b0;
    csr_bus.draining = 1'b0;
    csr_bus.cq_full_wait = 1'b0;
    csr_bus.cur_opcode = '0;
    csr_bus.cur_tag = '0;
  endtask

  // Byte strobes
  task automatic test_strobes();
    $display("checking byte strobes");
    axil_write(REG_TIMEOUT, 32'h1122_3344);
    axil_write(REG_TIMEOUT, 32'hAABB_CCDD, 4'b0101);
    read_check(REG_TIMEOUT, 32'h11BB_33DD, "strobe 0101");
    axil_write(REG_TIMEOUT, 32'h5566_7788, 4'b1000);
    read_check(REG_TIMEOUT, 32'h55BB_33DD, "strobe 1000");
    axil_write(REG_TIMEOUT, 32'h0, 4'b0000);
    read_check(REG_TIMEOUT, 32'h55BB_33DD, "strobe 0000");
    axil_write(REG_SQ_TAIL, 32'h0000_1234);
    axil_write(REG_SQ_TAIL, 32'h0000_5600, 4'b0010);
    read_check(REG_SQ_TAIL, 32'h0000_5634, "doorbell high byte");
    axil_write(REG_SQ_BASE_LO, 32'h0000_0000);
    axil_write(REG_SQ_BASE_LO, 32'hFFFF_FFFF, 4'b0001);
    read_check(REG_SQ_BASE_LO, 32'h0000_00C0, "base low byte");
    axil_write(REG_CTRL, 32'h0000_0001, 4'b1110);
    read_check(REG_CTRL, 32'h0, "CTRL without byte 0");
    axil_write(REG_TIMEOUT, 32'h0010_0000);
  endtask

  // Commands and the enable bit
  task automatic test_ctrl();
    int unsigned aborts;
    int unsigned preempts;
    $display("checking CTRL commands");
    aborts   = abort_pulses;
    preempts = preempt_pulses;
    axil_write(REG_CTRL, 32'h1);
    read_check(REG_CTRL, 32'h1, "enable set");
    check("enable out", csr_bus.enable);
    axil_write(REG_CTRL, 32'h3);
    read_check(REG_CTRL, 32'h1, "abort reads 0");
    axil_write(REG_CTRL, 32'h5);
    read_check(REG_CTRL, 32'h1, "preempt reads 0");
    axil_write(REG_CTRL, 32'h7);
    repeat (2) @(negedge clk);
    check_eq("abort pulses", 64'(abort_pulses - aborts), 64'd2);
    check_eq("preempt pulses", 64'(preempt_pulses - preempts), 64'd1);

    // Clear from the engine
    @(negedge clk);
    csr_bus.enable_clr = 1'b1;
    @(negedge clk);
    csr_bus.enable_clr = 1'b0;
    read_check(REG_CTRL, 32'h0, "enable cleared by engine");

    // A write in the clear cycle wins
    fork
      axil_write(REG_CTRL, 32'h1);
      begin
        wait_write_fire();
        csr_bus.enable_clr = 1'b1;
        @(negedge clk);
        csr_bus.enable_clr = 1'b0;
      end
    join
    read_check(REG_CTRL, 32'h1, "write wins over enable clear");
    axil_write(REG_CTRL, 32'h0);
  endtask

  // Base and size writes while enabled or busy
  task automatic test_config_lock();
    $display("checking base and size lock");
    axil_write(REG_SQ_BASE_LO, 32'h0000_1000);
    axil_write(REG_CQ_SIZE, 32'h4);
    axil_write(REG_CTRL, 32'h1);
    axil_write(REG_SQ_BASE_LO, 32'h0000_2000);
    axil_write(REG_SQ_BASE_HI, 32'h0000_0002);
    axil_write(REG_SQ_SIZE, 32'h5);
    axil_write(REG_CQ_BASE_LO, 32'h0000_3000);
    axil_write(REG_CQ_BASE_HI, 32'h0000_0003);
    axil_write(REG_CQ_SIZE, 32'h6);
    axil_write(REG_EQ_BASE_LO, 32'h0000_4000);
    axil_write(REG_EQ_BASE_HI, 32'h0000_0004);
    axil_write(REG_EQ_SIZE, 32'h7);
    read_check(REG_SQ_BASE_LO, 32'h0000_1000, "locked by enable");
    read_check(REG_CQ_SIZE, 32'h4, "locked by enable");
    read_check(REG_EQ_SIZE, 32'h2, "locked by enable");
    axil_write(REG_SQ_TAIL, 32'h0000_0009);
    axil_write(REG_CQ_HEAD, 32'h0000_0008);
    axil_write(REG_EQ_HEAD, 32'h0000_0007);
    read_check(REG_SQ_TAIL, 32'h9, "doorbell while enabled");
    read_check(REG_CQ_HEAD, 32'h8, "CQ_HEAD while enabled");
    read_check(REG_EQ_HEAD, 32'h7, "EQ_HEAD while enabled");
    axil_write(REG_CTRL, 32'h0);
    csr_bus.busy = 1'b1;
    axil_write(REG_SQ_BASE_LO, 32'h0000_2000);
    axil_write(REG_CQ_BASE_HI, 32'h0000_0003);
    axil_write(REG_EQ_SIZE, 32'h7);
    axil_write(REG_TIMEOUT, 32'h0000_0100);
    read_check(REG_SQ_BASE_LO, 32'h0000_1000, "locked by busy");
    read_check(REG_CQ_BASE_HI, 32'h9ABC, "locked by busy");
    read_check(REG_EQ_SIZE, 32'h2, "locked by busy");
    read_check(REG_TIMEOUT, 32'h0000_0100, "TIMEOUT while busy");
    csr_bus.busy = 1'b0;
    axil_write(REG_SQ_BASE_LO, 32'h0000_2000);
    read_check(REG_SQ_BASE_LO, 32'h0000_2000, "unlocked");
    axil_write(REG_TIMEOUT, 32'h0010_0000);
  endtask

  // Interrupt status, enable and races
  task automatic test_irq();
    $display("checking interrupt");
    @(negedge clk);
    csr_bus.cq_written = 1'b1;
    @(negedge clk);
    csr_bus.cq_written = 1'b0;
    csr_bus.eq_written = 1'b1;
    @(negedge clk);
    csr_bus.eq_written = 1'b0;
    csr_bus.eq_dropped = 1'b1;
    @(negedge clk);
    csr_bus.eq_dropped = 1'b0;
    read_check(REG_IRQ_STATUS, 32'h7, "all set");
    read_check(12'h138, 32'd1, "ERR_DROPPED from engine");
    axil_write(12'h138, 32'h0);
    check("irq low while disabled", !irq);
    axil_write(REG_IRQ_ENABLE, 32'h2);
    repeat (2) @(negedge clk);
    check("irq high", irq);
    axil_write(REG_IRQ_STATUS, 32'h2);
    read_check(REG_IRQ_STATUS, 32'h5, "EQ cleared");
    repeat (2) @(negedge clk);
    check("irq low after W1C", !irq);
    axil_write(REG_IRQ_STATUS, 32'h5, 4'b1110);
    read_check(REG_IRQ_STATUS, 32'h5, "W1C without byte 0");
    axil_write(REG_IRQ_STATUS, 32'h4);
    read_check(REG_IRQ_STATUS, 32'h1, "EQ_DROP cleared");

    // Set and clear in one cycle keeps the bit
    fork
      axil_write(REG_IRQ_STATUS, 32'h1);
      begin
        wait_write_fire();
        csr_bus.cq_written = 1'b1;
        @(negedge clk);
        csr_bus.cq_written = 1'b0;
      end
    join
    read_check(REG_IRQ_STATUS, 32'h1, "set wins over W1C");
    axil_write(REG_IRQ_ENABLE, 32'h1);
    repeat (2) @(negedge clk);
    check("irq from CQ", irq);
    axil_write(REG_IRQ_STATUS, 32'h1);
    repeat (2) @(negedge clk);
    check("irq low at end", !irq);
    read_check(REG_IRQ_STATUS, 32'h0, "all clear");
    axil_write(REG_IRQ_ENABLE, 32'h0);
  endtask

  // Error counters, one event bit each
  task automatic test_err_counters();
    $display("checking error counters");
    for (int c = 0; c < ERR_COUNTERS; c++) begin
      int unsigned bit_index;
      bit_index = err_event_bit(c);
      for (int n = 0; n <= c; n++) pulse_event(bit_index);
      for (int other = 0; other < ERR_COUNTERS; other++) begin
        read_check(REG_CNT_BASE + 12'(4 * other), other == c ? 32'(c + 1) : 32'd0, $sformatf(
                   "counter %0d after event %0d", other, c));
      end
      axil_write(REG_CNT_BASE + 12'(4 * c), 32'h0, 4'b0001);
      read_check(REG_CNT_BASE + 12'(4 * c), 32'd0, "cleared");
    end

    axil_write(REG_IRQ_STATUS, 32'h7);

    // A clear in the event cycle wins
    for (int c = 0; c < ERR_COUNTERS; c += 5) begin
      int unsigned bit_index;
      bit_index = err_event_bit(c);
      pulse_event(bit_index);
      pulse_event(bit_index);
      fork
        axil_write(REG_CNT_BASE + 12'(4 * c), 32'hFFFF_FFFF);
        begin
          wait_write_fire();
          pulse_event(bit_index);
        end
      join
      read_check(REG_CNT_BASE + 12'(4 * c), 32'd0, "clear wins");
      pulse_event(bit_index);
      read_check(REG_CNT_BASE + 12'(4 * c), 32'd1, "counts after clear");
      axil_write(REG_CNT_BASE + 12'(4 * c), 32'h0);
    end
  endtask

  // Pulse an engine event for one cycle
  task automatic pulse_job(input bit good);
    @(negedge clk);
    if (good) csr_bus.job_good = 1'b1;
    else csr_bus.job_failed = 1'b1;
    @(negedge clk);
    csr_bus.job_good   = 1'b0;
    csr_bus.job_failed = 1'b0;
  endtask

  // Performance counters
  task automatic test_perf_counters();
    logic [63:0] pair;
    logic [31:0] value;
    $display("checking performance counters");
    repeat (3) pulse_job(1);
    repeat (2) pulse_job(0);
    read_check(A_JOBS_DONE, 32'd3, "JOBS_DONE");
    read_check(A_JOBS_FAILED, 32'd2, "JOBS_FAILED");
    fork
      axil_write(A_JOBS_DONE, 32'h0);
      begin
        wait_write_fire();
        csr_bus.job_good = 1'b1;
        @(negedge clk);
        csr_bus.job_good = 1'b0;
      end
    join
    read_check(A_JOBS_DONE, 32'd0, "JOBS_DONE clear wins");
    axil_write(A_JOBS_FAILED, 32'h0);
    read_check(A_JOBS_FAILED, 32'd0, "JOBS_FAILED cleared");

    for (int n = 0; n < 5; n++) begin
      evt.pred_hold = 1'b1;
      evt.rd_beat = n < 4;
      evt.tree_defer = n < 3;
      evt.out_entry = n < 2;
      @(negedge clk);
    end
    evt = '0;
    read_check(A_PRED_HOLD, 32'd5, "PRED_HOLD");
    read_check(A_RD_BEATS, 32'd4, "RD_BEATS");
    read_check(A_TREE_DEFER, 32'd3, "TREE_DEFER");
    read_check(A_OUT_LO, 32'd2, "OUT_ENTRIES_LO");
    read_check(A_OUT_HI, 32'd0, "OUT_ENTRIES_HI");
    axil_write(A_PRED_HOLD, 32'h0);
    axil_write(A_RD_BEATS, 32'h0);
    axil_write(A_TREE_DEFER, 32'h0);
    axil_write(A_OUT_HI, 32'h0);
    read_check(A_PRED_HOLD, 32'd0, "PRED_HOLD cleared");
    read_check(A_RD_BEATS, 32'd0, "RD_BEATS cleared");
    read_check(A_TREE_DEFER, 32'd0, "TREE_DEFER cleared");
    read_check(A_OUT_LO, 32'd0, "OUT_ENTRIES cleared by HI write");

    // Busy cycles
    axil_write(A_BUSY_LO, 32'h0);
    @(negedge clk);
    csr_bus.busy = 1'b1;
    repeat (37) @(negedge clk);
    csr_bus.busy = 1'b0;
    read_pair(A_BUSY_LO, pair);
    check_eq("BUSY_CYCLES", pair, 64'd37);

    // First write time, kept across the next job start
    @(negedge clk);
    csr_bus.job_start = 1'b1;
    @(negedge clk);
    csr_bus.job_start = 1'b0;
    repeat (40) @(negedge clk);
    evt.first_aw = 1'b1;
    @(negedge clk);
    evt.first_aw = 1'b0;
    read_check(A_FIRST_WRITE, 32'd41, "FIRST_WRITE");
    csr_bus.job_start = 1'b1;
    @(negedge clk);
    csr_bus.job_start = 1'b0;
    repeat (10) @(negedge clk);
    read_check(A_FIRST_WRITE, 32'd41, "FIRST_WRITE held over job start");
    evt.first_aw = 1'b1;
    @(negedge clk);
    evt.first_aw = 1'b0;
    axil_read(A_FIRST_WRITE, value);
    check("FIRST_WRITE second job", value > 32'd10 && value < 32'd41);
    evt.first_aw = 1'b1;
    @(negedge clk);
    evt.first_aw = 1'b0;
    axil_read(A_FIRST_WRITE, pair[31:0]);
    check_eq("FIRST_WRITE only first AW", 64'(pair[31:0]), 64'(value));
    axil_write(A_FIRST_WRITE, 32'h0);
    read_check(A_FIRST_WRITE, 32'd0, "FIRST_WRITE cleared");
  endtask

  // Upper halves hold the value seen when LO was read
  task automatic test_snapshot();
    logic [31:0] lo;
    logic [31:0] hi;
    $display("checking LO/HI snapshot");
    @(negedge clk);
    force u_dut.busy_cycles = 64'h0000_0001_FFFF_FF00;
    force u_dut.out_entries = 64'h0000_0004_FFFF_FFF0;
    @(negedge clk);
    release u_dut.busy_cycles;
    release u_dut.out_entries;
    csr_bus.busy  = 1'b1;
    evt.out_entry = 1'b1;
    axil_read(A_BUSY_LO, lo);
    check("BUSY_LO near wrap", lo >= 32'hFFFF_FF00);
    repeat (300) @(negedge clk);
    axil_read(A_BUSY_HI, hi);
    check_eq("BUSY_HI snapshot", 64'(hi), 64'h1);
    axil_read(A_BUSY_LO, lo);
    check("BUSY_LO wrapped", lo < 32'h0000_0100);
    axil_read(A_BUSY_HI, hi);
    check_eq("BUSY_HI after wrap", 64'(hi), 64'h2);

    axil_read(A_OUT_LO, lo);
    axil_read(A_OUT_HI, hi);
    check_eq("OUT_ENTRIES_HI", 64'(hi), lo >= 32'hFFFF_FF00 ? 64'h4 : 64'h5);
    repeat (40) @(negedge clk);
    axil_read(A_OUT_LO, lo);
    axil_read(A_OUT_HI, hi);
    check_eq("OUT_ENTRIES_HI after wrap", 64'(hi), 64'h5);
    csr_bus.busy  = 1'b0;
    evt.out_entry = 1'b0;

    // A write to either half clears both and the snapshot
    axil_write(A_BUSY_HI, 32'h0, 4'b0100);
    read_check(A_BUSY_HI, 32'h0, "BUSY_HI cleared");
    read_check(A_BUSY_LO, 32'h0, "BUSY_LO cleared");
    read_check(A_BUSY_HI, 32'h0, "BUSY_HI cleared after LO");
    axil_write(A_OUT_LO, 32'h0);
    read_check(A_OUT_LO, 32'h0, "OUT_LO cleared");
    read_check(A_OUT_HI, 32'h0, "OUT_HI cleared");
  endtask

  // Handshake orders and backpressure
  task automatic test_handshakes();
    logic [31:0] value;
    $display("checking AW and W order, back-to-back and backpressure");
    axil_write(REG_TIMEOUT, 32'h0000_0A01, 4'hF, 0, 5, 0);
    read_check(REG_TIMEOUT, 32'h0000_0A01, "AW before W");
    axil_write(REG_TIMEOUT, 32'h0000_0A02, 4'hF, 6, 0, 0);
    read_check(REG_TIMEOUT, 32'h0000_0A02, "W before AW");
    axil_write(REG_TIMEOUT, 32'h0000_0A03, 4'hF, 0, 0, 9);
    read_check(REG_TIMEOUT, 32'h0000_0A03, "B backpressure");
    axil_write(REG_TIMEOUT, 32'h0000_0A04, 4'hF, 0, 0, 0);
    axil_read(REG_TIMEOUT, value, 11);
    check_eq("R backpressure", 64'(value), 64'h0A04);

    // Back-to-back writes and reads
    for (int i = 0; i < 8; i++) begin
      axil_write(REG_SQ_TAIL, 32'(i + 100));
    end
    read_check(REG_SQ_TAIL, 32'd107, "back-to-back writes");
    for (int i = 0; i < 4; i++) begin
      read_check(REG_SQ_TAIL, 32'd107, "back-to-back reads");
    end

    // A second AW and W wait while B is held
    axil_send(REG_CQ_HEAD, 32'h0000_0021);
    axil_send(REG_EQ_HEAD, 32'h0000_0022);
    repeat (12) @(negedge clk);
    check("B held", bvalid);
    begin
      int unsigned responses = 0;
      bready = 1'b1;
      repeat (10) begin
        if (bvalid) responses++;
        @(negedge clk);
      end
      bready = 1'b0;
      check_eq("queued write responses", 64'(responses), 64'd2);
    end
    read_check(REG_CQ_HEAD, 32'h21, "first of queued writes");
    read_check(REG_EQ_HEAD, 32'h22, "second of queued writes");

    // A read and a write in flight together
    fork
      axil_write(REG_SQ_TAIL, 32'h0000_0055, 4'hF, 0, 0, 3);
      axil_read(REG_ID, value, 4);
    join
    check_eq("read beside write", 64'(value), 64'(REG_ID_VALUE));
    read_check(REG_SQ_TAIL, 32'h55, "write beside read");
  endtask

  // Accesses around reset
  task automatic test_reset_accesses();
    logic [31:0] value;
    $display("checking accesses around reset");

    // An access waiting as reset ends, taken in the first cycle after the first
    // edge with rst_n high, because the READY outputs are registers
    @(negedge clk);
    rst_n = 1'b0;
    clear_inputs();
    repeat (3) @(negedge clk);
    rst_n   = 1'b1;
    awaddr  = REG_SQ_TAIL;
    awvalid = 1'b1;
    wdata   = 32'h0000_0077;
    wstrb   = 4'hF;
    wvalid  = 1'b1;
    araddr  = REG_ID;
    arvalid = 1'b1;
    #0.5;
    check("awready low before the first edge out of reset", !awready);
    check("wready low before the first edge out of reset", !wready);
    check("arready low before the first edge out of reset", !arready);
    @(negedge clk);
    #0.5;
    check("awready in first cycle", awready);
    check("wready in first cycle", wready);
    check("arready in first cycle", arready);
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b1;
    rready  = 1'b1;
    fork
      begin
        do @(negedge clk); while (!bvalid);
      end
      begin
        do @(negedge clk); while (!rvalid);
        check_eq("read in first cycle", 64'(rdata), 64'(REG_ID_VALUE));
      end
    join
    @(negedge clk);
    bready = 1'b0;
    rready = 1'b0;
    read_check(REG_SQ_TAIL, 32'h77, "write in first cycle");

    // Reset with AW taken and W missing
    awaddr  = REG_SQ_TAIL;
    awvalid = 1'b1;
    @(negedge clk);
    awvalid = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    clear_inputs();
    @(negedge clk);
    rst_n  = 1'b1;
    wdata  = 32'h0000_0099;
    wstrb  = 4'hF;
    wvalid = 1'b1;
    #0.5;
    while (!wready) begin
      @(negedge clk);
      #0.5;
    end
    @(negedge clk);
    wvalid = 1'b0;
    repeat (4) @(negedge clk);
    check("no B from a write cut by reset", !bvalid);
    awaddr  = REG_EQ_HEAD;
    awvalid = 1'b1;
    bready  = 1'b1;
    @(negedge clk);
    awvalid = 1'b0;
    do @(negedge clk); while (!bvalid);
    @(negedge clk);
    bready = 1'b0;
    read_check(REG_SQ_TAIL, 32'h0, "doorbell reset");
    read_check(REG_EQ_HEAD, 32'h99, "W sent after reset pairs with the next AW");

    // Reset with R and B held
    fork
      axil_write(REG_CQ_HEAD, 32'h0000_0011, 4'hF, 0, 0, 40);
      begin
        araddr  = REG_ID;
        arvalid = 1'b1;
        @(negedge clk);
        arvalid = 1'b0;
        repeat (4) @(negedge clk);
        check("R held", rvalid);
        rst_n = 1'b0;
        @(negedge clk);
        check("R dropped in reset", !rvalid);
        check("B dropped in reset", !bvalid);
        rst_n = 1'b1;
      end
    join_any
    disable fork;
    clear_inputs();
    @(negedge clk);
    read_check(REG_CQ_HEAD, 32'h0, "CQ_HEAD after reset");
    read_check(REG_TIMEOUT, 32'h0010_0000, "TIMEOUT after reset");
    axil_write(REG_SQ_TAIL, 32'h5);
    read_check(REG_SQ_TAIL, 32'h5, "write after reset");
  endtask

  initial begin
    clear_inputs();
    $display("tb_csr: reset");
    reset_dut(5);
    test_reset_values();
    test_access_types();
    test_strobes();
    test_ctrl();
    test_config_lock();
    test_irq();
    test_err_counters();
    test_perf_counters();
    test_snapshot();
    test_handshakes();
    test_reset_accesses();
    repeat (5) @(negedge clk);
    if (errors == 0 && checks > 0) begin
      $display("PASS tb_csr: %0d checks", checks);
      $finish;
    end else begin
      $display("FAIL tb_csr: %0d errors in %0d checks", errors, checks);
      $fatal(1);
    end
  end

endmodule
