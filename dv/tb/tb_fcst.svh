// Forecast order checks

  typedef struct {
    addr_t addr;
    int unsigned ids_min;
    longint ids_seen;
    longint cycle_seen;
  } fcst_busy_t;

  bit fcst_window_rate = 1'b0;
  fcst_busy_t fcst_busy[$];

  // Take the keys of the forecast cases, return 0 for any other key
  function automatic bit fcst_parse(token_q tokens, string line);
    case (tokens[0])
      "report_window_rate": begin
        need_args(tokens, 0, line);
        fcst_window_rate = 1'b1;
      end
      "fcst_busy_ar": begin
        fcst_busy_t busy;
        need_args(tokens, 2, line);
        busy.addr = 48'(parse_num(tokens[1], 1'b1, tokens[0]));
        busy.ids_min = 32'(parse_num(tokens[2], 1'b0, tokens[0]));
        busy.ids_seen = -1;
        busy.cycle_seen = -1;
        fcst_busy.push_back(busy);
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Stop once enough read beats have landed and every ARID is taken
  function automatic bit fcst_ids_full(longint unsigned beats);
    return attempt_rd_beats >= beats && rd_outstanding >= RD_IDS;
  endfunction

  // Note the ARIDs in use at the first AR of each watched burst
  always @(posedge clk) begin
    if (rst_n && m_axi_rd_arvalid && m_axi_rd_arready) begin
      foreach (fcst_busy[i]) begin
        if (fcst_busy[i].ids_seen < 0 && m_axi_rd_araddr == fcst_busy[i].addr) begin
          fcst_busy[i].ids_seen   = longint'(rd_outstanding);
          fcst_busy[i].cycle_seen = longint'(cycle);
          progress($sformatf(
                   "watched burst %h issued with %0d reads outstanding, %0d output beats written",
                   fcst_busy[i].addr,
                   rd_outstanding,
                   out_w_beats
                   ));
        end
      end
    end
  end

  function automatic void fcst_report();
    foreach (fcst_busy[i]) begin
      if (fcst_busy[i].ids_seen < 0) begin
        error($sformatf("watched burst %h never issued", fcst_busy[i].addr));
        continue;
      end
      $display(
          "MEASURE %s_busy_ar %0d reads outstanding at the first AR of %h in cycle %0d (at least %0d)",
          case_name, fcst_busy[i].ids_seen, fcst_busy[i].addr, fcst_busy[i].cycle_seen,
          fcst_busy[i].ids_min);
      if (fcst_busy[i].ids_seen < longint'(fcst_busy[i].ids_min))
        error($sformatf(
              "burst %h issued with %0d reads outstanding, fewer than %0d",
              fcst_busy[i].addr,
              fcst_busy[i].ids_seen,
              fcst_busy[i].ids_min
              ));
    end
    if (fcst_window_rate) fcst_report_window();
  endfunction

  // Report the steady-state window rate without a verdict
  function automatic void fcst_report_window();
    int unsigned beats = out_w_cycles.size();
    int unsigned low = beats / 10;
    int unsigned high = beats - 1 - low;
    real per_beat = real'(64 / ((entry_bytes_first == 0) ? 64 : entry_bytes_first));
    if (beats < 20 || entry_bytes_first == 0) begin
      error("report_window_rate: fewer than 20 output W beats or unknown entry size");
      return;
    end
    $display("MEASURE %s_rate %.4f entries/cycle (steady-state window, no target)", case_name,
             real'(high - low) * per_beat / real'(out_w_cycles[high] - out_w_cycles[low]));
    $display("MEASURE %s_rate_whole %.4f entries/cycle (whole output, no target)", case_name,
             real'(beats) * per_beat / real'(last_out_w - first_out_w + 1));
  endfunction
