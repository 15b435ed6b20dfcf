// R beat routing and per-burst sums

module ibs_read_beats
  import ibs_pkg::*;
  import ibs_read_pkg::*;
#(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned ID_COUNT = 128,
    localparam int unsigned TAGS = 2 * ID_COUNT,
    localparam int unsigned SLOT_W = $clog2(ID_COUNT),
    localparam int unsigned TAG_SEL_W = $clog2(TAGS)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic     [           1:0] esz,
    input  logic     [  AXI_ID_W-1:0] rid,
    input  logic     [AXI_DATA_W-1:0] rdata,
    input  logic     [           1:0] rresp,
    input  logic                      rlast,
    input  logic                      rvalid,
    output logic                      rready,
    input  logic     [  ID_COUNT-1:0] r_open,
    input  logic     [  ID_COUNT-1:0] stale,
    input  logic     [  ID_COUNT-1:0] is_ctrl,
    input  logic                      map_we,
    input  logic     [  AXI_ID_W-1:0] map_id,
    input  logic     [ TAG_IDX_W-1:0] map_tag,
    input  logic                      info_we,
    input  logic     [ TAG_IDX_W-1:0] info_waddr,
    input  logic     [ INFO_CW_W-1:0] info_wdata,
    output logic                      accepted,
    output logic                      stray,
    output logic                      free_valid,
    output logic     [  AXI_ID_W-1:0] free_id,
    output logic                      end_valid,
    output logic     [ TAG_IDX_W-1:0] end_tag,
    output logic                      end_stale,
    output logic                      end_ctrl,
    output logic                      ctrl_valid,
    output logic     [CTRL_TAG_W-1:0] ctrl_tag,
    output logic     [           1:0] ctrl_beat,
    output logic     [AXI_DATA_W-1:0] ctrl_data,
    output logic                      ctrl_last,
    output outcome_e                  ctrl_outcome,
    output logic                      beat_valid,
    input  logic                      beat_ready,
    output logic     [    LEVELS-1:0] beat_run,
    output logic                      beat_half,
    output logic     [           1:0] beat_num,
    output logic     [AXI_DATA_W-1:0] beat_data,
    output logic                      beat_seed,
    output logic     [           1:0] beat_seed_slot,
    output logic                      beat_seed_only,
    output logic                      done_valid,
    output logic     [ TAG_IDX_W-1:0] done_tag,
    output outcome_e                  done_outcome,
    output logic     [ MAX_RUN_W-1:0] done_run,
    output logic     [ RUN_LEN_W-1:0] done_offset,
    input  logic                      sum_re,
    input  logic     [ TAG_IDX_W-1:0] sum_raddr,
    output partial_t                  sum_rdata,
    output logic                      info_corr,
    output logic                      info_uncorr,
    output logic                      sum_bad,
    output logic     [ MAX_RUN_W-1:0] bad_run,
    output logic                      idle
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
    logic last;
    outcome_e outcome;
    logic [RUN_LEN_W-1:0] offset;
    logic [AXI_DATA_W-1:0] data;
  } beat_entry_t;

  typedef struct packed {
    logic [TAG_IDX_W-1:0] tag;
    logic [1:0] beat;
    logic last;
    outcome_e outcome;
    logic [MAX_RUN_W-1:0] run;
    logic [RUN_LEN_W-1:0] offset;
  } beat_meta_t;

  // Burst tag of every ARID
  logic [TAG_IDX_W-1:0] tag_of[ID_COUNT];

  // Per-ID R state
  logic [1:0] beat_count[ID_COUNT];
  logic [ID_COUNT-1:0] slverr_seen;
  logic [ID_COUNT-1:0] decerr_seen;

  logic rready_q;
  logic take;

  logic r0_valid;
  logic [AXI_DATA_W-1:0] r0_data;
  logic [1:0] r0_resp;
  logic r0_last;
  logic [TAG_IDX_W-1:0] r0_tag;
  logic r0_open;
  logic r0_stale;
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
  logic r2_corr;
  logic r2_uncorr;
  logic [3:0] r2_mask;

  beat_entry_t push_entry;
  beat_entry_t head;
  logic fifo_push;
  logic fifo_pop;
  logic fifo_empty;
  logic [$clog2(BEAT_DEPTH+1)-1:0] fifo_count;

  logic c1_valid;
  beat_meta_t c1_meta;
  logic [3:0] c1_mask;
  logic [AXI_DATA_W-1:0] c1_data;
  logic [CRC_W-1:0] crc16[4];
  logic [CRC_W-1:0] part32[4];
  logic [CRC_W-1:0] part64[4];
  logic [CRC_W-1:0] zero32;
  logic [CRC_W-1:0] zero64;
  logic [CRC_W-1:0] lane_part[4];

  logic cp_valid;
  beat_meta_t cp_meta;
  logic [3:0] cp_mask;
  logic [CRC_W-1:0] cp_part[4];
  logic [CRC_W-1:0] lane_crc[4];

  logic c2_valid;
  beat_meta_t c2_meta;
  logic [2:0] c2_count;
  logic [CRC_W-1:0] c2_lane[4];

  logic c3_valid;
  beat_meta_t c3_meta;
  logic [2:0] c3_count;
  logic [CRC_W-1:0] c3_low;
  logic [CRC_W-1:0] c3_high;

  logic c4_valid;
  beat_meta_t c4_meta;
  logic [2:0] c4_count;
  logic [CRC_W-1:0] c4_sum;
  partial_t sum_a_rdata;
  logic [2:0] prev_count;
  logic [CRC_W-1:0] prev_sum;
  logic prev_from_ram;
  logic c5_valid;
  logic [TAG_IDX_W-1:0] c5_tag;
  logic c5_last;
  outcome_e c5_outcome;
  logic [MAX_RUN_W-1:0] c5_run;
  logic [RUN_LEN_W-1:0] c5_offset;
  logic [2:0] c5_count;
  logic [CRC_W-1:0] c5_sum;
  partial_t c5_total;
  logic c5_ram_bad;

  logic fwd_valid;
  logic [TAG_IDX_W-1:0] fwd_tag;
  logic [2:0] fwd_count;
  logic [CRC_W-1:0] fwd_sum;

  // Accept R beats while the beat FIFO can take every beat in flight
  assign take = rvalid && rready_q;
  assign rready = rready_q;
  assign accepted = r0_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rready_q <= 1'b1;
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
      r0_stale <= port_open && stale[port_slot];
      r0_ctrl <= is_ctrl[port_slot];
      r0_tag <= tag_of[port_slot];
      r0_beat <= beat_count[port_slot];
      r0_slverr <= slverr_seen[port_slot];
      r0_decerr <= decerr_seen[port_slot];
    end
  end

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
  assign end_valid = r0_valid && r0_open && r0_last;
  assign end_tag = r0_tag;
  assign end_stale = r0_stale;
  assign end_ctrl = r0_ctrl;

  // Note the tag when its AR is loaded
  always_ff @(posedge clk) begin
    if (map_we) begin
      tag_of[SLOT_W'(map_id)] <= map_tag;
    end
  end

  // Count beats and note errors per ID
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < ID_COUNT; i++) begin
        beat_count[i] <= '0;
      end
      slverr_seen <= '0;
      decerr_seen <= '0;
    end else if (take && port_open) begin
      if (rlast) begin
        beat_count[port_slot]  <= '0;
        slverr_seen[port_slot] <= 1'b0;
        decerr_seen[port_slot] <= 1'b0;
      end else begin
        beat_count[port_slot] <= beat_count[port_slot] + 1'b1;
        if (rresp == RESP_SLVERR) begin
          slverr_seen[port_slot] <= 1'b1;
        end
        if (rresp == RESP_DECERR) begin
          decerr_seen[port_slot] <= 1'b1;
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
      r1_valid <= r0_valid && r0_open && !r0_stale;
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

  // CRC every lane of the beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c1_valid <= 1'b0;
      cp_valid <= 1'b0;
      c2_valid <= 1'b0;
      c3_valid <= 1'b0;
      c4_valid <= 1'b0;
    end else begin
      c1_valid <= fifo_pop;
      cp_valid <= c1_valid;
      c2_valid <= cp_valid;
      c3_valid <= c2_valid;
      c4_valid <= c3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_pop) begin
      c1_meta.tag <= head.tag;
      c1_meta.beat <= head.beat;
      c1_meta.last <= head.last;
      c1_meta.outcome <= head.outcome;
      c1_meta.run <= head.run;
      c1_meta.offset <= head.offset;
      c1_mask <= head.mask;
      c1_data <= head.data;
    end
  end

  for (genvar j = 0; j < 4; j++) begin : g_crc
    ibs_crc64 #(
        .BYTES(16)
    ) u_crc16 (
        .data(c1_data[128*j+:128]),
        .crc (crc16[j])
    );

    ibs_crc64 #(
        .BYTES(32)
    ) u_part32 (
        .data(c1_data[256*(j/2)+:256] & (256'({128{1'b1}}) << (128 * (j % 2)))),
        .crc (part32[j])
    );

    ibs_crc64 #(
        .BYTES(64)
    ) u_part64 (
        .data(c1_data & (512'({128{1'b1}}) << (128 * j))),
        .crc (part64[j])
    );
  end

  ibs_crc64 #(
      .BYTES(32)
  ) u_zero32 (
      .data('0),
      .crc (zero32)
  );

  ibs_crc64 #(
      .BYTES(64)
  ) u_zero64 (
      .data('0),
      .crc (zero64)
  );

  // Split the 32- and 64-byte CRCs into one XOR tree per 16-byte lane. A CRC
  // is affine, so the lane results are XORed together with the CRC of zeros in
  // the next stage. This keeps every stage to one 128-bit tree.
  always_comb begin
    for (int j = 0; j < 4; j++) begin
      case (esz)
        ESZ_16:  lane_part[j] = crc16[j];
        ESZ_32:  lane_part[j] = part32[j];
        default: lane_part[j] = part64[j];
      endcase
    end
  end

  always_ff @(posedge clk) begin
    cp_meta <= c1_meta;
    cp_mask <= c1_mask;
    for (int j = 0; j < 4; j++) begin
      cp_part[j] <= lane_part[j];
    end
  end

  // Combine the lane parts and drop the uncounted lanes
  always_comb begin
    for (int j = 0; j < 4; j++) begin
      case (esz)
        ESZ_16: lane_crc[j] = cp_part[j];
        ESZ_32: lane_crc[j] = j < 2 ? cp_part[2*(j%2)] ^ cp_part[2*(j%2)+1] ^ zero32 : '0;
        default:
        lane_crc[j] = j == 0 ? cp_part[0] ^ cp_part[1] ^ cp_part[2] ^ cp_part[3] ^ zero64 : '0;
      endcase
      if (!cp_mask[j]) begin
        lane_crc[j] = '0;
      end
    end
  end

  // Add the lanes in two steps
  always_ff @(posedge clk) begin
    c2_meta  <= cp_meta;
    c2_count <= 3'(cp_mask[0]) + 3'(cp_mask[1]) + 3'(cp_mask[2]) + 3'(cp_mask[3]);
    for (int j = 0; j < 4; j++) begin
      c2_lane[j] <= lane_crc[j];
    end
  end

  always_ff @(posedge clk) begin
    c3_meta  <= c2_meta;
    c3_count <= c2_count;
    c3_low   <= c2_lane[0] + c2_lane[1];
    c3_high  <= c2_lane[2] + c2_lane[3];
  end

  always_ff @(posedge clk) begin
    c4_meta  <= c3_meta;
    c4_count <= c3_count;
    c4_sum   <= c3_low + c3_high;
  end

  // Accumulate per tag, restarting at beat 0 of every attempt
  ibs_ram_1r1w #(
      .WIDTH(PARTIAL_W),
      .DEPTH(TAGS)
  ) u_sum_a (
      .clk  (clk),
      .we   (c5_valid),
      .waddr(TAG_SEL_W'(c5_tag)),
      .wdata(c5_total),
      .re   (c3_valid),
      .raddr(TAG_SEL_W'(c3_meta.tag)),
      .rdata(sum_a_rdata)
  );

  ibs_ram_1r1w #(
      .WIDTH(PARTIAL_W),
      .DEPTH(TAGS)
  ) u_sum_b (
      .clk  (clk),
      .we   (c5_valid),
      .waddr(TAG_SEL_W'(c5_tag)),
      .wdata(c5_total),
      .re   (sum_re),
      .raddr(TAG_SEL_W'(sum_raddr)),
      .rdata(sum_rdata)
  );

  // Forward the two newest totals, which the RAM read missed
  always_comb begin
    prev_from_ram = 1'b0;
    prev_count = '0;
    prev_sum = '0;
    if (c4_meta.beat == 2'd0) begin
      prev_count = '0;
    end else if (c5_valid && c5_tag == c4_meta.tag) begin
      prev_count = c5_count;
      prev_sum   = c5_sum;
    end else if (fwd_valid && fwd_tag == c4_meta.tag) begin
      prev_count = fwd_count;
      prev_sum   = fwd_sum;
    end else begin
      prev_count = sum_a_rdata.count;
      prev_sum = sum_a_rdata.sum;
      prev_from_ram = 1'b1;
    end
  end

  // Add the beat, then form the parity a cycle later to keep the add alone in its stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c5_valid  <= 1'b0;
      fwd_valid <= 1'b0;
    end else begin
      c5_valid  <= c4_valid;
      fwd_valid <= c5_valid;
    end
  end

  always_ff @(posedge clk) begin
    c5_tag <= c4_meta.tag;
    c5_last <= c4_meta.last;
    c5_outcome <= c4_meta.outcome;
    c5_run <= c4_meta.run;
    c5_offset <= c4_meta.offset;
    c5_count <= prev_count + c4_count;
    c5_sum <= prev_sum + c4_sum;
    c5_ram_bad <= c4_valid && prev_from_ram && ^sum_a_rdata;
    fwd_tag <= c5_tag;
    fwd_count <= c5_count;
    fwd_sum <= c5_sum;
  end

  assign c5_total = {^{c5_count, c5_sum}, c5_count, c5_sum};

  assign sum_bad = c5_valid && c5_ram_bad;
  assign bad_run = r2_valid && r2_uncorr ? r2_run : c5_run;

  assign done_valid = c5_valid && c5_last;
  assign done_tag = c5_tag;
  assign done_outcome = c5_outcome;
  assign done_run = c5_run;
  assign done_offset = c5_offset;

  assign idle = !r0_valid && !r1_valid && !r2_valid && fifo_empty && !c1_valid && !cp_valid &&
      !c2_valid &&
      !c3_valid && !c4_valid && !c5_valid;

endmodule
