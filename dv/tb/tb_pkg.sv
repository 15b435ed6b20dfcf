// Testbench shared state

package tb_pkg;

  typedef logic [47:0] addr_t;
  typedef logic [511:0] line_t;
  typedef logic [63:0] mask_t;

  // AXI-Lite write channel order
  typedef enum int {
    ORDER_TOGETHER,
    ORDER_AW_FIRST,
    ORDER_W_FIRST
  } axil_order_e;

  // Memory image and write record
  line_t mem_lines[addr_t];
  mask_t mem_written[addr_t];

  // Memory model settings
  int unsigned rd_latency = 500;
  int unsigned rd_gap_pct = 0;
  bit rd_interleave = 1'b0;
  int unsigned ar_ready_pct = 100;
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned b_latency = 50;

  // Add up to this many cycles to each B's latency. B responses still leave in issue order.
  int unsigned b_latency_jitter = 0;
  bit b_hold_output = 1'b0;

  // A burst in rd_noresp_addr answers this many cycles after its AR when nonzero
  int unsigned rd_late = 0;

  // Add up to this many cycles to each burst's latency, so bursts complete out of order
  int unsigned rd_latency_jitter = 0;

  // Send an R beat on an ID that is not outstanding, about once in this many cycles
  int unsigned rd_stray_every = 0;
  bit rd_strays_on = 1'b0;
  int unsigned rd_strays_taken = 0;

  // Fault table, keyed by burst address
  int unsigned rd_slverr_attempts[addr_t];
  int unsigned rd_slverr_beat[addr_t];
  bit rd_decerr_addr[addr_t];
  bit rd_noresp_addr[addr_t];
  logic [1:0] wr_bresp_addr[addr_t];
  bit wr_nob_addr[addr_t];
  int unsigned rd_corrupt_byte[addr_t];

  // Run statistics
  longint unsigned cycle = 0;
  int unsigned errors = 0;
  longint first_out_aw = -1;
  longint first_out_w = -1;
  longint last_out_w = -1;
  longint unsigned out_w_beats = 0;
  longint out_w_cycles[$];
  int unsigned rd_outstanding = 0;
  int unsigned wr_outstanding = 0;

  // Flush every line so that a log shows progress while the run goes on
  function automatic void progress(string msg);
    $display("[cycle %0d] %s", cycle, msg);
    $fflush();
  endfunction

  function automatic void error(string msg);
    $display("ERROR [cycle %0d] %s", cycle, msg);
    $fflush();
    errors++;
  endfunction

  function automatic addr_t line_of(addr_t addr);
    return {addr[47:6], 6'd0};
  endfunction

  function automatic line_t mem_read(addr_t addr);
    addr_t line = line_of(addr);
    if (mem_lines.exists(line)) return mem_lines[line];
    return '0;
  endfunction

  function automatic logic [7:0] mem_byte(addr_t addr);
    line_t data = mem_read(addr);
    return data[8*addr[5:0]+:8];
  endfunction

  // Apply one beat under its strobes and remember which bytes were touched
  function automatic void mem_write(addr_t addr, line_t data, mask_t strb);
    addr_t line = line_of(addr);
    line_t old = mem_read(line);
    if (strb == '0) return;
    for (int i = 0; i < 64; i++) begin
      if (strb[i]) old[8*i+:8] = data[8*i+:8];
    end
    mem_lines[line] = old;
    if (mem_written.exists(line)) mem_written[line] |= strb;
    else mem_written[line] = strb;
  endfunction

  function automatic void clear_run_state();
    mem_lines.delete();
    mem_written.delete();
    first_out_aw = -1;
    first_out_w  = -1;
    last_out_w   = -1;
    out_w_beats  = 0;
    out_w_cycles.delete();
  endfunction

endpackage
