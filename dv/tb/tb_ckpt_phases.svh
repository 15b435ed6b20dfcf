// Checkpoint phases at the write port

  typedef struct {
    addr_t addr;
    int unsigned id;
    longint aw;
    longint b;
  } phase_burst_t;

  phase_burst_t phase_bursts[$];
  longint phase_w_first[$];
  longint phase_w_last[$];
  int unsigned phase_b_wait[int][$];
  bit phase_w_open = 1'b0;
  longint phase_last_rlast = -1;
  longint phase_stop = -1;
  logic [11:0] phase_lite_addr;

  function automatic void phase_clear();
    phase_bursts.delete();
    phase_w_first.delete();
    phase_w_last.delete();
    phase_b_wait.delete();
    phase_w_open = 1'b0;
    phase_last_rlast = -1;
    phase_stop = -1;
  endfunction

  // Record every write burst of the attempt with its handshake cycles
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_clear();
    end else begin
      if (m_axi_wr_awvalid && m_axi_wr_awready) begin
        phase_burst_t burst;
        burst.addr = m_axi_wr_awaddr;
        burst.id = int'(m_axi_wr_awid);
        burst.aw = longint'(cycle);
        burst.b = -1;
        phase_b_wait[burst.id].push_back(phase_bursts.size());
        phase_bursts.push_back(burst);
      end
      if (m_axi_wr_wvalid && m_axi_wr_wready) begin
        if (!phase_w_open) phase_w_first.push_back(longint'(cycle));
        phase_w_open = !m_axi_wr_wlast;
        if (m_axi_wr_wlast) phase_w_last.push_back(longint'(cycle));
      end
      if (m_axi_rd_rvalid && m_axi_rd_rready && m_axi_rd_rlast) phase_last_rlast = longint'(cycle);

      // An abort or preempt is a CTRL write with bit 1 or 2 set
      if (s_axil_awvalid && s_axil_awready) phase_lite_addr = s_axil_awaddr[11:0];
      if (s_axil_wvalid && s_axil_wready && s_axil_wdata[2:1] != 2'b00
          && (s_axil_awvalid && s_axil_awready ? s_axil_awaddr[11:0] : phase_lite_addr) == REG_CTRL)
        phase_stop = longint'(cycle);
      if (m_axi_wr_bvalid && m_axi_wr_bready && phase_b_wait.exists(
              int'(m_axi_wr_bid)
          ) && phase_b_wait[int'(m_axi_wr_bid)].size() > 0)
        phase_bursts[phase_b_wait[int'(m_axi_wr_bid)].pop_front()].b = longint'(cycle);
    end
  end

  function automatic string phase_span(longint start, longint first, longint last);
    if (first < 0) return "none";
    if (first == last) return $sformatf("%0d", first - start);
    return $sformatf("%0d to %0d", first - start, last - start);
  endfunction

  // Print the write phases after the last data response, relative to it
  function automatic void report_phases(int attempt, longint start, addr_t store);
    longint first_aw[string];
    longint last_aw[string];
    longint first_w[string];
    longint last_w[string];
    longint last_b[string];
    int unsigned bursts[string];
    longint widest_gap = 0;
    longint out_b_first = -1;
    longint out_b_last = -1;
    int unsigned out_b_after_stop = 0;
    longint previous_aw = -1;
    string kinds[$] = '{"output", "header", "committed", "arrived", "error", "record", "other"};
    addr_t error_lo = eq_base;
    addr_t error_hi = eq_base + 48'(64 << eq_size);

    foreach (kinds[k]) begin
      first_aw[kinds[k]] = -1;
      last_aw[kinds[k]]  = -1;
      first_w[kinds[k]]  = -1;
      last_w[kinds[k]]   = -1;
      last_b[kinds[k]]   = -1;
      bursts[kinds[k]]   = 0;
    end

    // Sort the bursts by address into the phases of the checkpoint
    foreach (phase_bursts[i]) begin
      phase_burst_t burst = phase_bursts[i];
      string kind;
      if (burst.addr == store) kind = "header";
      else if (burst.addr >= store + 48'h100 && burst.addr < store + 48'(256 + 4 * CKPT_RUNS))
        kind = "committed";
      else if (burst.addr >= store + 48'(256 + 4 * CKPT_RUNS) && burst.addr < store + 48'(CKPT_BYTES))
        kind = "arrived";
      else if (burst.addr == record_addr) kind = "record";
      else if (burst.addr >= error_lo && burst.addr < error_hi) kind = "error";
      else if (burst.addr >= write_lo && burst.addr < write_hi) kind = "other";
      else kind = "output";

      // Output B responses that came back after the stop command
      if (kind == "output" && phase_stop >= 0 && burst.b >= phase_stop) begin
        if (out_b_first < 0 || burst.b < out_b_first) out_b_first = burst.b;
        if (burst.b > out_b_last) out_b_last = burst.b;
        out_b_after_stop++;
      end
      if (burst.b >= 0 && burst.b < start) continue;
      if (first_aw[kind] < 0) first_aw[kind] = burst.aw;
      last_aw[kind] = burst.aw;
      if (i < phase_w_first.size() && first_w[kind] < 0) first_w[kind] = phase_w_first[i];
      if (i < phase_w_last.size()) last_w[kind] = phase_w_last[i];
      if (burst.b > last_b[kind]) last_b[kind] = burst.b;
      bursts[kind]++;
      if ($test$plusargs("phase_bursts") && kind != "output")
        $display(
            "PHASE %s job %0d burst %h %-9s AW %0d  W %s  B %0d",
            case_name,
            attempt,
            burst.addr,
            kind,
            burst.aw - start,
            i < phase_w_last.size() ? phase_span(
                start, phase_w_first[i], phase_w_last[i]
            ) : "none",
            burst.b - start
        );
      if (kind == "committed" || kind == "arrived") begin
        if (previous_aw >= 0 && burst.aw - previous_aw > widest_gap)
          widest_gap = burst.aw - previous_aw;
        previous_aw = burst.aw;
      end
    end

    $display("PHASE %s job %0d stop command %0d  last RLAST %0d  %0d output B after the stop %s",
             case_name, attempt, phase_stop < 0 ? 0 : phase_stop - start, phase_last_rlast - start,
             out_b_after_stop, phase_span(start, out_b_first, out_b_last));
    foreach (kinds[k]) begin
      string kind = kinds[k];
      if (bursts[kind] == 0) continue;
      $display("PHASE %s job %0d %-9s %3d bursts  AW %s  W %s  B %s", case_name, attempt, kind,
               bursts[kind], phase_span(start, first_aw[kind], last_aw[kind]), phase_span(
               start, first_w[kind], last_w[kind]), phase_span(start, last_b[kind], last_b[kind]));
    end
    $display("PHASE %s job %0d widest AW gap between count bursts %0d cycles", case_name, attempt,
             widest_gap);
  endfunction
