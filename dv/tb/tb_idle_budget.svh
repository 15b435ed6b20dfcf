// Idle budget of stopped jobs

  localparam int unsigned IDLE_BUDGET = 4096;

  // Jobs to judge, by doorbell count from 0, and their measured figures
  bit idle_budget_jobs[int];
  longint idle_budget_measured[int];

  // Port state of the current job
  int idle_job = -1;
  longint idle_last_response = -1;
  longint idle_start = -1;
  longint idle_ckpt_aw = -1;
  longint idle_record_b = -1;
  bit idle_status_pending = 1'b0;
  bit idle_status_late = 1'b0;
  bit idle_judged = 1'b0;

  function automatic bit idle_budget_parse(token_q tokens, string line);
    if (tokens[0] != "idle_budget") return 1'b0;
    need_args(tokens, 1, line);
    idle_budget_jobs[int'(parse_num(tokens[1], 1'b0, tokens[0]))] = 1'b1;
    return 1'b1;
  endfunction

  // Judge one job once a STATUS read after its completion record finds BUSY clear
  function automatic void idle_budget_judge(longint idle);
    idle_judged = 1'b1;
    if (!idle_budget_jobs.exists(idle_job)) return;
    if (idle_ckpt_aw < 0) begin
      error($sformatf("job %0d: idle with no checkpoint burst at %h", idle_job, write_lo));
      idle_budget_measured[idle_job] = -1;
      return;
    end
    idle_budget_measured[idle_job] = idle - idle_start;
    $display("MEASURE %s_idle_budget_job%0d %0d cycles from the last response in cycle %0d to STATUS.BUSY clear, first checkpoint AW at +%0d, record B at +%0d (target <= %0d)",
             case_name, idle_job, idle - idle_start, idle_start, idle_ckpt_aw - idle_start,
             idle_record_b - idle_start, IDLE_BUDGET);
    if (idle - idle_start > longint'(IDLE_BUDGET))
      error($sformatf("job %0d: idle with its checkpoint and records %0d cycles after the last response, above %0d",
                      idle_job, idle - idle_start, IDLE_BUDGET));
  endfunction

  // Follow the doorbell, the responses, the checkpoint AW, the record B and STATUS reads
  always @(posedge clk) begin
    if (rst_n && idle_budget_jobs.size() > 0) begin
      if (s_axil_awvalid && s_axil_awready && s_axil_awaddr == REG_SQ_TAIL) begin
        idle_job++;
        idle_last_response = -1;
        idle_start = -1;
        idle_ckpt_aw = -1;
        idle_record_b = -1;
        idle_judged = 1'b0;
      end
      if ((m_axi_rd_rvalid && m_axi_rd_rready && m_axi_rd_rlast)
          || (m_axi_wr_bvalid && m_axi_wr_bready))
        idle_last_response = longint'(cycle);
      if (m_axi_wr_awvalid && m_axi_wr_awready && aw_record && idle_ckpt_aw < 0
          && m_axi_wr_awaddr >= write_lo && m_axi_wr_awaddr < write_hi) begin
        idle_ckpt_aw = longint'(cycle);
        idle_start = idle_last_response;
      end
      if (record_b_cycle >= 0 && idle_record_b < 0) idle_record_b = record_b_cycle;

      // Take only reads issued after the record B, so an early poll cannot end the measure
      if (s_axil_arvalid && s_axil_arready) begin
        idle_status_pending = s_axil_araddr == REG_STATUS;
        idle_status_late = idle_record_b >= 0;
      end
      if (s_axil_rvalid && s_axil_rready && idle_status_pending) begin
        idle_status_pending = 1'b0;
        if (idle_status_late && !idle_judged && idle_job >= 0 && !s_axil_rdata[0])
          idle_budget_judge(longint'(cycle));
      end
    end
  end

  // Fail a planned job that was never judged
  function automatic void idle_budget_final();
    foreach (idle_budget_jobs[job])
      if (!idle_budget_measured.exists(job))
        error($sformatf("job %0d: idle budget not measured, no STATUS read found BUSY clear after its record",
                        job));
    if (idle_budget_jobs.size() > 0)
      progress($sformatf("idle budget judged for %0d jobs", idle_budget_measured.size()));
  endfunction
