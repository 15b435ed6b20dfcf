// Burst commit with plain ports

module ibs_read_commit_wrap
  import ibs_pkg::*;
  import ibs_read_pkg::*;
#(
    parameter  int unsigned LEVELS    = 12,
    parameter  int unsigned TAGS      = 256,
    parameter  int unsigned AR_DEPTH  = 4,
    localparam int unsigned TAG_SEL_W = $clog2(TAGS),
    localparam int unsigned AR_CNT_W  = $clog2(AR_DEPTH + 1)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     start,
    input  logic                     stop,
    input  logic                     flush,
    input  logic     [    CNT_W-1:0] seed_count,
    input  logic     [    CRC_W-1:0] seed_sum,
    input  logic                     job_failed,
    input  logic                     info_we,
    input  logic     [TAG_IDX_W-1:0] info_waddr,
    input  logic     [INFO_CW_W-1:0] info_wdata,
    input  logic                     done_live,
    input  logic     [TAG_IDX_W-1:0] done_tag,
    input  outcome_e                 done_outcome,
    input  logic     [          1:0] done_attempt,
    input  logic                     done_pred_pending,
    input  logic                     commit_succ_valid,
    input  logic     [TAG_IDX_W-1:0] commit_succ,
    input  logic                     commit_succ_parked,
    input  logic                     commit_parked,
    input  logic                     zero_valid,
    input  logic     [   LEVELS-1:0] zero_run,
    input  logic     [  CHUNK_W-1:0] zero_chunk,
    output logic     [ AR_CNT_W-1:0] zero_count,
    output logic                     sum_re,
    output logic     [TAG_IDX_W-1:0] sum_raddr,
    input  partial_t                 sum_rdata,
    input  logic                     to_pending,
    input  logic     [TAG_IDX_W-1:0] to_tag,
    input  logic                     retry_taken,
    output logic                     commit_push,
    output logic                     retry_push,
    output logic                     commit_go,
    output logic     [TAG_SEL_W-1:0] commit_tag,
    output logic     [TAG_IDX_W-1:0] commit_early,
    output logic                     chain_valid,
    output logic                     retry_hold,
    output request_t                 retry_hold_req,
    output logic                     retry_empty,
    output logic     [TAG_IDX_W-1:0] retry_head,
    output logic                     look_timeout,
    output logic                     look_corr,
    output logic                     look_uncorr,
    output logic     [MAX_RUN_W-1:0] look_run,
    output logic     [RUN_LEN_W-1:0] look_offset,
    output logic     [    CNT_W-1:0] in_count,
    output logic     [    CRC_W-1:0] in_sum,
    output logic                     chunk_valid,
    output logic     [   LEVELS-1:0] chunk_run,
    output logic                     chunk_half,
    output logic     [          1:0] chunk_first,
    output logic     [          2:0] chunk_count,
    output logic                     chunk_last,
    output logic     [RUN_LEN_W-3:0] chunk_number,
    output logic                     arrive_valid,
    output logic     [   LEVELS-1:0] arrive_run,
    output logic     [RUN_LEN_W-1:0] arrive_count,
    output logic                     idle
);

  ibs_chunk_if #(.RUN_W(LEVELS)) chunk ();
  ibs_arrive_if #(.RUN_W(LEVELS)) arrive ();

  // Chunk visibility and arrived counts
  assign chunk_valid = chunk.valid;
  assign chunk_run = chunk.run;
  assign chunk_half = chunk.half;
  assign chunk_first = chunk.first;
  assign chunk_count = chunk.count;
  assign chunk_last = chunk.last;
  assign chunk_number = chunk.number;
  assign arrive_valid = arrive.valid;
  assign arrive_run = arrive.run;
  assign arrive_count = arrive.count;

  ibs_read_commit #(
      .LEVELS  (LEVELS),
      .TAGS    (TAGS),
      .AR_DEPTH(AR_DEPTH)
  ) u_commit (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (start),
      .stop              (stop),
      .flush             (flush),
      .seed_count        (seed_count),
      .seed_sum          (seed_sum),
      .job_failed        (job_failed),
      .info_we           (info_we),
      .info_waddr        (info_waddr),
      .info_wdata        (info_wdata),
      .done_live         (done_live),
      .done_tag          (done_tag),
      .done_outcome      (done_outcome),
      .done_attempt      (done_attempt),
      .done_pred_pending (done_pred_pending),
      .commit_succ_valid (commit_succ_valid),
      .commit_succ       (commit_succ),
      .commit_succ_parked(commit_succ_parked),
      .commit_parked     (commit_parked),
      .zero_valid        (zero_valid),
      .zero_run          (zero_run),
      .zero_chunk        (zero_chunk),
      .zero_count        (zero_count),
      .sum_re            (sum_re),
      .sum_raddr         (sum_raddr),
      .sum_rdata         (sum_rdata),
      .to_pending        (to_pending),
      .to_tag            (to_tag),
      .retry_taken       (retry_taken),
      .commit_push       (commit_push),
      .retry_push        (retry_push),
      .commit_go         (commit_go),
      .commit_tag        (commit_tag),
      .commit_early      (commit_early),
      .chain_valid       (chain_valid),
      .retry_hold        (retry_hold),
      .retry_hold_req    (retry_hold_req),
      .retry_empty       (retry_empty),
      .retry_head        (retry_head),
      .look_timeout      (look_timeout),
      .look_corr         (look_corr),
      .look_uncorr       (look_uncorr),
      .look_run          (look_run),
      .look_offset       (look_offset),
      .in_count          (in_count),
      .in_sum            (in_sum),
      .chunk             (chunk.rd),
      .arrive            (arrive.rd),
      .idle              (idle)
  );

endmodule
