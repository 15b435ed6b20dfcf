// Read attempt completion and reports

module ibs_read_finish
  import ibs_pkg::*;
  import ibs_read_pkg::*;
#(
    parameter  int unsigned LEVELS    = 12,
    parameter  int unsigned ID_COUNT  = RD_IDS,
    parameter  int unsigned AR_DEPTH  = 5,
    localparam int unsigned TAGS      = 2 * ID_COUNT,
    localparam int unsigned TAG_SEL_W = $clog2(TAGS),
    localparam int unsigned SWEEP_W   = TAG_SEL_W - 1,
    localparam int unsigned AR_CNT_W  = $clog2(AR_DEPTH + 1)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            job_start,
    input  logic                            job_stop,
    input  logic                            job_flush,
    input  logic [               CNT_W-1:0] seed_count,
    input  logic [               CRC_W-1:0] seed_sum,
    input  logic [                    31:0] job_timeout,
    output logic [               CNT_W-1:0] in_count,
    output logic [               CRC_W-1:0] in_sum,
           ibs_chunk_if.rd                  chunk,
           ibs_arrive_if.rd                 arrive,
           ibs_err_if.src                   err,
    output evt_t                            evt,
    input  logic                            info_we,
    input  logic            [TAG_IDX_W-1:0] info_waddr,
    input  logic            [INFO_CW_W-1:0] info_wdata,
    input  logic                            done_live,
    input  logic            [TAG_IDX_W-1:0] done_tag,
    input  outcome_e                        done_outcome,
    input  logic            [MAX_RUN_W-1:0] done_run,
    input  logic            [RUN_LEN_W-1:0] done_offset,
    input  logic            [          1:0] done_attempt,
    input  logic                            done_pred_pending,
    input  logic                            commit_succ_valid,
    input  logic            [TAG_IDX_W-1:0] commit_succ,
    input  logic                            commit_succ_parked,
    input  logic                            commit_parked,
    input  logic                            zero_valid,
    input  logic            [   LEVELS-1:0] zero_run,
    input  logic            [  CHUNK_W-1:0] zero_chunk,
    output logic            [ AR_CNT_W-1:0] zero_count,
    output logic                            sum_re,
    output logic            [TAG_IDX_W-1:0] sum_raddr,
    input  partial_t                        sum_rdata,
    input  logic                            retry_taken,
    input  logic                            retry_fired,
    input  logic                            ar_fire_chunk,
    input  logic            [TAG_SEL_W-1:0] ar_tag,
    output logic            [  SWEEP_W-1:0] sweep_row,
    input  logic            [          1:0] sweep_open,
    input  logic            [ AXI_ID_W-1:0] sweep_id          [2],
    input  logic            [MAX_RUN_W-1:0] sweep_run         [2],
    input  logic                            ctrl_fail,
    input  err_code_e                       ctrl_fail_code,
    input  logic                            ctrl_slverr,
    input  logic                            ctrl_decerr,
    input  logic                            ctrl_expired,
    input  logic                            issue_corr,
    input  logic                            issue_uncorr,
    input  logic            [   LEVELS-1:0] issue_run,
    input  logic                            info_corr,
    input  logic                            info_uncorr,
    input  logic                            sum_bad,
    input  logic            [MAX_RUN_W-1:0] bad_run,
    input  logic                            accepted,
    input  logic                            stray,
    output logic                            commit_push,
    output logic                            retry_push,
    output logic                            commit_go,
    output logic            [TAG_SEL_W-1:0] commit_tag,
    output logic            [TAG_IDX_W-1:0] commit_early,
    output logic                            retry_hold,
    output request_t                        retry_hold_req,
    output logic                            retry_empty,
    output logic            [TAG_IDX_W-1:0] retry_head,
    output logic                            expire_chunk,
    output logic                            time_bad,
    output logic            [ AXI_ID_W-1:0] hit_id,
    output logic                            idle
);

  logic job_failed;
  logic chain_valid;
  logic to_pending;
  logic [TAG_IDX_W-1:0] to_tag;
  logic hit_bank;
  logic look_timeout;
  logic look_corr;
  logic look_uncorr;
  logic [MAX_RUN_W-1:0] look_run;
  logic [RUN_LEN_W-1:0] look_offset;
  logic commit_idle;

  // Commit finished bursts in chunk order
  ibs_read_commit #(
      .LEVELS  (LEVELS),
      .TAGS    (TAGS),
      .AR_DEPTH(AR_DEPTH)
  ) u_commit (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (job_start),
      .stop              (job_stop),
      .flush             (job_flush),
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
      .chunk             (chunk),
      .arrive            (arrive),
      .idle              (commit_idle)
  );

  // Time the chunk bursts
  ibs_read_timer #(
      .ID_COUNT(ID_COUNT)
  ) u_timer (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (job_flush),
      .timeout      (job_timeout),
      .ar_fire_chunk(ar_fire_chunk),
      .ar_tag       (ar_tag),
      .sweep_row    (sweep_row),
      .sweep_open   (sweep_open),
      .sweep_id     (sweep_id),
      .hold         (chain_valid),
      .expire       (expire_chunk),
      .time_bad     (time_bad),
      .hit_bank     (hit_bank),
      .hit_id       (hit_id),
      .pending      (to_pending),
      .pending_tag  (to_tag)
  );

  // Faults and counter events
  ibs_read_report #(
      .LEVELS(LEVELS)
  ) u_report (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (job_start),
      .stop          (job_stop),
      .flush         (job_flush),
      .done_live     (done_live),
      .done_outcome  (done_outcome),
      .done_run      (done_run),
      .done_offset   (done_offset),
      .retry_push    (retry_push),
      .look_timeout  (look_timeout),
      .look_corr     (look_corr),
      .look_uncorr   (look_uncorr),
      .look_run      (look_run),
      .look_offset   (look_offset),
      .ctrl_fail     (ctrl_fail),
      .ctrl_fail_code(ctrl_fail_code),
      .ctrl_slverr   (ctrl_slverr),
      .ctrl_decerr   (ctrl_decerr),
      .ctrl_expired  (ctrl_expired),
      .issue_corr    (issue_corr),
      .issue_uncorr  (issue_uncorr),
      .issue_run     (issue_run),
      .info_corr     (info_corr),
      .info_uncorr   (info_uncorr),
      .sum_bad       (sum_bad),
      .bad_run       (bad_run),
      .time_bad      (time_bad),
      .time_bad_run  (sweep_run[hit_bank]),
      .expire_chunk  (expire_chunk),
      .accepted      (accepted),
      .stray         (stray),
      .retry_fired   (retry_fired),
      .err           (err.err),
      .job_failed    (job_failed),
      .evt           (evt)
  );

  assign idle = commit_idle && !to_pending;

endmodule
