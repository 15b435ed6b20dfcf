// AXI4 read subordinate model

module tb_axi_rd_sub (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  6:0] arid,
    input  logic [ 47:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic [  3:0] arcache,
    input  logic [  2:0] arprot,
    input  logic         arvalid,
    output logic         arready,
    output logic [  6:0] rid,
    output logic [511:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic         rvalid,
    input  logic         rready
);
  import tb_pkg::*;
  import ibs_pkg::*;

  localparam int unsigned IDS = 128;

  typedef struct {
    addr_t addr;
    int unsigned len;
    int unsigned beat;
    longint unsigned due;
    bit slverr;
    bit decerr;
    bit noresp;
    bit late;
    int corrupt;
    int slverr_beat;
  } burst_t;

  burst_t burst[IDS];
  bit busy[IDS];
  logic [6:0] issue_order[$];
  int unsigned attempt_count[addr_t];
  int current;

  // Late beats of bursts that a reset cut off, sent once the reset ends
  bit strays_after_reset = 1'b0;
  int unsigned strays_max = 4;
  logic [6:0] stray_ids[$];
  int unsigned strays_sent = 0;
  bit stray_beat = 1'b0;
  bit random_stray = 1'b0;

  // Beats of bursts answered past their time-out, as taken by the block
  int unsigned late_beats = 0;
  longint late_first_beat = -1;
  longint late_last_beat = -1;

  // Check one AR against the read rules
  function automatic void check_ar();
    addr_t first = araddr;
    addr_t last = araddr + 48'(64 * (int'(arlen) + 1)) - 48'd1;
    if (arsize != AXSIZE_64B) error($sformatf("AR id %0d: ARSIZE %0d", arid, arsize));
    if (arburst != AXBURST_INCR) error($sformatf("AR id %0d: ARBURST %0d", arid, arburst));
    if (arcache != AXCACHE_NORMAL) error($sformatf("AR id %0d: ARCACHE %h", arid, arcache));
    if (arprot != AXPROT_DATA) error($sformatf("AR id %0d: ARPROT %h", arid, arprot));
    if (arlen > 8'd3) error($sformatf("AR id %0d: ARLEN %0d above 3", arid, arlen));
    if (araddr[5:0] != 6'd0)
      error($sformatf("AR id %0d: address %h not 64-byte aligned", arid, araddr));
    if (first[47:12] != last[47:12])
      error($sformatf("AR id %0d: burst at %h crosses 4 KiB", arid, araddr));
    if (busy[arid]) error($sformatf("AR id %0d reused while outstanding", arid));
  endfunction

  // Accept one AR and decide how it will be answered
  function automatic void accept_ar();
    burst_t entry;
    int unsigned attempt;
    check_ar();
    attempt = attempt_count.exists(araddr) ? attempt_count[araddr] + 1 : 1;
    attempt_count[araddr] = attempt;
    entry.addr = araddr;
    entry.len = int'(arlen) + 1;
    entry.beat = 0;
    // The beat is offered after the edge in which it falls due, so subtract
    // one to make rd_latency the distance between the two handshakes.
    entry.due = cycle + ((rd_latency > 0) ? rd_latency - 1 : 0);
    if (rd_latency_jitter > 0) entry.due += longint'($urandom_range(rd_latency_jitter));
    entry.slverr = rd_slverr_attempts.exists(araddr) && attempt <= rd_slverr_attempts[araddr];
    entry.slverr_beat = rd_slverr_beat.exists(araddr) ? int'(rd_slverr_beat[araddr]) : int'(arlen);
    entry.decerr = rd_decerr_addr.exists(araddr);
    entry.noresp = rd_noresp_addr.exists(araddr) && attempt == 1;

    // Answer a burst that must time out long after its AR instead of never
    entry.late = entry.noresp && rd_late > 0;
    if (entry.late) begin
      entry.noresp = 1'b0;
      entry.due = cycle + rd_late;
    end
    entry.corrupt = (rd_corrupt_byte.exists(araddr) && attempt == 1) ?
        int'(rd_corrupt_byte[araddr]) : -1;
    burst[arid] = entry;
    busy[arid] = 1'b1;
    issue_order.push_back(arid);
    rd_outstanding++;
  endfunction

  // Pick the burst whose beat goes out next, or -1
  function automatic int pick_burst();
    int ready_ids[$];
    if (current >= 0 && !rd_interleave) return current;
    foreach (issue_order[i]) begin
      logic [6:0] id = issue_order[i];
      if (!burst[id].noresp && burst[id].due <= cycle) begin
        if (!rd_interleave) return int'(id);
        ready_ids.push_back(int'(id));
      end
    end
    if (ready_ids.size() == 0) return -1;
    return ready_ids[$urandom_range(ready_ids.size()-1)];
  endfunction

  // Pick an ID that is not outstanding for a stray beat, or -1
  int stray_id;
  function automatic int stray_pick();
    int ids[$];
    foreach (busy[i]) begin
      if (!busy[i]) ids.push_back(i);
    end
    stray_id = (ids.size() == 0) ? -1 : ids[$urandom_range(ids.size()-1)];
    return stray_id;
  endfunction

  function automatic void retire(logic [6:0] id);
    busy[id] = 1'b0;
    foreach (issue_order[i]) begin
      if (issue_order[i] == id) begin
        issue_order.delete(i);
        break;
      end
    end
    rd_outstanding--;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (strays_after_reset) begin
        foreach (issue_order[i]) begin
          if (stray_ids.size() < strays_max) stray_ids.push_back(issue_order[i]);
        end
      end
      stray_beat = 1'b0;
      random_stray = 1'b0;
      foreach (busy[i]) busy[i] = 1'b0;
      issue_order.delete();
      attempt_count.delete();
      current = -1;
      rd_outstanding = 0;
      arready <= 1'b0;
      rvalid <= 1'b0;
      rlast <= 1'b0;
      rid <= '0;
      rdata <= '0;
      rresp <= RESP_OKAY;
    end else begin
      bit hold;

      // Take the AR handshake
      if (arvalid && arready) accept_ar();
      arready <= ($urandom_range(99) < ar_ready_pct);

      // Retire the beat just taken
      if (rvalid && rready && random_stray) begin
        rd_strays_taken++;
      end else if (rvalid && rready && stray_beat) begin
        strays_sent++;
        progress($sformatf("read model: late beat on id %0d taken after the reset", rid));
      end else if (rvalid && rready) begin
        if (burst[rid].late) begin
          late_beats++;
          if (late_first_beat < 0) late_first_beat = longint'(cycle);
          late_last_beat = longint'(cycle);
        end
        burst[rid].beat++;
        if (rlast) begin
          retire(rid);
          current = -1;
        end
      end
      hold = rvalid && !rready;

      // Present a late beat of a cut-off burst ahead of every other beat
      if (!hold && stray_ids.size() > 0) begin
        stray_beat = 1'b1;
        random_stray = 1'b0;
        rvalid <= 1'b1;
        rid <= stray_ids.pop_front();
        rdata <= {16{32'hDEAD_BEEF}};
        rlast <= 1'b1;
        rresp <= RESP_OKAY;
      end else if (!hold && current < 0 && rd_strays_on && $urandom_range(rd_stray_every - 1) == 0
          && stray_pick() >= 0) begin
        stray_beat = 1'b0;
        random_stray = 1'b1;
        rvalid <= 1'b1;
        rid <= 7'(stray_id);
        rdata <= {16{$urandom}};
        rlast <= 1'b1;
        rresp <= RESP_OKAY;
      end else if (!hold) begin
        int id;
        stray_beat = 1'b0;
        random_stray = 1'b0;
        id = -1;
        if ($urandom_range(99) >= rd_gap_pct) id = pick_burst();
        if (id < 0) begin
          rvalid <= 1'b0;
          rlast  <= 1'b0;
        end else begin
          burst_t entry;
          bit last;
          line_t data;
          entry = burst[id];
          last = (entry.beat + 1 == entry.len);
          current = last ? -1 : id;
          rvalid <= 1'b1;
          rid <= 7'(id);
          data = entry.decerr ? '0 : mem_read(entry.addr + 48'(64 * entry.beat));
          if (entry.late && entry.beat == 0)
            progress($sformatf("late burst at %h answers on id %0d", entry.addr, id));

          // Flip one bit on the first attempt and still answer OKAY
          if (entry.corrupt >= 0 && entry.corrupt / 64 == int'(entry.beat))
            data[8*(entry.corrupt%64)] = ~data[8*(entry.corrupt%64)];
          rdata <= data;
          rlast <= last;
          if (entry.decerr) rresp <= RESP_DECERR;
          else if (entry.slverr && int'(entry.beat) == entry.slverr_beat) rresp <= RESP_SLVERR;
          else rresp <= RESP_OKAY;
        end
      end

      // Hold AR back while a stray beat waits, so that its ID cannot become outstanding under it
      if (random_stray) arready <= 1'b0;
    end
  end

  // Answer only outstanding IDs
  r_id_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !stray_beat && !random_stray |-> busy[rid])
  else error($sformatf("R beat on id %0d that is not outstanding", rid));

endmodule
