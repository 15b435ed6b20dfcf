// Job sequences with timed doorbells

  localparam logic [11:0] REG_RD_TIMEOUT_COUNT = 12'h11C;
  localparam logic [11:0] REG_SEQ_CKPT_CYCLES = 12'h1AC;
  localparam int unsigned SEQ_CKPT_BYTES = 256 + 8 * (1 << LEVELS);
  localparam int unsigned SEQ_CTRL_TIMEOUT_BOUND = 20;
  localparam int unsigned SEQ_IDLE_BUDGET = 4096;

  // A time-out report reaches the RD_TIMEOUT register through the error and
  // counter stages, so a poll may still read the old count this many cycles later
  localparam int unsigned SEQ_COUNT_LAG = 8;

  typedef struct {
    bit doorbell;
    longint unsigned gap;
    bit timeout_given;
    logic [31:0] timeout;
    bit rd_timeout_given;
    addr_t rd_timeout_addr;
    bit budget;
  } seq_job_t;

  bit seq_mode = 1'b0;
  int unsigned seq_count;
  seq_job_t seq_plan[int];

  // Port monitor state
  addr_t seq_aw_addr[128][$];
  longint seq_record_b[addr_t];
  addr_t seq_watch_addr;
  bit seq_watch_on = 1'b0;
  longint seq_watch_ar = -1;
  addr_t seq_ckpt_lo;
  addr_t seq_ckpt_hi;
  longint seq_last_response = -1;
  longint seq_budget_start = -1;
  int unsigned seq_ckpt_aws = 0;

  function automatic bit seq_parse(token_q tokens, string line);
    string key = tokens[0];
    int unsigned job;
    if (key == "seq_jobs") begin
      need_args(tokens, 1, line);
      seq_count = 32'(parse_num(tokens[1], 1'b0, key));
      seq_mode  = 1'b1;
      return 1'b1;
    end
    if (key == "rd_stray_every") begin
      need_args(tokens, 1, line);
      rd_stray_every = 32'(parse_num(tokens[1], 1'b0, key));
      if (rd_stray_every == 0) fail_now("job.txt: 'rd_stray_every' takes a nonzero cycle count");
      return 1'b1;
    end
    if (key.len() < 4 || key.substr(0, 3) != "seq_") return 1'b0;
    if (tokens.size() < 2) fail_now($sformatf("job.txt: '%s' needs a job number", key));
    job = 32'(parse_num(tokens[1], 1'b0, key));
    case (key)
      "seq_doorbell": begin
        need_args(tokens, 2, line);
        seq_plan[job].doorbell = 1'b1;
        seq_plan[job].gap = parse_num(tokens[2], 1'b0, key);
      end
      "seq_timeout": begin
        need_args(tokens, 2, line);
        seq_plan[job].timeout_given = 1'b1;
        seq_plan[job].timeout = 32'(parse_num(tokens[2], 1'b0, key));
      end
      "seq_rd_timeout": begin
        need_args(tokens, 2, line);
        seq_plan[job].rd_timeout_given = 1'b1;
        seq_plan[job].rd_timeout_addr = 48'(parse_num(tokens[2], 1'b1, key));
      end
      "seq_budget": begin
        need_args(tokens, 1, line);
        seq_plan[job].budget = 1'b1;
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  function automatic addr_t seq_record_addr(int unsigned job);
    return cq_base + 48'(64 * (job % (1 << cq_size)));
  endfunction

  // Watch the ports for record responses, the timed read and the budget
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (seq_aw_addr[i]) seq_aw_addr[i].delete();
    end else if (seq_mode) begin
      if (m_axi_rd_arvalid && m_axi_rd_arready && seq_watch_on && seq_watch_ar < 0
          && m_axi_rd_araddr == seq_watch_addr)
        seq_watch_ar = longint'(cycle);
      if (m_axi_rd_rvalid && m_axi_rd_rready && m_axi_rd_rlast)
        seq_last_response = longint'(cycle);
      if (m_axi_wr_awvalid && m_axi_wr_awready) begin
        if (!wr_nob_addr.exists(m_axi_wr_awaddr)) seq_aw_addr[m_axi_wr_awid].push_back(m_axi_wr_awaddr);
        if (m_axi_wr_awaddr >= seq_ckpt_lo && m_axi_wr_awaddr < seq_ckpt_hi) begin
          if (seq_ckpt_aws == 0) seq_budget_start = seq_last_response;
          seq_ckpt_aws++;
        end
      end
      if (m_axi_wr_bvalid && m_axi_wr_bready) begin
        seq_last_response = longint'(cycle);
        if (seq_aw_addr[m_axi_wr_bid].size() > 0)
          seq_record_b[seq_aw_addr[m_axi_wr_bid].pop_front()] = longint'(cycle);
      end
    end
  end

  // Wait for the B handshake of a job's completion record and return its cycle
  task automatic seq_wait_record(int unsigned job, output longint at);
    addr_t addr = seq_record_addr(job);
    while (!seq_record_b.exists(addr)) @(negedge clk);
    at = seq_record_b[addr];
  endtask

  // Poll RD_TIMEOUT until it steps and judge when the read at seq_watch_addr timed out
  task automatic seq_check_rd_timeout(int unsigned job, logic [31:0] limit, logic [31:0] count_before);
    logic [31:0] count;
    longint ar;
    longint quiet;
    longint seen = -1;
    longint give_up;
    while (seq_watch_ar < 0) @(negedge clk);
    ar = seq_watch_ar;
    quiet = ar;
    give_up = ar + longint'(limit) + longint'(SEQ_CTRL_TIMEOUT_BOUND + SEQ_COUNT_LAG) + 64;
    progress($sformatf("job %0d: read at %h accepted in cycle %0d, TIMEOUT %0d", job,
                       seq_watch_addr, ar, limit));
    while (longint'(cycle) <= give_up) begin
      csr_read(REG_RD_TIMEOUT_COUNT, count);
      if (count != count_before) begin
        seen = longint'(cycle) - 1;
        break;
      end
      quiet = longint'(u_axil.read_accept_cycle);
    end
    seq_watch_on = 1'b0;
    if (seen < 0) begin
      error($sformatf(
            "job %0d: RD_TIMEOUT still %0d %0d cycles after the AR handshake of the read at %h (TIMEOUT %0d, bound TIMEOUT + %0d)",
            job, count, longint'(cycle) - ar, seq_watch_addr, limit, SEQ_CTRL_TIMEOUT_BOUND));
      return;
    end
    $display("MEASURE %s_rd_timeout_job%0d %0d to %0d cycles after the AR handshake (TIMEOUT %0d, bound TIMEOUT + %0d)",
             case_name, job, quiet - ar, seen - ar, limit, SEQ_CTRL_TIMEOUT_BOUND);
    if (seen - ar < longint'(limit))
      error($sformatf(
            "job %0d: read at %h timed out by cycle %0d, %0d cycles after its AR handshake, before TIMEOUT %0d",
            job, seq_watch_addr, seen, seen - ar, limit));
    if (quiet - ar > longint'(limit) + longint'(SEQ_CTRL_TIMEOUT_BOUND + SEQ_COUNT_LAG))
      error($sformatf(
            "job %0d: read at %h not yet timed out %0d cycles after its AR handshake (TIMEOUT %0d, bound TIMEOUT + %0d)",
            job, seq_watch_addr, quiet - ar, limit, SEQ_CTRL_TIMEOUT_BOUND));
  endtask

  // Measure from the last response before the checkpoint to STATUS.BUSY clear
  task automatic seq_measure_budget(int unsigned job);
    logic [31:0] status;
    logic [31:0] counted;
    longint idle;
    do csr_read(REG_STATUS, status); while (status[0]);
    idle = longint'(cycle) - 1;
    csr_read(REG_SEQ_CKPT_CYCLES, counted);
    if (seq_ckpt_aws == 0) begin
      error($sformatf("job %0d: no checkpoint burst written at %h", job, seq_ckpt_lo));
      return;
    end
    $display("MEASURE %s_idle_budget %0d cycles from the last response in cycle %0d to STATUS.BUSY clear, CKPT_CYCLES %0d (target <= %0d)",
             case_name, idle - seq_budget_start, seq_budget_start, counted, SEQ_IDLE_BUDGET);
    if (idle - seq_budget_start > longint'(SEQ_IDLE_BUDGET))
      error($sformatf("job %0d: idle with its checkpoint %0d cycles after the last response, above %0d",
                      job, idle - seq_budget_start, SEQ_IDLE_BUDGET));
    if (counted > SEQ_IDLE_BUDGET)
      error($sformatf("job %0d: CKPT_CYCLES %0d above %0d", job, counted, SEQ_IDLE_BUDGET));
  endtask

  // Ring each doorbell of the plan and follow its jobs to their records
  task automatic run_seq();
    int unsigned ring = 1 << sq_size;
    int unsigned job = 0;
    longint previous_b = -1;
    logic [31:0] status;
    if (seq_count != num_desc) fail_now("job.txt: 'seq_jobs' differs from 'num_desc'");
    if (seq_count >= (1 << cq_size) || seq_count >= ring)
      fail_now("job.txt: the rings cannot hold every job of the sequence");

    start_jobs_program();
    rd_strays_on = rd_stray_every > 0;
    while (job < seq_count) begin
      seq_job_t plan;
      int unsigned last = job;
      logic [31:0] limit = timeout_default ? TIMEOUT_RESET : timeout_value;
      logic [31:0] count_before = 0;
      longint record_at;
      bit budget = 1'b0;

      // Take every following job without its own doorbell into this one
      if (seq_plan.exists(job)) plan = seq_plan[job];
      while (last + 1 < seq_count && !(seq_plan.exists(last + 1) && seq_plan[last+1].doorbell))
        last++;
      for (int unsigned other = job; other <= last; other++) begin
        if (seq_plan.exists(other) && seq_plan[other].budget) begin
          if (other != last) fail_now($sformatf("job.txt: budget job %0d is not the last of its doorbell", other));
          budget = 1'b1;
        end
      end

      // Set the time-out, the watched read and the checkpoint area
      if (plan.timeout_given) begin
        csr_write(REG_TIMEOUT, plan.timeout);
        timeout_default = 1'b0;
        timeout_value = plan.timeout;
        limit = plan.timeout;
      end
      if (plan.rd_timeout_given) begin
        csr_read(REG_RD_TIMEOUT_COUNT, count_before);
        seq_watch_addr = plan.rd_timeout_addr;
        seq_watch_ar = -1;
        seq_watch_on = 1'b1;
      end
      if (budget) begin
        line_t desc = mem_read(sq_base + 48'(64 * last));
        seq_ckpt_lo = addr_t'(desc[255:192]);
        seq_ckpt_hi = seq_ckpt_lo + 48'(SEQ_CKPT_BYTES);
        seq_ckpt_aws = 0;
        seq_budget_start = -1;
      end

      // Ring the doorbell the planned gap after the previous record
      if (previous_b >= 0) while (longint'(cycle) < previous_b + longint'(plan.gap)) @(negedge clk);
      u_axil.write(REG_SQ_TAIL, (last + 1) % ring);
      doorbell_cycle = u_axil.write_accept_cycle;
      watch($sformatf("jobs %0d to %0d", job, last));
      if (previous_b >= 0)
        progress($sformatf("jobs %0d to %0d: doorbell in cycle %0d, %0d cycles after the last record",
                           job, last, doorbell_cycle, longint'(doorbell_cycle) - previous_b));
      else
        progress($sformatf("jobs %0d to %0d: doorbell in cycle %0d", job, last, doorbell_cycle));

      if (plan.rd_timeout_given) seq_check_rd_timeout(job, limit, count_before);
      seq_wait_record(last, record_at);
      if (budget) seq_measure_budget(last);
      previous_b = record_at;
      job = last + 1;
    end

    // Let the block go idle and the write model drain
    watch("the final checks");
    do csr_read(REG_STATUS, status); while (status[0]);
    rd_strays_on = 1'b0;
    while (wr_outstanding != 0) @(negedge clk);
    repeat (SETTLE_CYCLES) @(negedge clk);
    if (rd_stray_every > 0) begin
      progress($sformatf("%0d stray R beats taken", rd_strays_taken));
      expect_more(REG_RD_STRAY, rd_strays_taken);
    end
    progress("block idle");
    check_registers();
    check_memory();
  endtask
