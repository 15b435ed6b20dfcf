// Read-port rules, timed stops and per-job memory faults

  // ARVALID comes from a flop, so an AR loaded in the cycle before job.stop rises
  // is presented in its first cycle. Any AR that first appears later was loaded with
  // job.stop high.
  localparam int unsigned STOP_AR_CYCLES = 1;
  localparam int unsigned READ_QUIET_CYCLES = 300;
  localparam int unsigned RULE_PRINT_MAX = 8;
  localparam logic [7:0] RULE_SCRUB_BYTE = 8'h5A;
  localparam int unsigned RUN_TABLE_ENTRY_BYTES = 16;

  typedef struct {
    int unsigned job;
    addr_t lo;
    addr_t hi;
  } forbid_t;

  typedef struct {
    int unsigned job;
    addr_t addr;
    longint unsigned bytes;
  } scrub_t;

  typedef struct {
    string kind;
    addr_t addr;
    int unsigned value;
  } rewalk_fault_t;

  // Settings from job.txt
  bit read_rules_on = 1'b0;
  bit stop_traffic_on = 1'b0;
  bit resume_flags_on = 1'b0;
  int unsigned alt_flags[int];
  bit chunk_read_jobs[int];
  forbid_t forbid_windows[$];
  scrub_t scrubs[$];
  int unsigned bresp_jobs[addr_t];
  ckpt_expect_t alt_outcomes[int][$];
  rewalk_fault_t rewalk_faults[int][$];

  // Read-port state of the current attempt
  longint desc_ar_cycle = -1;
  longint table_ar_cycle = -1;
  longint table_rlast_cycle = -1;
  longint walk_rlast_cycle = -1;
  bit table_burst[128];
  bit table_end_burst[128];
  int rules_attempt = -1;
  bit reads_closed = 1'b0;
  longint stop_rise_cycle = -1;
  bit stop_before = 1'b0;
  longint ar_presented = -1;
  bit ar_waiting = 1'b0;
  int unsigned data_ars = 0;
  addr_t data_ar_addr[$];
  longint data_ar_cycle[$];
  longint data_ar_after_stop[$];
  int unsigned closed_ars = 0;

  // Port traffic around the attempt's stop and completion record
  longint command_cycle = -1;
  longint last_stop_ar = -1;
  int unsigned stop_ars = 0;
  int unsigned late_ars = 0;
  bit writes_closed = 1'b0;
  int unsigned closed_aws = 0;

  // Checkpoint bursts of the attempt and their B responses
  bit own_ckpt_burst[WR_IDS][$];
  longint unsigned own_ckpt_okay = 0;

  // Job count of the static flow
  int unsigned jobs_fetched = 0;
  int unsigned records_seen = 0;
  int unsigned forbidden_ars = 0;

  function automatic bit in_range(addr_t addr, addr_t lo, longint unsigned bytes);
    return addr >= lo && addr < lo + 48'(bytes);
  endfunction

  function automatic bit sq_read(addr_t addr);
    return in_range(addr, sq_base, 64 << sq_size);
  endfunction

  function automatic bit record_write(addr_t addr);
    return in_range(addr, cq_base, 64 << cq_size) || in_range(addr, eq_base, 64 << eq_size);
  endfunction

  function automatic bit table_read(addr_t addr);
    addr_t table_addr = addr_t'(original_desc[127:64]);
    return in_range(addr, table_addr, RUN_TABLE_ENTRY_BYTES * 64'(original_desc[47:32]));
  endfunction

  // A run-table burst that holds the last entry of the table
  function automatic bit table_end_read(addr_t addr, logic [7:0] len);
    addr_t last = addr_t'(original_desc[127:64])
        + 48'(RUN_TABLE_ENTRY_BYTES * (64'(original_desc[47:32]) - 1));
    return table_read(addr) && in_range(last, addr, 64 * (longint'(len) + 1));
  endfunction

  // A read that is neither a descriptor, the loaded checkpoint nor the run table reads run data
  function automatic bit data_read(addr_t addr);
    return !sq_read(addr) && !table_read(addr) && !(load_hi != load_lo && addr >= load_lo
                                                    && addr < load_hi);
  endfunction

  // Take one rule key from job.txt, or return 0
  function automatic bit rules_parse(token_q tokens, string line);
    string key = tokens[0];
    case (key)
      "check_reads": begin
        need_args(tokens, 1, line);
        read_rules_on = parse_num(tokens[1], 1'b0, key) != 0;
      end
      "check_stop_traffic": begin
        need_args(tokens, 1, line);
        stop_traffic_on = parse_num(tokens[1], 1'b0, key) != 0;
      end
      "check_resume_flags": begin
        need_args(tokens, 1, line);
        resume_flags_on = parse_num(tokens[1], 1'b0, key) != 0;
      end
      "ckpt_flags_alt": begin
        need_args(tokens, 2, line);
        alt_flags[32'(parse_num(tokens[1], 1'b0, key))] = 32'(parse_num(tokens[2], 1'b0, key));
      end
      "ckpt_chunk_read": begin
        need_args(tokens, 1, line);
        chunk_read_jobs[32'(parse_num(tokens[1], 1'b0, key))] = 1'b1;
      end
      "forbid_ar": begin
        forbid_t window;
        need_args(tokens, 3, line);
        window.job = 32'(parse_num(tokens[1], 1'b0, key));
        window.lo  = 48'(parse_num(tokens[2], 1'b1, key));
        window.hi  = 48'(parse_num(tokens[3], 1'b1, key));
        forbid_windows.push_back(window);
      end
      "scrub_before": begin
        scrub_t scrub;
        need_args(tokens, 3, line);
        scrub.job   = 32'(parse_num(tokens[1], 1'b0, key));
        scrub.addr  = 48'(parse_num(tokens[2], 1'b1, key));
        scrub.bytes = parse_num(tokens[3], 1'b0, key);
        if (scrub.job == 0) fail_now("job.txt: 'scrub_before' names a job after the first");
        scrubs.push_back(scrub);
      end
      "ckpt_expect_alt": begin
        ckpt_expect_t outcome;
        need_args(tokens, 7, line);
        outcome.given = 1'b1;
        outcome.status = 32'(parse_num(tokens[2], 1'b0, key));
        outcome.unit = 32'(parse_num(tokens[3], 1'b0, key));
        outcome.code = 32'(parse_num(tokens[4], 1'b0, key));
        outcome.run = 32'(parse_num(tokens[5], 1'b0, key));
        outcome.offset = 32'(parse_num(tokens[6], 1'b0, key));
        outcome.flags = 32'(parse_num(tokens[7], 1'b0, key));
        alt_outcomes[32'(parse_num(tokens[1], 1'b0, key))].push_back(outcome);
      end
      "rewalk_fault": begin
        rewalk_fault_t fault;
        need_args(tokens, 4, line);
        fault.kind  = tokens[2];
        fault.addr  = 48'(parse_num(tokens[3], 1'b1, key));
        fault.value = 32'(parse_num(tokens[4], 1'b0, key));
        if (fault.kind != "rd_decerr" && fault.kind != "rd_slverr" && fault.kind != "rd_noresp")
          fail_now($sformatf("job.txt: unknown run-table fault '%s'", fault.kind));
        rewalk_faults[32'(parse_num(tokens[1], 1'b0, key))].push_back(fault);
      end
      "wr_bresp_jobs": begin
        addr_t addr;
        need_args(tokens, 3, line);
        addr = 48'(parse_num(tokens[1], 1'b1, key));
        wr_bresp_addr[addr] = 2'(parse_num(tokens[2], 1'b0, key));
        bresp_jobs[addr] = 32'(parse_num(tokens[3], 1'b0, key));
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Fill lines in the memory model without recording a write
  function automatic void scrub_lines(scrub_t scrub);
    for (longint unsigned offset = 0; offset < scrub.bytes; offset += 64)
      mem_lines[line_of(scrub.addr+48'(offset))] = {64{RULE_SCRUB_BYTE}};
    progress($sformatf("%0d bytes at %h scrubbed before job %0d", scrub.bytes, scrub.addr,
                       scrub.job));
  endfunction

  // Follow the read port for the plan's triggers and rules
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_waiting  = 1'b0;
      stop_before = 1'b0;
    end else begin
      if (m_axi_rd_arvalid && !ar_waiting) ar_presented = longint'(cycle);
      // Take only a rise, because the last job's stop is still high until its flush, and a
      // doorbell can come before that
      if (u_dut.job_link.stop && !stop_before && stop_rise_cycle < 0)
        stop_rise_cycle = longint'(cycle);
      stop_before = u_dut.job_link.stop;
      if (m_axi_rd_arvalid && m_axi_rd_arready) begin
        table_burst[m_axi_rd_arid] = table_read(m_axi_rd_araddr);
        table_end_burst[m_axi_rd_arid] = table_end_read(m_axi_rd_araddr, m_axi_rd_arlen);
        if (sq_read(m_axi_rd_araddr) && desc_ar_cycle < 0) desc_ar_cycle = longint'(cycle);
        if (table_read(m_axi_rd_araddr) && table_ar_cycle < 0) table_ar_cycle = longint'(cycle);
        if ((ckpt_mode || soak_mode) && data_read(m_axi_rd_araddr)) begin
          data_ars++;
          data_ar_addr.push_back(m_axi_rd_araddr);
          data_ar_cycle.push_back(longint'(cycle));
          data_ar_after_stop.push_back((stop_rise_cycle >= 0) ? ar_presented - stop_rise_cycle : -1);
        end
        if (read_rules_on && reads_closed) begin
          closed_ars++;
          if (closed_ars <= RULE_PRINT_MAX)
            error($sformatf("AR at %h (id %0d, %0d beats) after the job's records, with no job active",
                            m_axi_rd_araddr, m_axi_rd_arid, int'(m_axi_rd_arlen) + 1));
        end
      end
      if (m_axi_rd_arvalid && m_axi_rd_arready && stop_rise_cycle >= 0) begin
        stop_ars++;
        last_stop_ar = ar_presented;
        if (stop_traffic_on && ar_presented - stop_rise_cycle >= longint'(STOP_AR_CYCLES)) begin
          late_ars++;
          if (late_ars <= RULE_PRINT_MAX)
            error($sformatf("AR at %h (id %0d) presented in cycle %0d, %0d cycles after job.stop rose",
                            m_axi_rd_araddr, m_axi_rd_arid, ar_presented,
                            ar_presented - stop_rise_cycle));
        end
      end
      if (m_axi_wr_awvalid && m_axi_wr_awready && writes_closed && stop_traffic_on) begin
        closed_aws++;
        if (closed_aws <= RULE_PRINT_MAX)
          error($sformatf("AW at %h (id %0d) after the job's completion record", m_axi_wr_awaddr,
                          m_axi_wr_awid));
      end
      if (m_axi_wr_awvalid && m_axi_wr_awready && u_dut.u_write_mgr.aw_record
          && in_range(m_axi_wr_awaddr, cq_base, 64 << cq_size))
        writes_closed = 1'b1;
      if (m_axi_rd_rvalid && m_axi_rd_rready && m_axi_rd_rlast && table_burst[m_axi_rd_rid]
          && table_rlast_cycle < 0)
        table_rlast_cycle = longint'(cycle);
      if (m_axi_rd_rvalid && m_axi_rd_rready && m_axi_rd_rlast && table_end_burst[m_axi_rd_rid]
          && m_axi_rd_rresp == RESP_OKAY && walk_rlast_cycle < 0) begin
        walk_rlast_cycle = longint'(cycle);
        rewalk_arm();
      end
      if (m_axi_wr_awvalid && m_axi_wr_awready && u_dut.u_write_mgr.aw_record
          && record_write(m_axi_wr_awaddr))
        reads_closed = 1'b1;
      ar_waiting = m_axi_rd_arvalid && !m_axi_rd_arready;
    end
  end

  // Pair each checkpoint burst with its B response, leaving out a B the memory model withholds
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < WR_IDS; i++) own_ckpt_burst[i].delete();
    end else begin
      if (m_axi_wr_awvalid && m_axi_wr_awready && 32'(m_axi_wr_awid) < WR_IDS
          && !wr_nob_addr.exists(m_axi_wr_awaddr))
        own_ckpt_burst[m_axi_wr_awid].push_back(u_dut.u_write_mgr.aw_record
                                                 && m_axi_wr_awaddr >= write_lo
                                                 && m_axi_wr_awaddr < write_hi);
      if (m_axi_wr_bvalid && m_axi_wr_bready && 32'(m_axi_wr_bid) < WR_IDS
          && own_ckpt_burst[m_axi_wr_bid].size() > 0) begin
        if (own_ckpt_burst[m_axi_wr_bid].pop_front() && m_axi_wr_bresp == RESP_OKAY)
          own_ckpt_okay++;
      end
    end
  end

  // Count jobs of the static flow by their descriptor reads and apply the per-job settings
  always @(posedge clk) begin
    if (rst_n && !ckpt_mode && m_axi_rd_arvalid && m_axi_rd_arready) begin
      if (sq_read(m_axi_rd_araddr)) begin
        jobs_fetched++;
        foreach (scrubs[i]) if (scrubs[i].job + 1 == jobs_fetched) scrub_lines(scrubs[i]);
      end
      foreach (forbid_windows[i]) begin
        if (forbid_windows[i].job + 1 == jobs_fetched && m_axi_rd_araddr >= forbid_windows[i].lo
            && m_axi_rd_araddr < forbid_windows[i].hi) begin
          forbidden_ars++;
          if (forbidden_ars <= RULE_PRINT_MAX)
            error($sformatf("job %0d: AR at %h inside %h to %h, which the job must not read",
                            forbid_windows[i].job, m_axi_rd_araddr, forbid_windows[i].lo,
                            forbid_windows[i].hi));
        end
      end
    end
    if (rst_n && !ckpt_mode && m_axi_wr_awvalid && m_axi_wr_awready
        && in_range(m_axi_wr_awaddr, cq_base, 64 << cq_size)) begin
      addr_t done[$];
      done.delete();
      records_seen++;
      foreach (bresp_jobs[addr]) if (records_seen >= bresp_jobs[addr]) done.push_back(addr);
      foreach (done[i]) begin
        wr_bresp_addr.delete(done[i]);
        bresp_jobs.delete(done[i]);
        progress($sformatf("B responses at %h are OKAY from job %0d on", done[i], records_seen));
      end
    end
  end

  // Arm the attempt's run-table faults for the walk after the start. The
  // read model counts attempts per address, so the count is cleared to make
  // the next read of the address its first.
  function automatic void rewalk_arm();
    if (!rewalk_faults.exists(rules_attempt)) return;
    foreach (rewalk_faults[rules_attempt][i]) begin
      rewalk_fault_t fault = rewalk_faults[rules_attempt][i];
      u_rd_mem.attempt_count.delete(fault.addr);
      case (fault.kind)
        "rd_decerr": rd_decerr_addr[fault.addr] = 1'b1;
        "rd_slverr": rd_slverr_attempts[fault.addr] = fault.value;
        default: rd_noresp_addr[fault.addr] = 1'b1;
      endcase
      progress($sformatf("job %0d: %s armed at %h once the check walk has passed", rules_attempt,
                         fault.kind, fault.addr));
    end
  endfunction

  function automatic void rewalk_disarm();
    if (!rewalk_faults.exists(rules_attempt)) return;
    foreach (rewalk_faults[rules_attempt][i]) begin
      addr_t addr = rewalk_faults[rules_attempt][i].addr;
      rd_decerr_addr.delete(addr);
      rd_slverr_attempts.delete(addr);
      rd_noresp_addr.delete(addr);
      u_rd_mem.attempt_count.delete(addr);
    end
  endfunction

  // Clear the attempt's read state before its doorbell
  function automatic void rules_open();
    rewalk_disarm();
    rules_attempt++;
    desc_ar_cycle = -1;
    table_ar_cycle = -1;
    table_rlast_cycle = -1;
    walk_rlast_cycle = -1;
    stop_rise_cycle = -1;
    reads_closed = 1'b0;
    data_ars = 0;
    data_ar_addr.delete();
    data_ar_cycle.delete();
    data_ar_after_stop.delete();
    foreach (table_burst[i]) table_burst[i] = 1'b0;
    command_cycle = -1;
    last_stop_ar = -1;
    stop_ars = 0;
    late_ars = 0;
    writes_closed = 1'b0;
    closed_aws = 0;
    own_ckpt_okay = 0;
  endfunction

  // Keep the cycle of the attempt's first command write
  function automatic void rules_command(longint unsigned accept_cycle);
    if (command_cycle < 0) command_cycle = longint'(accept_cycle);
  endfunction

  // Triggers counted from a read-port event of the attempt
  function automatic bit rules_trigger(ckpt_stop_t stop, output bit due);
    due = 1'b0;
    case (stop.trigger)
      "desc_ar": due = desc_ar_cycle >= 0 && longint'(cycle) - desc_ar_cycle >= longint'(stop.value);
      "table_ar": due = table_ar_cycle >= 0 && longint'(cycle) - table_ar_cycle >= longint'(stop.value);
      "table_rlast":
      due = table_rlast_cycle >= 0 && longint'(cycle) - table_rlast_cycle >= longint'(stop.value);
      "walk_rlast":
      due = walk_rlast_cycle >= 0 && longint'(cycle) - walk_rlast_cycle >= longint'(stop.value);
      "data_ars": due = data_ars >= stop.value;
      "data_ar":
      due = data_ar_cycle.size() > 0 && longint'(cycle) - data_ar_cycle[0] >= longint'(stop.value);
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  function automatic bit rules_exact(ckpt_stop_t stop);
    return stop.trigger == "desc_ar" || stop.trigger == "table_ar" || stop.trigger == "table_rlast"
        || stop.trigger == "data_ar" || stop.trigger == "walk_rlast";
  endfunction

  // Write CTRL with AW and W together, so the handshake lands in the planned cycle
  task automatic rules_stop_write(int attempt, ckpt_stop_t stop, logic [31:0] value);
    longint base = (stop.trigger == "desc_ar") ? desc_ar_cycle :
        (stop.trigger == "data_ar") ? data_ar_cycle[0] :
        (stop.trigger == "walk_rlast") ? walk_rlast_cycle :
        (stop.trigger == "table_ar") ? table_ar_cycle : table_rlast_cycle;
    longint distance;
    u_axil.write(REG_CTRL, value);
    distance = longint'(u_axil.write_accept_cycle) - base;
    if (distance != longint'(stop.value))
      error($sformatf("job %0d: CTRL written %0d cycles after %s, planned %0d", attempt,
                      distance, stop.trigger, stop.value));
    progress($sformatf("job %0d: CTRL 0x%0h written %0d cycles after %s in cycle %0d", attempt,
                       value, distance, stop.trigger, base));
  endtask

  // Accept the planned alternative flags when the record carries them
  function automatic ckpt_expect_t rules_outcome(int attempt, record_t record,
                                                 ckpt_expect_t outcome);
    if (alt_flags.exists(attempt) && record.flags == 8'(alt_flags[attempt])) begin
      progress($sformatf("job %0d: record flags %0d, the planned alternative", attempt,
                         record.flags));
      outcome.flags = alt_flags[attempt];
    end
    if (alt_outcomes.exists(attempt)) begin
      foreach (alt_outcomes[attempt][i]) begin
        ckpt_expect_t alt = alt_outcomes[attempt][i];
        if (record.status == 8'(alt.status) && record.unit == 8'(alt.unit)
            && record.code == 8'(alt.code) && record.run == alt.run
            && record.offset == alt.offset && record.flags == 8'(alt.flags)) begin
          progress($sformatf("job %0d: record is the planned alternative %0d", attempt, i));

          // Take the error record of a planned failure off the final EQ_TAIL
          if (outcome.status == 1 && alt.status != 1)
            expect_eq_tail = (expect_eq_tail + (1 << eq_size) - 1) % (1 << eq_size);
          return alt;
        end
      end
    end
    return outcome;
  endfunction

  // A checkpoint burst of the attempt was not answered OKAY
  function automatic bit own_write_failed();
    return ckpt_aws != 0 && own_ckpt_okay != ckpt_aws;
  endfunction

  // The attempt's own checkpoint area shares no byte with the area it loaded
  function automatic bit own_area_apart();
    return write_hi <= load_lo || load_hi <= write_lo;
  endfunction

  // Flags of a resume whose own checkpoint write failed. The loaded checkpoint still stands
  // only when the failed write lay apart from it, and a cleared checkpoint names none.
  function automatic logic [1:0] failed_write_flags(record_t record);
    bit cleared = record.status == 8'd1 && record.unit == 8'd7
        && (record.code == 8'h52 || record.code == 8'h53);
    return (own_area_apart() && !cleared) ? 2'b10 : 2'b00;
  endfunction

  // Check that a stopped or failed resume names the checkpoint that stands
  function automatic void rules_resume_flags(int attempt, bit fresh, record_t record,
                                             logic [31:0] info);
    if (!resume_flags_on || fresh || record.status == 8'd0) return;

    // Skip a resume whose own descriptor failed, because it is never marked as one
    if (record.status == 8'd1 && record.unit == 8'd1 && record.code == 8'h01) return;
    if (own_write_failed()) begin
      if (record.flags[1:0] !== failed_write_flags(record))
        error($sformatf("job %0d: resume record flags %0d after %0d of %0d checkpoint bursts OKAY in an area %s the loaded one, expected %0d",
                        attempt, record.flags, own_ckpt_okay, ckpt_aws,
                        own_area_apart() ? "apart from" : "overlapping",
                        failed_write_flags(record)));
    end else if (record.flags[1:0] == 2'b00) begin
      error($sformatf("job %0d: resume record flags %0d, neither flag [0] nor flag [1] set",
                      attempt, record.flags));
    end
    if (info[1] !== record.flags[1])
      error($sformatf("job %0d: CKPT_INFO.STANDS %0d with record flag [1] %0d", attempt, info[1],
                      record.flags[1]));
    progress($sformatf("job %0d: resume record flags %0d, CKPT_INFO.STANDS %0d", attempt,
                       record.flags, info[1]));
  endfunction

  // Judge the attempt's run-data reads once the port has been quiet after its records
  task automatic rules_check(int attempt, record_t record, ckpt_expect_t outcome);
    if (!read_rules_on) return;
    repeat (READ_QUIET_CYCLES) @(negedge clk);
    rules_judge(attempt, outcome);
  endtask

  // Judge the run-data reads seen so far
  function automatic void rules_judge(int attempt, ckpt_expect_t outcome);
    int unsigned bad = 0;
    if (!read_rules_on) return;

    // A resume that wrote a checkpoint of its own had started, also when that write failed
    if (outcome.flags[1] && ckpt_aws == 0) begin
      foreach (data_ar_addr[i]) begin
        bad++;
        if (bad <= RULE_PRINT_MAX)
          error($sformatf("job %0d: chunk read at %h in cycle %0d, before the checkpoint passed its check",
                          attempt, data_ar_addr[i], data_ar_cycle[i]));
      end
    end else begin
      foreach (data_ar_addr[i]) begin
        if (data_ar_after_stop[i] < longint'(STOP_AR_CYCLES)) continue;
        bad++;
        if (bad <= RULE_PRINT_MAX)
          error($sformatf("job %0d: chunk read at %h presented %0d cycles after job.stop rose",
                          attempt, data_ar_addr[i], data_ar_after_stop[i]));
      end
    end
    progress($sformatf(
             "job %0d: %0d chunk reads, %0d against the rules, %0d reads after the records",
             attempt, data_ar_addr.size(), bad, closed_ars));
    if (chunk_read_jobs.exists(attempt) && data_ar_addr.size() == 0)
      error($sformatf("job %0d: no chunk read, so the stops end before the job's first chunk read",
                      attempt));

    // Give the walk's timing at the read port
    if (table_ar_cycle >= 0 && table_rlast_cycle >= 0)
      progress($sformatf("job %0d: run-table RLAST %0d cycles after its AR, first chunk AR %s",
                         attempt, table_rlast_cycle - table_ar_cycle, (data_ar_cycle.size() > 0) ?
                         $sformatf("%0d cycles after the RLAST", data_ar_cycle[0] - table_rlast_cycle) :
                         "not seen"));
    if (!stop_traffic_on || command_cycle < 0) return;

    // Give the stop as the ports see it
    if (stop_rise_cycle < 0) begin
      error($sformatf("job %0d: job.stop never rose after the CTRL write in cycle %0d", attempt,
                      command_cycle));
      return;
    end
    progress($sformatf("job %0d: job.stop rose %0d cycles after the CTRL write, %0d AWs after the completion record",
                       attempt, stop_rise_cycle - command_cycle, closed_aws));
    if (stop_ars > 0)
      progress($sformatf(
               "job %0d: %0d ARs accepted once job.stop was high, the last presented %0d cycles after it rose, %0d too late",
               attempt, stop_ars, last_stop_ar - stop_rise_cycle, late_ars));
  endfunction
