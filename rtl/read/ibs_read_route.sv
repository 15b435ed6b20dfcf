// R beat path ahead of the sums

module ibs_read_route
  import ibs_pkg::*;
  import ibs_read_pkg::*;
#(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned ID_COUNT = 128,
    localparam int unsigned TAGS = 2 * ID_COUNT,
    localparam int unsigned SLOT_W = $clog2(ID_COUNT),
    localparam int unsigned TAG_SEL_W = $clog2(TAGS)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic     [            1:0] esz,
    input  logic     [   AXI_ID_W-1:0] rid,
    input  logic     [ AXI_DATA_W-1:0] rdata,
    input  logic     [            1:0] rresp,
    input  logic                       rlast,
    input  logic                       rvalid,
    output logic                       rready,
    input  logic     [   ID_COUNT-1:0] r_open,
    input  logic     [   ID_COUNT-1:0] stale,
    input  logic     [   ID_COUNT-1:0] is_ctrl,
    input  logic                       map_we,
    input  logic     [   AXI_ID_W-1:0] map_id,
    input  logic     [  TAG_IDX_W-1:0] map_tag,
    input  logic                       info_we,
    input  logic     [  TAG_IDX_W-1:0] info_waddr,
    input  logic     [  INFO_CW_W-1:0] info_wdata,
    output logic                       accepted,
    output logic                       stray,
    output logic                       free_valid,
    output logic     [   AXI_ID_W-1:0] free_id,
    output logic                       end_valid,
    output logic     [  TAG_IDX_W-1:0] end_tag,
    output logic                       end_stale,
    output logic                       end_ctrl,
    output logic                       ctrl_valid,
    output logic     [ CTRL_TAG_W-1:0] ctrl_tag,
    output logic     [            1:0] ctrl_beat,
    output logic     [ AXI_DATA_W-1:0] ctrl_data,
    output logic                       ctrl_last,
    output outcome_e                   ctrl_outcome,
    output logic                       beat_valid,
    input  logic                       beat_ready,
    output logic     [     LEVELS-1:0] beat_run,
    output logic                       beat_half,
    output logic     [            1:0] beat_num,
    output logic     [ AXI_DATA_W-1:0] beat_data,
    output logic                       beat_seed,
    output logic     [            1:0] beat_seed_slot,
    output logic                       beat_seed_only,
    output logic                       beat_line_valid,
    output logic     [PTAG_LINE_W-1:0] beat_line,
    output logic     [            1:0] beat_last_lane,
    output logic                       pop,
    output logic     [  TAG_IDX_W-1:0] pop_tag,
    output logic     [            1:0] pop_beat,
    output logic                       pop_last,
    output outcome_e                   pop_outcome,
    output logic     [  MAX_RUN_W-1:0] pop_run,
    output logic     [  RUN_LEN_W-1:0] pop_offset,
    output logic     [            3:0] pop_mask,
    output logic     [ AXI_DATA_W-1:0] pop_data,
    output logic                       info_corr,
    output logic                       info_uncorr,
    input  logic     [  MAX_RUN_W-1:0] sum_run,
    input  logic                       sums_idle,
    output logic     [  MAX_RUN_W-1:0] bad_run,
    output logic                       idle
);

  localparam int unsigned BEAT_DEPTH = 6;

  typedef struct packed {
    logic to_stage;
    logic [TAG_IDX_W-1:0] tag;
    logic [MAX_RUN_W-1:0] run;
    logic half;
    logic [1:0] beat;
    logic [3:0] mask;
    logic seed;
    logic [1:0] seed_slot;
    logic seed_only;
    logic line_valid;
    logic [PTAG_LINE_W-1:0] line;
    logic [1:0] last_lane;
    logic last;
    outcome_e outcome;
    logic [RUN_LEN_W-1:0] offset;
    logic [AXI_DATA_W-1:0] data;
  } beat_entry_t;

  // Per-ID table, read by RID over two cycles
  typedef struct packed {
    logic [TAG_IDX_W-1:0] tag;
    logic [1:0] beat;
    logic slverr;
    logic decerr;
    logic stale;
    logic ctrl;
  } id_entry_t;

  // Burst tag of every ARID
  logic [ID_COUNT-1:0][TAG_IDX_W-1:0] tag_of;

  // Per-ID R state
  logic [ID_COUNT-1:0][1:0] beat_count;
  logic [ID_COUNT-1:0] slverr_seen;
  logic [ID_COUNT-1:0] decerr_seen;
  logic [ID_COUNT-1:0][$bits(id_entry_t)-1:0] id_entries;
  id_entry_t r0_entry;

  logic rready_q;
  logic take;

  logic r0_valid;
  logic [AXI_DATA_W-1:0] r0_data;
  logic [1:0] r0_resp;
  logic r0_last;
  logic [TAG_IDX_W-1:0] r0_tag;
  logic r0_open;
  logic r0_stale;
  logic r0_live;
  logic r0_ctrl;
  logic [1:0] r0_beat;
  logic r0_slverr;
  logic r0_decerr;
  outcome_e r0_outcome;

  logic [SLOT_W-1:0] port_slot;
  logic port_open;

  logic r1_valid;
  logic r1_ctrl;
  logic [TAG_IDX_W-1:0] r1_tag;
  logic [1:0] r1_beat;
  logic r1_last;
  outcome_e r1_outcome;
  logic [AXI_DATA_W-1:0] r1_data;
  logic [INFO_CW_W-1:0] info_rdata;
  // The beat path needs only the routing and slot fields of the entry.
  /* verilator lint_off UNUSEDSIGNAL */
  burst_info_t info_dec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic info_dec_corr;
  logic info_dec_uncorr;

  logic r2_valid;
  logic r2_ctrl;
  logic [TAG_IDX_W-1:0] r2_tag;
  logic [1:0] r2_beat;
  logic r2_last;
  outcome_e r2_outcome;
  logic [AXI_DATA_W-1:0] r2_data;
  logic [MAX_RUN_W-1:0] r2_run;
  logic r2_half;
  logic [RUN_LEN_W-1:0] r2_offset;
  logic [2:0] r2_limit;
  logic [2:0] r2_count_from;
  logic r2_seed;
  logic [1:0] r2_seed_slot;
  logic r2_seed_only;
  logic r2_line_valid;
  logic [PTAG_LINE_W-1:0] r2_line;
  logic r2_corr;
  logic r2_uncorr;
  logic [3:0] r2_mask;
  logic [1:0] r2_last_lane;

  beat_entry_t push_entry;
  beat_entry_t head;
  logic fifo_push;
  logic fifo_pop;
  logic fifo_empty;
  logic [$clog2(BEAT_DEPTH+1)-1:0] fifo_count;


  // Accept R beats while the beat FIFO can take every beat in flight
  assign take = rvalid && rready_q;
  assign rready = rready_q;
  assign accepted = r0_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rready_q <= 1'b0;
      r0_valid <= 1'b0;
    end else begin
      rready_q <= 32'(fifo_count) + 32'(r0_valid) + 32'(r1_valid) + 32'(r2_valid) + 32'(take) <
          BEAT_DEPTH;
      r0_valid <= take;
    end
  end

  // Return the ARID to the pool at the RLAST handshake. The beat carries its
  // burst's context from here on, because the ID can be on AR again next cycle.
  // This is the only path from the R inputs that does not start at a flop.
  assign port_slot = SLOT_W'(rid);
  assign port_open = 32'(rid) < ID_COUNT && r_open[port_slot];
  assign free_valid = take && rlast && port_open;
  assign free_id = rid;

  always_ff @(posedge clk) begin
    if (take) begin
      r0_data <= rdata;
      r0_resp <= rresp;
      r0_last <= rlast;
      r0_open <= port_open;
    end
  end

  // Read the ID's entry in two halves of 64 and pick the half at r0. Every
  // write lands in the cycle of its beat or AR load, so the read needs no
  // forwarding.
  always_comb begin
    for (int i = 0; i < ID_COUNT; i++) begin
      id_entries[i] = {
        tag_of[i], beat_count[i], slverr_seen[i], decerr_seen[i], stale[i], is_ctrl[i]
      };
    end
  end

  ibs_read_split #(
      .WIDTH($bits(id_entry_t)),
      .COUNT(ID_COUNT)
  ) u_id_read (
      .clk    (clk),
      .entries(id_entries),
      .index  (port_slot),
      .value  (r0_entry)
  );

  assign r0_stale = r0_open && r0_entry.stale;
  assign r0_ctrl = r0_entry.ctrl;
  assign r0_tag = r0_entry.tag;
  assign r0_beat = r0_entry.beat;
  assign r0_slverr = r0_entry.slverr;
  assign r0_decerr = r0_entry.decerr;

  // Classify the beat
  always_comb begin
    r0_outcome = OUT_OKAY;
    if (r0_decerr || r0_resp == RESP_DECERR) begin
      r0_outcome = OUT_DECERR;
    end else if (r0_slverr || r0_resp == RESP_SLVERR) begin
      r0_outcome = OUT_SLVERR;
    end
  end

  assign stray = r0_valid && (!r0_open || r0_stale);
  assign r0_live = r0_valid && r0_open && !r0_stale;
  assign end_valid = r0_valid && r0_open && r0_last;
  assign end_tag = r0_tag;
  assign end_stale = r0_stale;
  assign end_ctrl = r0_ctrl;

  // Note the tag when its AR is loaded
  always_ff @(posedge clk) begin
    for (int i = 0; i < ID_COUNT; i++) begin
      if (map_we && SLOT_W'(map_id) == SLOT_W'(i)) begin
        tag_of[i] <= map_tag;
      end
    end
  end

  // Count beats and note errors per ID
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_count  <= '0;
      slverr_seen <= '0;
      decerr_seen <= '0;
    end else begin
      for (int i = 0; i < ID_COUNT; i++) begin
        if (take && port_open && port_slot == SLOT_W'(i)) begin
          if (rlast) begin
            beat_count[i]  <= '0;
            slverr_seen[i] <= 1'b0;
            decerr_seen[i] <= 1'b0;
          end else begin
            beat_count[i] <= beat_count[i] + 1'b1;
            if (rresp == RESP_SLVERR) begin
              slverr_seen[i] <= 1'b1;
            end
            if (rresp == RESP_DECERR) begin
              decerr_seen[i] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // Look up the burst
  ibs_ram_1r1w #(
      .WIDTH(INFO_CW_W),
      .DEPTH(TAGS)
  ) u_info_a (
      .clk  (clk),
      .we   (info_we),
      .waddr(TAG_SEL_W'(info_waddr)),
      .wdata(info_wdata),
      .re   (r0_valid),
      .raddr(TAG_SEL_W'(r0_tag)),
      .rdata(info_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
      r2_valid <= 1'b0;
    end else begin
      r1_valid <= r0_live;
      r2_valid <= r1_valid;
    end
  end

  always_ff @(posedge clk) begin
    r1_ctrl <= r0_ctrl;
    r1_tag <= r0_tag;
    r1_beat <= r0_beat;
    r1_last <= r0_last;
    r1_outcome <= r0_outcome;
    r1_data <= r0_data;
  end

  ibs_secded_dec #(
      .DATA_W(INFO_W)
  ) u_info_dec (
      .cw           (info_rdata),
      .data         (info_dec),
      .corrected    (info_dec_corr),
      .uncorrectable(info_dec_uncorr)
  );

  always_ff @(posedge clk) begin
    r2_ctrl <= r1_ctrl;
    r2_tag <= r1_tag;
    r2_beat <= r1_beat;
    r2_last <= r1_last;
    r2_outcome <= r1_outcome;
    r2_data <= r1_data;
    r2_run <= info_dec.run;
    r2_half <= info_dec.half;
    r2_offset <= info_dec.offset;
    r2_limit <= info_dec.limit;
    r2_count_from <= info_dec.count_from;
    r2_seed <= info_dec.seed;
    r2_seed_slot <= info_dec.seed_slot;
    r2_seed_only <= info_dec.seed_only;
    r2_line_valid <= info_dec.line_valid[r1_beat];
    r2_line <= info_dec.pool_line[r1_beat];
    r2_corr <= info_dec_corr;
    r2_uncorr <= info_dec_uncorr;
  end

  // Mark the lanes that count toward the input totals
  always_comb begin
    logic [2:0] per_beat;
    logic [2:0] slot;
    per_beat = entries_per_beat(esz);
    for (int j = 0; j < 4; j++) begin
      slot = 3'(r2_beat * per_beat) + 3'(j);
      r2_mask[j] = 3'(j) < per_beat && slot >= r2_count_from && slot < r2_limit;
    end
  end

  // Lane of the beat's last entry within the run, whose key returns the line
  always_comb begin
    logic [2:0] per_beat;
    logic [2:0] slot;
    per_beat = entries_per_beat(esz);
    r2_last_lane = '0;
    for (int j = 0; j < 4; j++) begin
      slot = 3'(r2_beat * per_beat) + 3'(j);
      if (3'(j) < per_beat && slot < r2_limit) begin
        r2_last_lane = 2'(j);
      end
    end
  end

  // Control beats leave here
  assign ctrl_valid = r2_valid && r2_ctrl;
  assign ctrl_tag = CTRL_TAG_W'(r2_tag);
  assign ctrl_beat = r2_beat;
  assign ctrl_data = r2_data;
  assign ctrl_last = r2_last;
  assign ctrl_outcome = r2_outcome;

  assign info_corr = r2_valid && !r2_ctrl && r2_corr;
  assign info_uncorr = r2_valid && !r2_ctrl && r2_uncorr;

  // Queue chunk beats for staging
  always_comb begin
    push_entry.to_stage = !r2_uncorr;
    push_entry.tag = r2_tag;
    push_entry.run = r2_run;
    push_entry.half = r2_half;
    push_entry.beat = r2_beat;
    push_entry.mask = r2_mask;
    push_entry.seed = r2_seed && (r2_seed_slot >> (2'd2 - esz)) == r2_beat;
    push_entry.seed_slot = r2_seed_slot;
    push_entry.seed_only = r2_seed_only;
    push_entry.line_valid = r2_line_valid;
    push_entry.line = r2_line;
    push_entry.last_lane = r2_last_lane;
    push_entry.last = r2_last;
    push_entry.outcome = r2_uncorr ? OUT_BROKEN : r2_outcome;
    push_entry.offset = r2_offset;
    push_entry.data = r2_data;
  end

  assign fifo_push = r2_valid && !r2_ctrl;
  assign fifo_pop  = !fifo_empty && (!head.to_stage || beat_ready);

  // Unused FIFO status outputs are left open.
  /* verilator lint_off PINCONNECTEMPTY */
  ibs_fifo #(
      .WIDTH($bits(beat_entry_t)),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (fifo_push),
      .wdata(push_entry),
      .pop  (fifo_pop),
      .rdata(head),
      .full (),
      .empty(fifo_empty),
      .count(fifo_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign beat_valid = !fifo_empty && head.to_stage;
  assign beat_run = LEVELS'(head.run);
  assign beat_half = head.half;
  assign beat_num = head.beat;
  assign beat_data = head.data;
  assign beat_seed = head.seed;
  assign beat_seed_slot = head.seed_slot;
  assign beat_seed_only = head.seed_only;
  assign beat_line_valid = head.line_valid;
  assign beat_line = head.line;
  assign beat_last_lane = head.last_lane;

  // Hand the popped entry to the sums
  assign pop = fifo_pop;
  assign pop_tag = head.tag;
  assign pop_beat = head.beat;
  assign pop_last = head.last;
  assign pop_outcome = head.outcome;
  assign pop_run = head.run;
  assign pop_offset = head.offset;
  assign pop_mask = head.mask;
  assign pop_data = head.data;

  assign bad_run = r2_valid && r2_uncorr ? r2_run : sum_run;

  // A stray or stale beat is dropped at r0 and changes no state, so it does not count as busy
  assign idle = !r0_live && !r1_valid && !r2_valid && fifo_empty && sums_idle;

endmodule
