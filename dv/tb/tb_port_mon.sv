// Port monitor and stop triggers

module tb_port_mon (
    input logic        clk,
    input logic        rst_n,
    input logic [ 6:0] m_axi_rd_arid,
    input logic [47:0] m_axi_rd_araddr,
    input logic        m_axi_rd_arvalid,
    input logic        m_axi_rd_arready,
    input logic [ 6:0] m_axi_rd_rid,
    input logic        m_axi_rd_rlast,
    input logic        m_axi_rd_rvalid,
    input logic        m_axi_rd_rready,
    input logic [47:0] m_axi_wr_awaddr,
    input logic        m_axi_wr_awvalid,
    input logic        m_axi_wr_awready
);
  import tb_pkg::*;
  import ibs_pkg::*;

  typedef enum int {
    ON_OUT_BEATS,
    ON_AW,
    ON_AR
  } trigger_e;

  typedef struct {
    logic [31:0] ctrl;
    string label;
    trigger_e trigger;
    longint unsigned value;
  } stop_t;

  // Stops in file order, the head one armed
  stop_t stops[$];
  bit stop_due = 1'b0;

  bit report_rate = 1'b0;
  addr_t stage_ecc2_addr[$];

  // Read-port statistics
  longint ar_last[RD_IDS];
  bit id_busy[RD_IDS];
  int unsigned ids_busy = 0;
  longint unsigned reuse_count = 0;
  longint unsigned reuse_sum = 0;
  longint unsigned reuse_max = 0;
  longint first_ar = -1;
  longint last_r = -1;
  longint unsigned cycles_total = 0;
  longint unsigned busy_sum_total = 0;
  longint unsigned idle_free_total = 0;
  longint unsigned r_stall_total = 0;
  longint unsigned cycles_at_first = 0;
  longint unsigned busy_sum_at_first = 0;
  longint unsigned idle_free_at_first = 0;
  longint unsigned r_stall_at_first = 0;
  longint unsigned cycles_at_last = 0;
  longint unsigned busy_sum_at_last = 0;
  longint unsigned idle_free_at_last = 0;
  longint unsigned r_stall_at_last = 0;

  // ID stress figures and the least of each that the case asks for
  int unsigned ids_peak = 0;
  longint rlast_at[RD_IDS];
  logic [6:0] ar_order[$];
  logic [6:0] beat_id_prev;
  bit beat_open = 1'b0;
  longint unsigned reuse_next = 0;
  longint unsigned interleaved = 0;
  longint unsigned out_of_order = 0;
  longint unsigned want_ids_peak = 0;
  longint unsigned want_reuse_next = 0;
  longint unsigned want_interleaved = 0;
  longint unsigned want_out_of_order = 0;
  bit id_figures = 1'b0;

  function automatic bit parse_number(string text, bit hex, output longint unsigned value);
    value = 0;
    if (text.len() == 0) return 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      byte c = text.getc(i);
      if (c >= "0" && c <= "9") value = value * (hex ? 16 : 10) + longint'(c - "0");
      else if (hex && c >= "a" && c <= "f") value = value * 16 + longint'(c - "a" + 10);
      else if (hex && c >= "A" && c <= "F") value = value * 16 + longint'(c - "A" + 10);
      else return 1'b0;
    end
    return 1'b1;
  endfunction

  // Take one job.txt line of the keys this monitor owns, return a problem or ""
  function automatic string parse_key(string line);
    string words[$];
    string word = "";
    longint unsigned value;
    for (int i = 0; i <= line.len(); i++) begin
      byte c = (i < line.len()) ? line.getc(i) : " ";
      if (c == " " || c == "\t" || c == "\n" || c == 8'd13) begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(c)};
      end
    end

    case (words[0])
      "report_rate": begin
        if (words.size() != 1) return "report_rate takes no value";
        report_rate = 1'b1;
      end
      "stage_ecc2": begin
        if (words.size() != 2 || !parse_number(words[1], 1'b1, value))
          return "stage_ecc2 takes one hex burst address";
`ifdef TB_STAGE_FAULT
        stage_ecc2_addr.push_back(addr_t'(value));
`else
        return "stage_ecc2 needs a staging fault injector, and this bench has none";
`endif
      end
      "stop": begin
        stop_t stop;
        if (words.size() != 4) return "stop takes <abort|preempt> <out|aw|ar> <value>";
        if (words[1] == "abort") stop.ctrl = 32'h3;
        else if (words[1] == "preempt") stop.ctrl = 32'h5;
        else return $sformatf("stop kind '%s' is neither abort nor preempt", words[1]);
        if (words[2] == "out") stop.trigger = ON_OUT_BEATS;
        else if (words[2] == "aw") stop.trigger = ON_AW;
        else if (words[2] == "ar") stop.trigger = ON_AR;
        else return $sformatf("stop trigger '%s' is not out, aw or ar", words[2]);
        if (!parse_number(words[3], stop.trigger != ON_OUT_BEATS, value))
          return $sformatf("bad stop value '%s'", words[3]);
        stop.value = value;
        stop.label = $sformatf("%s on %s %s", words[1], words[2], words[3]);
        stops.push_back(stop);
      end
      "expect_rd_ids_peak", "expect_rd_reuse_next", "expect_rd_interleaved",
          "expect_rd_out_of_order": begin
        if (words.size() != 2 || !parse_number(words[1], 1'b0, value))
          return $sformatf("%s takes one decimal count", words[0]);
        id_figures = 1'b1;
        case (words[0])
          "expect_rd_ids_peak": want_ids_peak = value;
          "expect_rd_reuse_next": want_reuse_next = value;
          "expect_rd_interleaved": want_interleaved = value;
          default: want_out_of_order = value;
        endcase
      end
      default: return $sformatf("unknown key '%s'", words[0]);
    endcase
    return "";
  endfunction

  // Hand the due stop to the harness, which writes it to CTRL
  function automatic logic [31:0] take_stop();
    stop_t stop = stops.pop_front();
    stop_due = 1'b0;
    progress($sformatf("stop trigger fired: %s, CTRL = 0x%0h", stop.label, stop.ctrl));
    return stop.ctrl;
  endfunction

  // Arm the head stop
  always @(posedge clk) begin
    if (rst_n && !stop_due && stops.size() > 0) begin
      case (stops[0].trigger)
        ON_OUT_BEATS: stop_due = out_w_beats >= stops[0].value;
        ON_AW:
        stop_due = m_axi_wr_awvalid && m_axi_wr_awready && m_axi_wr_awaddr == addr_t'(stops[0].value);
        ON_AR:
        stop_due = m_axi_rd_arvalid && m_axi_rd_arready && m_axi_rd_araddr == addr_t'(stops[0].value);
        default: stop_due = 1'b0;
      endcase
    end
  end

`ifdef TB_STAGE_FAULT
  // Arm the injector from a process, because a function cannot call its task
  always @(posedge clk) begin
    if (stage_ecc2_addr.size() > 0) tb_top.u_dut.u_stage_fault.arm(stage_ecc2_addr.pop_front());
  end
`endif

  // Count read-port cycles
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (id_busy[i]) begin
        id_busy[i] = 1'b0;
        ar_last[i] = -1;
        rlast_at[i] = -1;
      end
      ids_busy = 0;
      ar_order.delete();
      beat_open = 1'b0;
    end else begin
      cycles_total++;
      busy_sum_total += ids_busy;
      if (!m_axi_rd_arvalid && ids_busy < RD_IDS) idle_free_total++;
      if (m_axi_rd_rvalid && !m_axi_rd_rready) r_stall_total++;

      // Take the AR handshake
      if (m_axi_rd_arvalid && m_axi_rd_arready) begin
        if (first_ar < 0) begin
          first_ar = longint'(cycle);
          cycles_at_first = cycles_total;
          busy_sum_at_first = busy_sum_total;
          idle_free_at_first = idle_free_total;
          r_stall_at_first = r_stall_total;
        end
        if (ar_last[m_axi_rd_arid] >= 0) begin
          longint unsigned gap;
          gap = cycle - longint'(ar_last[m_axi_rd_arid]);
          reuse_count++;
          reuse_sum += gap;
          if (gap > reuse_max) reuse_max = gap;
        end
        ar_last[m_axi_rd_arid] = longint'(cycle);
        if (!id_busy[m_axi_rd_arid]) ids_busy++;
        id_busy[m_axi_rd_arid] = 1'b1;
        if (ids_busy > ids_peak) ids_peak = ids_busy;
        if (rlast_at[m_axi_rd_arid] >= 0 && longint'(cycle) == rlast_at[m_axi_rd_arid] + 1)
          reuse_next++;
        ar_order.push_back(m_axi_rd_arid);
      end

      // Count beats that cut into another open burst
      if (m_axi_rd_rvalid && m_axi_rd_rready) begin
        if (beat_open && m_axi_rd_rid != beat_id_prev) interleaved++;
        beat_id_prev = m_axi_rd_rid;
        beat_open = !m_axi_rd_rlast;
      end

      // Count bursts that end ahead of an older one
      if (m_axi_rd_rvalid && m_axi_rd_rready && m_axi_rd_rlast && id_busy[m_axi_rd_rid]) begin
        rlast_at[m_axi_rd_rid] = longint'(cycle);
        foreach (ar_order[i]) begin
          if (ar_order[i] == m_axi_rd_rid) begin
            if (i > 0) out_of_order++;
            ar_order.delete(i);
            break;
          end
        end
      end

      // Retire the ID on RLAST
      if (m_axi_rd_rvalid && m_axi_rd_rready && m_axi_rd_rlast) begin
        if (id_busy[m_axi_rd_rid]) ids_busy--;
        id_busy[m_axi_rd_rid] = 1'b0;
        last_r = longint'(cycle);
        cycles_at_last = cycles_total;
        busy_sum_at_last = busy_sum_total;
        idle_free_at_last = idle_free_total;
        r_stall_at_last = r_stall_total;
      end
    end
  end

  // Print the ID stress figures and hold each to the least the case asks for
  function automatic void check_id_figures(string name);
    $display("MEASURE %s_rd_ids_peak %0d (at least %0d)", name, ids_peak, want_ids_peak);
    $display("MEASURE %s_rd_reuse_next %0d (ARs on an ID in the cycle after its RLAST, at least %0d)",
             name, reuse_next, want_reuse_next);
    $display("MEASURE %s_rd_interleaved %0d (beats cutting into an open burst, at least %0d)",
             name, interleaved, want_interleaved);
    $display("MEASURE %s_rd_out_of_order %0d (RLASTs ahead of an older burst, at least %0d)",
             name, out_of_order, want_out_of_order);
    if (ids_peak < want_ids_peak)
      error($sformatf("at most %0d read IDs in flight, the case needs %0d", ids_peak, want_ids_peak));
    if (reuse_next < want_reuse_next)
      error($sformatf("%0d IDs reused in the cycle after RLAST, the case needs %0d", reuse_next,
                      want_reuse_next));
    if (interleaved < want_interleaved)
      error($sformatf("%0d interleaved R beats, the case needs %0d", interleaved, want_interleaved));
    if (out_of_order < want_out_of_order)
      error($sformatf("%0d bursts completed out of order, the case needs %0d", out_of_order,
                      want_out_of_order));
  endfunction

  // Check the stops, then print the read-port figures from the first AR to the last RLAST
  function automatic void report(string name, int unsigned entry_bytes, bit rate_measured);
    longint unsigned window = cycles_at_last - cycles_at_first;
    real entries = (entry_bytes != 0) ? real'(out_w_beats) * real'(64 / entry_bytes) : 0.0;
    if (stops.size() != 0) error($sformatf("stop trigger '%s' never fired", stops[0].label));
    if (id_figures) check_id_figures(name);
    if (!rate_measured && !report_rate) return;
    if (out_w_beats < 2 || entry_bytes == 0) begin
      error("rate: fewer than two output W beats or unknown entry size");
    end else begin
      if (report_rate) begin
        $display("MEASURE %s_rate %.4f entries/cycle (no target)", name,
                 entries / real'(last_out_w - first_out_w + 1));
        $display("MEASURE %s_out_window cycles %0d to %0d (first and last output W beat)", name,
                 first_out_w, last_out_w);
      end
      $display("MEASURE %s_rate_from_doorbell %.4f entries/cycle (no verdict)", name,
               entries / real'(last_out_w - longint'(tb_top.doorbell_cycle)));
    end
    if (first_ar < 0 || window == 0) begin
      error("read-port figures: no read burst completed");
      return;
    end
    $display("MEASURE %s_rd_window %0d cycles (first AR in cycle %0d, last RLAST in cycle %0d)",
             name, window, first_ar, last_r);
    $display("MEASURE %s_rd_id_reuse_mean %.1f cycles (AR to next AR on the same ID, %0d reuses)",
             name, reuse_count ? real'(reuse_sum) / real'(reuse_count) : 0.0, reuse_count);
    $display("MEASURE %s_rd_id_reuse_max %0d cycles", name, reuse_max);
    $display("MEASURE %s_rd_ids_in_use_mean %.2f", name,
             real'(busy_sum_at_last - busy_sum_at_first) / real'(window));
    $display("MEASURE %s_rd_ar_idle_id_free %0d cycles (%.4f of the window)", name,
             idle_free_at_last - idle_free_at_first,
             real'(idle_free_at_last - idle_free_at_first) / real'(window));
    $display("MEASURE %s_rd_rvalid_no_rready %0d cycles (%.4f of the window)", name,
             r_stall_at_last - r_stall_at_first,
             real'(r_stall_at_last - r_stall_at_first) / real'(window));
  endfunction

endmodule

bind ibs_top tb_port_mon u_port_mon (.*);
