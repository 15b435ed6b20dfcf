// Forecast order checks

  typedef struct {
    addr_t addr;
    int unsigned ids_min;
    longint ids_seen;
    longint cycle_seen;
  } fcst_busy_t;

  bit fcst_window_rate = 1'b0;
  fcst_busy_t fcst_busy[$];
  bit fcst_flip_given = 1'b0;
  longint unsigned fcst_flip_offset;
  int unsigned fcst_flip_run;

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
      "fcst_node_flip": begin
        need_args(tokens, 2, line);
`ifdef TB_FCST_PLANT
        fcst_flip_offset = parse_num(tokens[1], 1'b0, tokens[0]);
        fcst_flip_run = 32'(parse_num(tokens[2], 1'b0, tokens[0]));
        fcst_flip_given = 1'b1;
`else
        fail_now("fcst_node_flip needs a design with the forecast tree in staging");
`endif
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

`ifdef TB_FCST_PLANT
  // Flip a key bit of the level-1 forecast node word over the slot pair of the planned run,
  // right after each write that names the run as winner. A write from the run's own pair
  // clears the flip, so it is planted again until a replay from the sibling pair reads it.
`ifndef TB_FCST_TREE
  `define TB_FCST_TREE u_dut.u_staging.u_forecast.u_core
`endif
  `define TB_FCST_NODE `TB_FCST_TREE.g_pair.g_level[1].u_level.g_ram.u_ram
  localparam int unsigned FCST_NODE_FLIP_BIT = LEVELS + 100;

  bit fcst_flip_armed = 1'b0;
  int unsigned fcst_flip_address;
  int unsigned fcst_flips = 0;
  bit fcst_node_we;
  int unsigned fcst_node_waddr;

  always @(posedge clk) begin
    fcst_node_we = `TB_FCST_NODE.we;
    fcst_node_waddr = int'(`TB_FCST_NODE.waddr);
  end

  always @(negedge clk) begin
    if (fcst_flip_armed && fcst_node_we && fcst_node_waddr == fcst_flip_address
        && int'(`TB_FCST_NODE.g_model.mem[fcst_node_waddr][0+:LEVELS]) == int'(fcst_flip_run)) begin
      `TB_FCST_NODE.g_model.mem[fcst_node_waddr][FCST_NODE_FLIP_BIT] ^= 1'b1;
      if (fcst_flips == 0)
        progress($sformatf(
                 "bit %0d flipped in level-1 forecast node word %0d, winner run %0d",
                 FCST_NODE_FLIP_BIT,
                 fcst_node_waddr,
                 fcst_flip_run
                 ));
      fcst_flips++;
    end
  end

  // Arm in job 0 once the output passes the offset, disarm at its record
  initial begin
    @(negedge clk);
    if (fcst_flip_given) begin
      fcst_flip_address = (fcst_flip_run >> 5) * 16 + fcst_flip_run % 16;
      while (record_b_cycle < 0 && !(out_aw_seen
             && out_aw_top >= addr_t'(original_desc[191:128]) + 48'(fcst_flip_offset)))
        @(negedge clk);
      if (record_b_cycle >= 0) error("job 0 ended before the forecast node flip was armed");
      fcst_flip_armed = 1'b1;
      progress($sformatf("forecast node flip armed for run %0d", fcst_flip_run));
      while (record_b_cycle < 0) @(negedge clk);
      fcst_flip_armed = 1'b0;
      progress($sformatf("forecast node flip disarmed after %0d flips", fcst_flips));
      if (fcst_flips == 0) error("no level-1 forecast node write named the planned run");
    end
  end

  `undef TB_FCST_NODE
`endif
