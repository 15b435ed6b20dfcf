// Per-tag CRC sum accumulator

module ibs_read_sums_acc
  import ibs_pkg::*;
  import ibs_read_pkg::*;
#(
    parameter int unsigned TAGS = 256,
    localparam int unsigned TAG_SEL_W = $clog2(TAGS)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic     [          1:0]            esz,
    input  logic                                pop,
    input  logic     [TAG_IDX_W-1:0]            pop_tag,
    input  logic     [          1:0]            pop_beat,
    input  logic                                pop_last,
    input  outcome_e                            pop_outcome,
    input  logic     [MAX_RUN_W-1:0]            pop_run,
    input  logic     [RUN_LEN_W-1:0]            pop_offset,
    input  logic     [          3:0]            pop_mask,
    input  logic     [          3:0][CRC_W-1:0] cp_part,
    input  logic                                sum_re,
    input  logic     [TAG_IDX_W-1:0]            sum_raddr,
    output partial_t                            sum_rdata,
    output logic                                sum_bad,
    output logic     [MAX_RUN_W-1:0]            sum_run,
    output logic     [TAG_IDX_W-1:0]            done_early,
    output logic                                done_valid,
    output logic     [TAG_IDX_W-1:0]            done_tag,
    output outcome_e                            done_outcome,
    output logic     [MAX_RUN_W-1:0]            done_run,
    output logic     [RUN_LEN_W-1:0]            done_offset,
    output logic                                idle
);

  typedef struct packed {
    logic [TAG_IDX_W-1:0] tag;
    logic [1:0] beat;
    logic last;
    outcome_e outcome;
    logic [MAX_RUN_W-1:0] run;
    logic [RUN_LEN_W-1:0] offset;
  } beat_meta_t;

  logic c1_valid;
  beat_meta_t c1_meta;
  logic [3:0] c1_mask;
  logic [CRC_W-1:0] zero32;
  logic [CRC_W-1:0] zero64;

  logic cp_valid;
  beat_meta_t cp_meta;
  logic [3:0] cp_mask;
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

  // Carry the beat fields beside the lane CRCs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c1_valid <= 1'b0;
      cp_valid <= 1'b0;
      c2_valid <= 1'b0;
      c3_valid <= 1'b0;
      c4_valid <= 1'b0;
    end else begin
      c1_valid <= pop;
      cp_valid <= c1_valid;
      c2_valid <= cp_valid;
      c3_valid <= c2_valid;
      c4_valid <= c3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      c1_meta.tag <= pop_tag;
      c1_meta.beat <= pop_beat;
      c1_meta.last <= pop_last;
      c1_meta.outcome <= pop_outcome;
      c1_meta.run <= pop_run;
      c1_meta.offset <= pop_offset;
      c1_mask <= pop_mask;
    end
  end

  // CRC zero entries for the lane combine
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

  // Wait out the lane CRC stage
  always_ff @(posedge clk) begin
    cp_meta <= c1_meta;
    cp_mask <= c1_mask;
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
  assign sum_run = c5_run;

  assign done_early = c4_meta.tag;
  assign done_valid = c5_valid && c5_last;
  assign done_tag = c5_tag;
  assign done_outcome = c5_outcome;
  assign done_run = c5_run;
  assign done_offset = c5_offset;

  assign idle = !c1_valid && !cp_valid && !c2_valid && !c3_valid && !c4_valid && !c5_valid;

endmodule
