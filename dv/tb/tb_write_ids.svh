// Write ID rules and late read beats

  localparam int unsigned WRITE_IDS = 4;
  localparam logic [11:0] REG_WR_TIMEOUT = 12'h128;

  // The block sees a B time-out within 4 cycles. The bench counts the age from
  // the AW handshake, and W beats can trail it, so a margin is added before an
  // ID is taken as retired for certain.
  localparam int unsigned WRITE_ID_DETECT = 4;
  localparam int unsigned WRITE_ID_MARGIN = 64;

  bit write_ids_check = 1'b0;
  int unsigned write_ids_switches_expected;
  int unsigned write_id_current;
  bit write_id_retired[WRITE_IDS];
  bit write_id_must_move;
  longint write_id_issued[WRITE_IDS][$];
  bit write_id_withheld[WRITE_IDS][$];
  addr_t write_id_addr[WRITE_IDS][$];
  int unsigned write_id_timeouts;
  int unsigned write_id_strays;
  int unsigned write_id_switches = 0;
  int unsigned write_id_aws[WRITE_IDS];

  function automatic bit write_ids_on();
    return write_ids_check;
  endfunction

  function automatic int unsigned write_ids_strays();
    return write_id_strays;
  endfunction

  function automatic longint write_id_limit();
    return longint'(timeout_default ? TIMEOUT_RESET : timeout_value);
  endfunction

  // True once the oldest open burst of the ID is older than the time-out plus extra cycles
  function automatic bit write_id_past(int unsigned id, longint extra);
    if (write_id_issued[id].size() == 0) return 1'b0;
    return longint'(cycle) - write_id_issued[id][0] > write_id_limit() + extra;
  endfunction

  function automatic bit write_id_due(int unsigned id);
    return write_id_retired[id] || write_id_past(id, 0);
  endfunction

  function automatic void write_id_retire(int unsigned id);
    write_id_retired[id] = 1'b1;
    write_id_timeouts++;
    if (id == write_id_current) write_id_must_move = 1'b1;
    progress($sformatf(
             "write IDs: ID %0d retired, burst at %h open since cycle %0d",
             id,
             write_id_addr[id][0],
             write_id_issued[id][0]
             ));
  endfunction

  // Pair a B with the oldest burst of its ID that the memory model answers
  function automatic void write_id_take_b(int unsigned id);
    int index = -1;
    if (id >= WRITE_IDS) begin
      write_id_strays++;
      return;
    end
    for (int i = 0; i < write_id_withheld[id].size(); i++) begin
      if (!write_id_withheld[id][i]) begin
        index = i;
        break;
      end
    end
    if (index < 0 || write_id_retired[id]) write_id_strays++;
    if (index < 0) return;
    write_id_issued[id].delete(index);
    write_id_withheld[id].delete(index);
    write_id_addr[id].delete(index);
    if (write_id_retired[id] && write_id_issued[id].size() == 0) begin
      write_id_retired[id] = 1'b0;
      progress($sformatf("write IDs: every burst on ID %0d answered, ID back in use", id));
    end
  endfunction

  // Check an AW against the current ID and the retired set
  function automatic void write_id_take_aw(int unsigned id, addr_t addr);
    if (id >= WRITE_IDS) return;
    if (write_id_retired[id]) begin
      error($sformatf("AW at %h on retired write ID %0d", addr, id));
    end else if (id != write_id_current) begin
      bit lowest = 1'b1;
      for (int unsigned lower = 0; lower < id; lower++) begin
        if (!write_id_due(lower)) lowest = 1'b0;
      end
      if (!write_id_must_move && !write_id_due(write_id_current))
        error($sformatf(
              "AW at %h on write ID %0d while ID %0d is current and not retired",
              addr,
              id,
              write_id_current
              ));
      else if (!lowest)
        error($sformatf("AW at %h on write ID %0d, but a lower ID is not retired", addr, id));
      if (!write_id_retired[write_id_current] && write_id_past(write_id_current, 0))
        write_id_retire(write_id_current);
      progress($sformatf("write IDs: current ID %0d, was %0d", id, write_id_current));
      write_id_current = id;
      write_id_must_move = 1'b0;
      write_id_switches++;
    end
    write_id_issued[id].push_back(longint'(cycle));
    write_id_withheld[id].push_back(wr_nob_addr.exists(addr));
    write_id_addr[id].push_back(addr);
    write_id_aws[id]++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      write_id_current = 0;
      write_id_must_move = 1'b0;
      write_id_timeouts = 0;
      write_id_strays = 0;
      for (int unsigned id = 0; id < WRITE_IDS; id++) begin
        write_id_retired[id] = 1'b0;
        write_id_issued[id].delete();
        write_id_withheld[id].delete();
        write_id_addr[id].delete();
        write_id_aws[id] = 0;
      end
    end else if (write_ids_check) begin
      if (m_axi_wr_bvalid && m_axi_wr_bready) write_id_take_b(int'(m_axi_wr_bid));

      // Retire an ID whose time-out the block must have seen by now
      for (int unsigned id = 0; id < WRITE_IDS; id++) begin
        if (!write_id_retired[id] && write_id_past(id, WRITE_ID_DETECT + WRITE_ID_MARGIN))
          write_id_retire(id);
      end

      if (m_axi_wr_awvalid && m_axi_wr_awready)
        write_id_take_aw(int'(m_axi_wr_awid), m_axi_wr_awaddr);
    end
  end

  // Compare the time-out and stray counters with the bench's own count
  task automatic write_ids_counters(string when);
    string uses = "";
    if (!write_ids_check) return;
    for (int unsigned id = 0; id < WRITE_IDS; id++)
      uses = {uses, $sformatf(" %0d", write_id_aws[id])};
    csr_expect(REG_WR_TIMEOUT, write_id_timeouts, $sformatf("WR_TIMEOUT %s", when));
    csr_expect(REG_WR_STRAY, write_id_strays, $sformatf("WR_STRAY %s", when));
    progress($sformatf(
             "write IDs %s: current %0d, AWs per ID%s, %0d time-outs, %0d stray B",
             when,
             write_id_current,
             uses,
             write_id_timeouts,
             write_id_strays
             ));
  endtask

  function automatic void write_ids_final();
    if (!write_ids_check) return;
    if (write_id_switches != write_ids_switches_expected)
      error($sformatf(
            "write ID changed %0d times, the case expects %0d",
            write_id_switches,
            write_ids_switches_expected
            ));
  endfunction

  // Late read beats must fall between the start of a later job and its record
  bit late_window_given = 1'b0;
  addr_t late_window_lo;
  addr_t late_window_hi;
  addr_t late_window_record;
  longint late_window_start = -1;
  longint late_window_end = -1;

  always @(posedge clk) begin
    if (rst_n && late_window_given) begin
      if (late_window_start < 0 && m_axi_rd_arvalid && m_axi_rd_arready
          && m_axi_rd_araddr >= late_window_lo && m_axi_rd_araddr < late_window_hi)
        late_window_start = longint'(cycle);
      if (late_window_end < 0 && m_axi_wr_awvalid && m_axi_wr_awready
          && m_axi_wr_awaddr == late_window_record)
        late_window_end = longint'(cycle);
    end
  end

  function automatic void check_late_window();
    if (!late_window_given) return;
    progress($sformatf(
             "late read: %0d beats in cycles %0d to %0d, later job's first data AR in cycle %0d, its record AW in cycle %0d",
             u_rd_mem.late_beats,
             u_rd_mem.late_first_beat,
             u_rd_mem.late_last_beat,
             late_window_start,
             late_window_end
             ));
    if (u_rd_mem.late_beats == 0) error("no late read beat was taken");
    else if (late_window_start < 0) error("no AR of the later job's run data was seen");
    else if (late_window_end < 0) error("no AW of the later job's completion record was seen");
    else if (u_rd_mem.late_first_beat <= late_window_start)
      error($sformatf(
            "first late beat in cycle %0d, not after the later job's first data AR in cycle %0d",
            u_rd_mem.late_first_beat,
            late_window_start
            ));
    else if (u_rd_mem.late_last_beat >= late_window_end)
      error($sformatf(
            "last late beat in cycle %0d, not before the later job's record AW in cycle %0d",
            u_rd_mem.late_last_beat,
            late_window_end
            ));

    // Every beat of a stale ID is dropped and counted
    expect_more(REG_RD_STRAY, u_rd_mem.late_beats);
  endfunction
