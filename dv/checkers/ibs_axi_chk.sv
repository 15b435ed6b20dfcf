// AXI4 manager port checker

module ibs_axi_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  6:0] m_axi_rd_arid,
    input logic [ 47:0] m_axi_rd_araddr,
    input logic [  7:0] m_axi_rd_arlen,
    input logic [  2:0] m_axi_rd_arsize,
    input logic [  1:0] m_axi_rd_arburst,
    input logic [  3:0] m_axi_rd_arcache,
    input logic [  2:0] m_axi_rd_arprot,
    input logic         m_axi_rd_arvalid,
    input logic         m_axi_rd_arready,
    input logic [  6:0] m_axi_rd_rid,
    input logic [  1:0] m_axi_rd_rresp,
    input logic         m_axi_rd_rlast,
    input logic         m_axi_rd_rvalid,
    input logic         m_axi_rd_rready,
    input logic [  6:0] m_axi_wr_awid,
    input logic [ 47:0] m_axi_wr_awaddr,
    input logic [  7:0] m_axi_wr_awlen,
    input logic [  2:0] m_axi_wr_awsize,
    input logic [  1:0] m_axi_wr_awburst,
    input logic [  3:0] m_axi_wr_awcache,
    input logic [  2:0] m_axi_wr_awprot,
    input logic         m_axi_wr_awvalid,
    input logic         m_axi_wr_awready,
    input logic [511:0] m_axi_wr_wdata,
    input logic [ 63:0] m_axi_wr_wstrb,
    input logic         m_axi_wr_wlast,
    input logic         m_axi_wr_wvalid,
    input logic         m_axi_wr_wready,
    input logic [  6:0] m_axi_wr_bid,
    input logic [  1:0] m_axi_wr_bresp,
    input logic         m_axi_wr_bvalid,
    input logic         m_axi_wr_bready
);
  import ibs_pkg::*;

  localparam int unsigned RESET_LATENCY = 3;

  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam int unsigned SEQ_W = 32;
  localparam int unsigned RING = 512;
  localparam int unsigned RING_W = $clog2(RING);
  localparam int unsigned CNT_W = 9;

  logic ar_hs;
  logic r_hs;
  logic aw_hs;
  logic w_hs;
  logic b_hs;

  assign ar_hs = m_axi_rd_arvalid && m_axi_rd_arready;
  assign r_hs  = m_axi_rd_rvalid && m_axi_rd_rready;
  assign aw_hs = m_axi_wr_awvalid && m_axi_wr_awready;
  assign w_hs  = m_axi_wr_wvalid && m_axi_wr_wready;
  assign b_hs  = m_axi_wr_bvalid && m_axi_wr_bready;

  // Outstanding read IDs
  logic [  IDS-1:0] rd_busy_q;
  logic [CNT_W-1:0] rd_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_busy_q  <= '0;
      rd_count_q <= '0;
    end else begin
      if (ar_hs) rd_busy_q[m_axi_rd_arid] <= 1'b1;
      if (r_hs && m_axi_rd_rlast) rd_busy_q[m_axi_rd_rid] <= 1'b0;
      rd_count_q <= rd_count_q + CNT_W'(ar_hs) - CNT_W'(r_hs && m_axi_rd_rlast && rd_busy_q[m_axi_rd_rid]);
    end
  end

  // Pair W bursts with AW in issue order
  logic [SEQ_W-1:0] aw_seq_q;
  logic [SEQ_W-1:0] w_seq_q;
  logic [8:0] w_beat_q;
  logic [7:0] aw_len_q[RING];
  logic [6:0] aw_id_q[RING];
  logic [8:0] w_len_q[RING];
  logic signed [SEQ_W-1:0] aw_ahead;
  logic w_len_known;
  logic [7:0] w_len_expected;
  logic w_error;
  logic aw_error;
  logic done_valid;
  logic [6:0] done_id;

  assign aw_ahead = aw_seq_q - w_seq_q;

  always_comb begin
    w_len_known = 1'b0;
    w_len_expected = '0;
    if (aw_ahead > 0) begin
      w_len_known = 1'b1;
      w_len_expected = aw_len_q[w_seq_q[RING_W-1:0]];
    end else if (aw_ahead == 0 && aw_hs) begin
      w_len_known = 1'b1;
      w_len_expected = m_axi_wr_awlen;
    end
    w_error = w_hs && w_len_known &&
        ((w_beat_q > {1'b0, w_len_expected}) || (m_axi_wr_wlast != (w_beat_q == {1'b0, w_len_expected})));
    aw_error = aw_hs && (aw_ahead < 0) && (w_len_q[aw_seq_q[RING_W-1:0]] != {1'b0, m_axi_wr_awlen});

    // A burst is complete once both its AW and its last W beat are in
    done_valid = 1'b0;
    done_id = '0;
    if (w_hs && m_axi_wr_wlast && w_len_known) begin
      done_valid = 1'b1;
      done_id = (aw_ahead > 0) ? aw_id_q[w_seq_q[RING_W-1:0]] : m_axi_wr_awid;
    end else if (aw_hs && aw_ahead < 0) begin
      done_valid = 1'b1;
      done_id = m_axi_wr_awid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_seq_q <= '0;
      w_seq_q  <= '0;
      w_beat_q <= '0;
    end else begin
      if (aw_hs) begin
        aw_len_q[aw_seq_q[RING_W-1:0]] <= m_axi_wr_awlen;
        aw_id_q[aw_seq_q[RING_W-1:0]] <= m_axi_wr_awid;
        aw_seq_q <= aw_seq_q + 1;
      end
      if (w_hs) begin
        if (m_axi_wr_wlast) begin
          w_len_q[w_seq_q[RING_W-1:0]] <= w_beat_q;
          w_seq_q <= w_seq_q + 1;
          w_beat_q <= '0;
        end else begin
          w_beat_q <= w_beat_q + 1;
        end
      end
    end
  end

  // Per-AWID bursts issued, complete and answered
  logic [IDS-1:0][CNT_W-1:0] wr_issued_q;
  logic [IDS-1:0][CNT_W-1:0] wr_done_q;

  // Bursts that were outstanding at a reset may still be answered after it,
  // and the block drops such a B as a stray. The allowance is kept through
  // reset and is given up by the first AW on the ID after it, because a late B
  // could then no longer be told from the answer to the new burst.
  localparam int unsigned LATE_W = 16;
  logic [IDS-1:0][LATE_W-1:0] wr_late_q = '0;
  logic b_late;

  assign b_late = b_hs && wr_late_q[m_axi_wr_bid] != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        if (wr_late_q[id] <= LATE_W'(2 ** LATE_W - 1 - 2 ** CNT_W))
          wr_late_q[id] <= wr_late_q[id] + LATE_W'(wr_issued_q[id]);
      end
    end else begin
      if (b_late) wr_late_q[m_axi_wr_bid] <= wr_late_q[m_axi_wr_bid] - 1;
      if (aw_hs) wr_late_q[m_axi_wr_awid] <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_issued_q <= '0;
      wr_done_q   <= '0;
    end else begin
      if (aw_hs) wr_issued_q[m_axi_wr_awid] <= wr_issued_q[m_axi_wr_awid] + 1;
      if (done_valid && !(b_hs && !b_late && m_axi_wr_bid == done_id))
        wr_done_q[done_id] <= wr_done_q[done_id] + 1;
      if (b_hs && !b_late) begin
        wr_issued_q[m_axi_wr_bid] <= wr_issued_q[m_axi_wr_bid] - 1 + CNT_W'(aw_hs && m_axi_wr_awid == m_axi_wr_bid);
        if (!(done_valid && done_id == m_axi_wr_bid))
          wr_done_q[m_axi_wr_bid] <= wr_done_q[m_axi_wr_bid] - 1;
      end
    end
  end

  logic b_expected;
  logic ar_id_busy;

  assign b_expected = wr_done_q[m_axi_wr_bid] != '0 || wr_late_q[m_axi_wr_bid] != '0;
  assign ar_id_busy = rd_busy_q[m_axi_rd_arid];

  // Reset behavior. The ports follow rst_n RESET_LATENCY cycles late, so they
  // are quiet from that many cycles into a reset until as long after it.
  rd_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n [* RESET_LATENCY] |=> !m_axi_rd_arvalid [* RESET_LATENCY]);
  wr_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n [* RESET_LATENCY] |=>
      (!m_axi_wr_awvalid && !m_axi_wr_wvalid) [* RESET_LATENCY]);
  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n [* RESET_LATENCY] |=>
      (!m_axi_rd_rready && !m_axi_wr_bready) [* RESET_LATENCY]);

  // AR channel
  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rd_arvalid && !m_axi_rd_arready |=> m_axi_rd_arvalid && $stable(
      m_axi_rd_arid
  ) && $stable(
      m_axi_rd_araddr
  ) && $stable(
      m_axi_rd_arlen
  ) && $stable(
      m_axi_rd_arsize
  ) && $stable(
      m_axi_rd_arburst
  ) && $stable(
      m_axi_rd_arcache
  ) && $stable(
      m_axi_rd_arprot
  ));
  ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rd_arvalid |-> !ar_id_busy);
  ar_format :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rd_arvalid |-> m_axi_rd_arsize == AXSIZE_64B && m_axi_rd_arburst == AXBURST_INCR &&
      m_axi_rd_arcache == AXCACHE_NORMAL && m_axi_rd_arprot == AXPROT_DATA && m_axi_rd_arlen <= 8'd3 &&
      m_axi_rd_araddr[5:0] == 6'd0);
  ar_no_4k_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rd_arvalid |-> {1'b0, m_axi_rd_araddr[11:6]} + {5'd0, m_axi_rd_arlen[1:0]} < 7'd64);
  rd_outstanding_max :
  assert property (@(posedge clk) disable iff (!rst_n) rd_count_q <= CNT_W'(RD_IDS));

  // R channel, driven by the subordinate
  r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rd_rvalid && !m_axi_rd_rready |=> m_axi_rd_rvalid && $stable(
      m_axi_rd_rid
  ) && $stable(
      m_axi_rd_rresp
  ) && $stable(
      m_axi_rd_rlast
  ));

  // AW channel
  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wr_awvalid && !m_axi_wr_awready |=> m_axi_wr_awvalid && $stable(
      m_axi_wr_awid
  ) && $stable(
      m_axi_wr_awaddr
  ) && $stable(
      m_axi_wr_awlen
  ) && $stable(
      m_axi_wr_awsize
  ) && $stable(
      m_axi_wr_awburst
  ) && $stable(
      m_axi_wr_awcache
  ) && $stable(
      m_axi_wr_awprot
  ));
  aw_format :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wr_awvalid |-> m_axi_wr_awsize == AXSIZE_64B && m_axi_wr_awburst == AXBURST_INCR &&
      m_axi_wr_awcache == AXCACHE_NORMAL && m_axi_wr_awprot == AXPROT_DATA && m_axi_wr_awlen <= 8'd3 &&
      m_axi_wr_awaddr[5:0] == 6'd0 && m_axi_wr_awid < 7'(WR_IDS));
  aw_no_4k_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wr_awvalid |-> {1'b0, m_axi_wr_awaddr[11:6]} + {5'd0, m_axi_wr_awlen[1:0]} < 7'd64);
  wr_outstanding_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wr_awvalid |-> wr_issued_q[m_axi_wr_awid] < CNT_W'(WR_OUTSTANDING));

  // W channel
  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wr_wvalid && !m_axi_wr_wready |=> m_axi_wr_wvalid && $stable(
      m_axi_wr_wdata
  ) && $stable(
      m_axi_wr_wstrb
  ) && $stable(
      m_axi_wr_wlast
  ));
  w_last_on_length :
  assert property (@(posedge clk) disable iff (!rst_n) !w_error);
  aw_length_matches_w :
  assert property (@(posedge clk) disable iff (!rst_n) !aw_error);

  // B channel, driven by the subordinate
  b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wr_bvalid && !m_axi_wr_bready |=> m_axi_wr_bvalid && $stable(
      m_axi_wr_bid
  ) && $stable(
      m_axi_wr_bresp
  ));
  b_for_complete_burst :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wr_bvalid |-> b_expected);

endmodule

bind ibs_top ibs_axi_chk u_ibs_axi_chk (.*);
