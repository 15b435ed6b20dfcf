// R beat routing

module ibs_read_beats
  import ibs_pkg::*;
  import ibs_read_pkg::*;
#(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned ID_COUNT = 128,
    localparam int unsigned TAGS = 2 * ID_COUNT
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
    output logic     [  TAG_IDX_W-1:0] done_early,
    output logic                       done_valid,
    output logic     [  TAG_IDX_W-1:0] done_tag,
    output outcome_e                   done_outcome,
    output logic     [  MAX_RUN_W-1:0] done_run,
    output logic     [  RUN_LEN_W-1:0] done_offset,
    input  logic                       sum_re,
    input  logic     [  TAG_IDX_W-1:0] sum_raddr,
    output partial_t                   sum_rdata,
    output logic                       info_corr,
    output logic                       info_uncorr,
    output logic                       sum_bad,
    output logic     [  MAX_RUN_W-1:0] bad_run,
    output logic                       idle
);

  logic pop;
  logic [TAG_IDX_W-1:0] pop_tag;
  logic [1:0] pop_beat;
  logic pop_last;
  outcome_e pop_outcome;
  logic [MAX_RUN_W-1:0] pop_run;
  logic [RUN_LEN_W-1:0] pop_offset;
  logic [3:0] pop_mask;
  logic [AXI_DATA_W-1:0] pop_data;
  logic [MAX_RUN_W-1:0] sum_run;
  logic sums_idle;

  // Route beats to staging and the control reads
  ibs_read_route #(
      .LEVELS  (LEVELS),
      .ID_COUNT(ID_COUNT)
  ) u_route (
      .clk            (clk),
      .rst_n          (rst_n),
      .esz            (esz),
      .rid            (rid),
      .rdata          (rdata),
      .rresp          (rresp),
      .rlast          (rlast),
      .rvalid         (rvalid),
      .rready         (rready),
      .r_open         (r_open),
      .stale          (stale),
      .is_ctrl        (is_ctrl),
      .map_we         (map_we),
      .map_id         (map_id),
      .map_tag        (map_tag),
      .info_we        (info_we),
      .info_waddr     (info_waddr),
      .info_wdata     (info_wdata),
      .accepted       (accepted),
      .stray          (stray),
      .free_valid     (free_valid),
      .free_id        (free_id),
      .end_valid      (end_valid),
      .end_tag        (end_tag),
      .end_stale      (end_stale),
      .end_ctrl       (end_ctrl),
      .ctrl_valid     (ctrl_valid),
      .ctrl_tag       (ctrl_tag),
      .ctrl_beat      (ctrl_beat),
      .ctrl_data      (ctrl_data),
      .ctrl_last      (ctrl_last),
      .ctrl_outcome   (ctrl_outcome),
      .beat_valid     (beat_valid),
      .beat_ready     (beat_ready),
      .beat_run       (beat_run),
      .beat_half      (beat_half),
      .beat_num       (beat_num),
      .beat_data      (beat_data),
      .beat_seed      (beat_seed),
      .beat_seed_slot (beat_seed_slot),
      .beat_seed_only (beat_seed_only),
      .beat_line_valid(beat_line_valid),
      .beat_line      (beat_line),
      .beat_last_lane (beat_last_lane),
      .pop            (pop),
      .pop_tag        (pop_tag),
      .pop_beat       (pop_beat),
      .pop_last       (pop_last),
      .pop_outcome    (pop_outcome),
      .pop_run        (pop_run),
      .pop_offset     (pop_offset),
      .pop_mask       (pop_mask),
      .pop_data       (pop_data),
      .info_corr      (info_corr),
      .info_uncorr    (info_uncorr),
      .sum_run        (sum_run),
      .sums_idle      (sums_idle),
      .bad_run        (bad_run),
      .idle           (idle)
  );

  // Sum the counted entries of every burst
  ibs_read_sums #(
      .TAGS(TAGS)
  ) u_sums (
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
      .pop_data    (pop_data),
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
      .idle        (sums_idle)
  );

endmodule
