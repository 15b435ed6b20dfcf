// Per-burst entry CRC sums

module ibs_read_sums
  import ibs_pkg::*;
  import ibs_read_pkg::*;
#(
    parameter int unsigned TAGS = 256
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic     [           1:0] esz,
    input  logic                      pop,
    input  logic     [ TAG_IDX_W-1:0] pop_tag,
    input  logic     [           1:0] pop_beat,
    input  logic                      pop_last,
    input  outcome_e                  pop_outcome,
    input  logic     [ MAX_RUN_W-1:0] pop_run,
    input  logic     [ RUN_LEN_W-1:0] pop_offset,
    input  logic     [           3:0] pop_mask,
    input  logic     [AXI_DATA_W-1:0] pop_data,
    input  logic                      sum_re,
    input  logic     [ TAG_IDX_W-1:0] sum_raddr,
    output partial_t                  sum_rdata,
    output logic                      sum_bad,
    output logic     [ MAX_RUN_W-1:0] sum_run,
    output logic     [ TAG_IDX_W-1:0] done_early,
    output logic                      done_valid,
    output logic     [ TAG_IDX_W-1:0] done_tag,
    output outcome_e                  done_outcome,
    output logic     [ MAX_RUN_W-1:0] done_run,
    output logic     [ RUN_LEN_W-1:0] done_offset,
    output logic                      idle
);

  logic [3:0][CRC_W-1:0] lane_part;

  // CRC each lane of the beat
  for (genvar lane = 0; lane < 4; lane++) begin : g_lane
    ibs_read_sums_lane #(
        .LANE(lane)
    ) u_lane (
        .clk     (clk),
        .esz     (esz),
        .pop     (pop),
        .pop_data(pop_data[128*lane+:128]),
        .part    (lane_part[lane])
    );
  end

  // Add the lanes and accumulate per tag
  ibs_read_sums_acc #(
      .TAGS(TAGS)
  ) u_acc (
      .clk         (clk),
      .rst_n       (rst_n),
      .esz         (esz),
      .pop         (pop),
      .pop_tag     (pop_tag),
      .pop_beat    (pop_beat),
      .pop_last    (pop_last),
      .pop_outcome (pop_outcome),
      .pop_run     (pop_run),
      .pop_offset  (pop_offset),
      .pop_mask    (pop_mask),
      .cp_part     (lane_part),
      .sum_re      (sum_re),
      .sum_raddr   (sum_raddr),
      .sum_rdata   (sum_rdata),
      .sum_bad     (sum_bad),
      .sum_run     (sum_run),
      .done_early  (done_early),
      .done_valid  (done_valid),
      .done_tag    (done_tag),
      .done_outcome(done_outcome),
      .done_run    (done_run),
      .done_offset (done_offset),
      .idle        (idle)
  );

endmodule
