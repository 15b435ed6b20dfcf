// AXI4 write subordinate model

module tb_axi_wr_sub (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  6:0] awid,
    input  logic         awrecord,
    input  logic [ 47:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic [  3:0] awcache,
    input  logic [  2:0] awprot,
    input  logic         awvalid,
    output logic         awready,
    input  logic [511:0] wdata,
    input  logic [ 63:0] wstrb,
    input  logic         wlast,
    input  logic         wvalid,
    output logic         wready,
    output logic [  6:0] bid,
    output logic [  1:0] bresp,
    output logic         bvalid,
    input  logic         bready
);
  import tb_pkg::*;
  import ibs_pkg::*;

  typedef struct {
    logic [6:0] id;
    bit record;
    addr_t addr;
    int unsigned len;
  } aw_t;

  typedef struct {
    line_t data;
    mask_t strb;
    bit last;
    longint unsigned cycle;
  } w_t;

  typedef struct {
    logic [6:0] id;
    bit record;
    logic [1:0] resp;
    longint unsigned due;
    addr_t addr;
    bit held;
    bit late;
  } b_t;

  aw_t aw_queue[$];
  w_t w_queue[$];
  b_t b_queue[$];
  int unsigned w_beat;

  // Bursts whose B is held until the testbench releases it
  bit b_late_addr[addr_t];
  longint b_late_aw_cycle[addr_t];
  longint b_late_sent_cycle[addr_t];

  // Late B responses of bursts that a reset cut off, sent once the reset ends
  bit strays_after_reset = 1'b0;
  int unsigned strays_max = 4;
  logic [6:0] stray_ids[$];
  int unsigned strays_sent = 0;
  bit stray_b = 1'b0;

  // Let a held B go out once every earlier B of its ID has gone
  function automatic bit release_b(addr_t addr);
    foreach (b_queue[i]) begin
      if (b_queue[i].held && b_queue[i].addr == addr) begin
        b_queue[i].held = 1'b0;
        b_queue[i].due  = cycle;
        progress($sformatf("write model: held B for %h released", addr));
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Oldest due B whose ID has no held or waiting B ahead of it, or -1
  function automatic int pick_b();
    bit blocked[logic [6:0]];
    foreach (b_queue[i]) begin
      if (blocked.exists(b_queue[i].id)) continue;
      if (b_queue[i].held) begin
        blocked[b_queue[i].id] = 1'b1;
        continue;
      end
      if (b_queue[i].due > cycle) return -1;
      if (b_hold_output && !b_queue[i].record) return -1;
      return i;
    end
    return -1;
  endfunction

  function automatic void check_aw();
    addr_t last = awaddr + 48'(64 * (int'(awlen) + 1)) - 48'd1;
    if (awsize != AXSIZE_64B) error($sformatf("AW id %0d: AWSIZE %0d", awid, awsize));
    if (awburst != AXBURST_INCR) error($sformatf("AW id %0d: AWBURST %0d", awid, awburst));
    if (awcache != AXCACHE_NORMAL) error($sformatf("AW id %0d: AWCACHE %h", awid, awcache));
    if (awprot != AXPROT_DATA) error($sformatf("AW id %0d: AWPROT %h", awid, awprot));
    if (awlen > 8'd3) error($sformatf("AW id %0d: AWLEN %0d above 3", awid, awlen));
    if (awaddr[5:0] != 6'd0)
      error($sformatf("AW id %0d: address %h not 64-byte aligned", awid, awaddr));
    if (awaddr[47:12] != last[47:12])
      error($sformatf("AW id %0d: burst at %h crosses 4 KiB", awid, awaddr));
    if (32'(awid) >= WR_IDS) error($sformatf("AW id %0d is not a write ID", awid));
  endfunction

  // Pair W beats with their AW and write them to memory
  function automatic void drain_beats();
    while (aw_queue.size() > 0 && w_queue.size() > 0) begin
      aw_t aw = aw_queue[0];
      w_t  w = w_queue.pop_front();
      bit  last = (w_beat + 1 == aw.len);
      if (w.last != last)
        error($sformatf(
              "WLAST %0d on beat %0d of a %0d-beat burst at %h", w.last, w_beat, aw.len, aw.addr));
      mem_write(aw.addr + 48'(64 * w_beat), w.data, w.strb);
      if (!aw.record) begin
        if (first_out_w < 0) first_out_w = longint'(w.cycle);
        last_out_w = longint'(w.cycle);
        out_w_beats++;
        out_w_cycles.push_back(longint'(w.cycle));
      end
      w_beat++;
      if (last) begin
        b_t b;
        void'(aw_queue.pop_front());
        w_beat = 0;
        b.id   = aw.id;
        b.record = aw.record;
        b.resp = wr_bresp_addr.exists(aw.addr) ? wr_bresp_addr[aw.addr] : RESP_OKAY;
        b.due  = cycle + ((b_latency > 0) ? b_latency - 1 : 0);
        if (b_latency_jitter > 0) b.due += longint'($urandom_range(b_latency_jitter));
        b.addr = aw.addr;
        b.held = b_late_addr.exists(aw.addr);
        b.late = b.held;
        if (b.held) progress($sformatf("write model: B for %h held", aw.addr));
        if (wr_nob_addr.exists(aw.addr)) begin
          progress($sformatf("write model: B for %h withheld", aw.addr));
          wr_outstanding--;
        end else begin
          b_queue.push_back(b);
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (strays_after_reset) begin
        foreach (b_queue[i]) begin
          if (stray_ids.size() < strays_max) stray_ids.push_back(b_queue[i].id);
        end
        foreach (aw_queue[i]) begin
          if (stray_ids.size() < strays_max) stray_ids.push_back(aw_queue[i].id);
        end
      end
      stray_b = 1'b0;
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      w_beat = 0;
      wr_outstanding = 0;
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bid <= '0;
      bresp <= RESP_OKAY;
    end else begin

      // Take AW and W handshakes
      if (awvalid && awready) begin
        aw_t aw;
        check_aw();
        aw.id   = awid;
        aw.record = awrecord;
        aw.addr = awaddr;
        aw.len  = int'(awlen) + 1;
        aw_queue.push_back(aw);
        wr_outstanding++;
        if (!awrecord && first_out_aw < 0) first_out_aw = longint'(cycle);
        if (b_late_addr.exists(awaddr)) b_late_aw_cycle[awaddr] = longint'(cycle);
      end
      if (wvalid && wready) begin
        w_t w;
        w.data  = wdata;
        w.strb  = wstrb;
        w.last  = wlast;
        w.cycle = cycle;
        w_queue.push_back(w);
      end
      drain_beats();
      awready <= ($urandom_range(99) < aw_ready_pct);
      wready  <= ($urandom_range(99) < w_ready_pct);

      // Send a late B of a cut-off burst first, then the oldest due B
      if (bvalid && bready && stray_b) begin
        strays_sent++;
        progress($sformatf("write model: late B on id %0d taken after the reset", bid));
      end else if (bvalid && bready) begin
        wr_outstanding--;
      end
      if (!bvalid || bready) begin
        int pick;
        pick = pick_b();
        stray_b = 1'b0;
        if (stray_ids.size() > 0) begin
          stray_b = 1'b1;
          bvalid <= 1'b1;
          bid <= stray_ids.pop_front();
          bresp <= RESP_OKAY;
        end else if (pick >= 0) begin
          bvalid <= 1'b1;
          bid <= b_queue[pick].id;
          bresp <= b_queue[pick].resp;
          if (b_queue[pick].late)
            b_late_sent_cycle[b_queue[pick].addr] = longint'(cycle);
          b_queue.delete(pick);
        end else begin
          bvalid <= 1'b0;
        end
      end
    end
  end

endmodule
