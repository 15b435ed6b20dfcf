// Staging buffer

module ibs_staging #(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned DEEP_LEVELS = ibs_pkg::DEEP_LEVELS_DEF
) (
    input  logic                 clk,
    input  logic                 rst_n,
           ibs_job_if.stg        job,
           ibs_beat_if.stg       beat,
           ibs_chunk_if.stg      chunk,
           ibs_refill_if.stg     refill,
           ibs_pick_if.stg       pick,
           ibs_alloc_if.stg      alloc,
           ibs_keyslot_if.stg    keys,
           ibs_rf_if.stg         rf,
           ibs_payload_rd_if.stg pay,
           ibs_seed_if.stg       seed,
    input  logic                 tree_end,
           ibs_err_if.src        err,
    output ibs_pkg::evt_t        evt
);
  import ibs_pkg::*;

  localparam int unsigned KEY_W = 132;
  // Keys of a beat taken in cycle t leave the normalizer in t + KEYNORM_LAT, are written one cycle
  // later by the bank registers and are readable one cycle after that. The last cycle of the delay
  // is the registered avail output.
  localparam int unsigned AVAIL_DELAY = KEYNORM_LAT + 1;

  // Entries between a leaf pop and their line's return: the tree FIFOs, four per cell pipeline
  // and the output assembler's 32 credits with the payload read behind them
  function automatic int unsigned entries_out(int unsigned levels, int unsigned deep);
    int unsigned total;
    total = 4 * levels + 64;
    for (int unsigned k = 1; k < levels; k++) begin
      total += (2 ** k) * (k <= deep ? 8 : 2);
    end
    return total;
  endfunction

  // Smallest power of two that holds E and four lines per run
  function automatic int unsigned pool_lines(int unsigned levels, int unsigned e_lines);
    int unsigned lines;
    lines = 64;
    while (lines < e_lines + 4 * (2 ** levels)) begin
      lines *= 2;
    end
    return lines;
  endfunction

  // A pick leaves the forecast tree three cycles after the enabled cycle that let it go
  localparam int unsigned PICK_LAT = 3;
  localparam int unsigned E_LINES = entries_out(LEVELS, DEEP_LEVELS);
  localparam int unsigned LINES = pool_lines(LEVELS, E_LINES);
  localparam int unsigned LINE_W = $clog2(LINES);
  localparam int unsigned COUNT_W = LINE_W + 2;

  if (LEVELS < 3) begin : g_levels_check
    $error("ibs_staging needs LEVELS of at least 3");
  end

  if (LINES > 2 ** PTAG_LINE_W || E_LINES + 4 * (2 ** LEVELS) > LINES) begin : g_pool_check
    $error("ibs_staging pool of %0d lines cannot hold E = %0d and four lines per run", LINES,
           E_LINES);
  end

  logic runform;
  assign runform = job.cfg.opcode == OP_RUNFORM;

  // Write payload lines
  logic pay_wr_ready;
  logic pay_wr_idle;
  logic [3:0] pay_quarter_corr;
  logic [3:0] pay_quarter_uncorr;

  // Hold RREADY low during reset, and hold a seed beat until the checker can take its key
  assign beat.ready = rst_n && (pay_wr_ready || !beat.line_valid) && (!beat.seed || seed.ready);

  ibs_staging_pay #(
      .LINES(LINES)
  ) u_pay (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid  (beat.valid && beat.line_valid),
      .wr_ready  (pay_wr_ready),
      .wr_line   (LINE_W'(beat.line)),
      .wr_data   (beat.data),
      .rd_valid  (pay.req_valid),
      .rd_line   (LINE_W'(pay.req_line)),
      .rsp_valid (pay.rsp_valid),
      .rsp_data  (pay.rsp_data),
      .rsp_corr  (pay_quarter_corr),
      .rsp_uncorr(pay_quarter_uncorr),
      .wr_idle   (pay_wr_idle)
  );

  // Normalize keys
  logic beat_fire;
  logic norm_valid;
  logic [3:0][KEY_W-1:0] norm_key;
  logic [KEYNORM_LAT-1:0][LEVELS-1:0] meta_run;
  logic [KEYNORM_LAT-1:0] meta_half;
  logic [KEYNORM_LAT-1:0][1:0] meta_beat;
  logic [KEYNORM_LAT-1:0] meta_seed;
  logic [KEYNORM_LAT-1:0][1:0] meta_seed_lane;
  logic [KEYNORM_LAT-1:0] meta_seed_only;
  logic [KEYNORM_LAT-1:0][PTAG_LINE_W-1:0] meta_line;
  logic [KEYNORM_LAT-1:0][1:0] meta_last_lane;
  logic [KEYNORM_LAT-1:0] meta_line_valid;
  logic [1:0] seed_lane;

  assign beat_fire = beat.valid && beat.ready;

  ibs_key_norm #(
      .LANES(4),
      .KEY_W(KEY_W)
  ) u_norm (
      .clk      (clk),
      .rst_n    (rst_n),
      .cols     (job.cfg.cols),
      .num_cols (job.cfg.num_cols),
      .esz      (job.cfg.esz),
      .in_valid (beat_fire),
      .in_data  (beat.data),
      .out_valid(norm_valid),
      .out_key  (norm_key)
  );

  always_ff @(posedge clk) begin
    meta_run <= {meta_run[KEYNORM_LAT-2:0], beat.run};
    meta_half <= {meta_half[KEYNORM_LAT-2:0], beat.half};
    meta_beat <= {meta_beat[KEYNORM_LAT-2:0], beat.beat};
    meta_seed_lane <= {meta_seed_lane[KEYNORM_LAT-2:0], seed_lane};
    meta_line <= {meta_line[KEYNORM_LAT-2:0], beat.line};
    meta_last_lane <= {meta_last_lane[KEYNORM_LAT-2:0], beat.last_lane};
    meta_line_valid <= {meta_line_valid[KEYNORM_LAT-2:0], beat.line_valid};
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job.flush) begin
      meta_seed <= '0;
      meta_seed_only <= '0;
    end else begin
      meta_seed <= {meta_seed[KEYNORM_LAT-2:0], beat_fire && beat.seed};
      meta_seed_only <= {meta_seed_only[KEYNORM_LAT-2:0], beat_fire && beat.seed_only};
    end
  end

  // Send the seed entry's key to the input-order check
  always_comb begin
    case (job.cfg.esz)
      ESZ_16:  seed_lane = beat.seed_slot;
      ESZ_32:  seed_lane = {1'b0, beat.seed_slot[0]};
      default: seed_lane = 2'd0;
    endcase
  end

  assign seed.valid = norm_valid && meta_seed[KEYNORM_LAT-1];
  assign seed.run   = meta_run[KEYNORM_LAT-1];
  assign seed.key   = norm_key[meta_seed_lane[KEYNORM_LAT-1]];

  // Tag each key with its line and lane. The beat's last entry of the run returns the line.
  logic [3:0][TAG_W-1:0] lane_tag;
  logic [3:0][TAG_W-1:0] rf_lane_tag;

  for (genvar l = 0; l < 4; l++) begin : g_tag
    ptag_t tag;

    always_comb begin
      tag = '0;
      tag.line = meta_line[KEYNORM_LAT-1];
      tag.pos = 2'(l);
      tag.last = meta_last_lane[KEYNORM_LAT-1] == 2'(l);
    end

    assign lane_tag[l] = tag;
    assign rf_lane_tag[l] = {1'b0, tag.line, tag.pos};
  end

  // Run formation sends the keys to the run former and takes its sorted keys back
  assign rf.key_valid = norm_valid && runform;
  assign rf.key_run = meta_run[KEYNORM_LAT-1];
  assign rf.key_beat = meta_beat[KEYNORM_LAT-1];
  assign rf.key = norm_key;
  assign rf.key_tag = rf_lane_tag;

  ibs_staging_keys #(
      .LEVELS(LEVELS),
      .KEY_W (KEY_W)
  ) u_keys (
      .clk      (clk),
      .rst_n    (rst_n),
      .esz      (runform ? ESZ_16 : job.cfg.esz),
      .wr_valid (runform ? rf.wr_valid : norm_valid && !meta_seed_only[KEYNORM_LAT-1]),
      .wr_run   (runform ? rf.wr_run : meta_run[KEYNORM_LAT-1]),
      .wr_half  (runform ? rf.wr_half : meta_half[KEYNORM_LAT-1]),
      .wr_beat  (runform ? 2'd0 : meta_beat[KEYNORM_LAT-1]),
      .wr_key   (runform ? rf.wr_key : norm_key),
      .wr_tag   (runform ? rf.wr_tag : lane_tag),
      .rd_next_chan(keys.rd_next_chan),
      .rd_en    (keys.rd_en),
      .rd_pos_a0(keys.rd_pos_a0),
      .rd_pos_a1(keys.rd_pos_a1),
      .rd_pos_b0(keys.rd_pos_b0),
      .rd_pos_b1(keys.rd_pos_b1),
      .rd_cw_a0 (keys.rd_cw_a0),
      .rd_cw_a1 (keys.rd_cw_a1),
      .rd_cw_b0 (keys.rd_cw_b0),
      .rd_cw_b1 (keys.rd_cw_b1)
  );

  // Delay chunk events until their keys are readable
  typedef struct packed {
    logic [LEVELS-1:0] run;
    logic half;
    logic [1:0] first;
    logic [2:0] count;
    logic last;
    logic [RUN_LEN_W-3:0] number;
  } avail_t;

  logic   [AVAIL_DELAY-1:0] avail_valid;
  avail_t [AVAIL_DELAY-1:0] avail_data;

  always_ff @(posedge clk) begin
    if (!rst_n || job.flush) begin
      avail_valid <= '0;
    end else begin
      avail_valid <= {avail_valid[AVAIL_DELAY-2:0], chunk.valid};
    end
  end

  always_ff @(posedge clk) begin
    avail_data <= {
      avail_data[AVAIL_DELAY-2:0],
      {chunk.run, chunk.half, chunk.first, chunk.count, chunk.last, chunk.number}
    };
  end

  assign rf.chunk_valid = avail_valid[AVAIL_DELAY-1] && runform;
  assign rf.chunk_run   = avail_data[AVAIL_DELAY-1].run;
  assign rf.chunk_count = avail_data[AVAIL_DELAY-1].count;

  // Announce the keys one cycle after the bank registers have written them
  always_ff @(posedge clk) begin
    if (!rst_n || job.flush) begin
      keys.avail_valid <= 1'b0;
    end else begin
      keys.avail_valid <= runform ? rf.avail_valid : avail_valid[AVAIL_DELAY-1];
    end
  end

  always_ff @(posedge clk) begin
    keys.avail_run <= runform ? rf.avail_run : avail_data[AVAIL_DELAY-1].run;
    keys.avail_first <= runform ? rf.avail_first :
        {avail_data[AVAIL_DELAY-1].half, avail_data[AVAIL_DELAY-1].first};
    keys.avail_count <= runform ? rf.avail_count : avail_data[AVAIL_DELAY-1].count;
    keys.avail_last <= runform ? rf.avail_last : avail_data[AVAIL_DELAY-1].last;
    keys.avail_eot <= runform && rf.avail_eot;
    keys.avail_chunk <= runform ? '0 : avail_data[AVAIL_DELAY-1].number;
  end

  // Track key halves
  logic sweeping;
  logic first_valid;
  logic [LEVELS-1:0] first_run;
  logic first_half;
  logic [2:0] first_count;
  logic first_last;
  logic free_valid;
  logic [LEVELS-1:0] free_run;
  logic free_half;
  logic free_last;
  logic [2:0] free_left;
  logic [2:0] free_credited;
  logic credit_valid;

  ibs_staging_half #(
      .LEVELS(LEVELS)
  ) u_half (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (job.flush),
      .sweeping   (sweeping),
      .chunk_valid(chunk.valid),
      .chunk_run  (chunk.run),
      .chunk_half (chunk.half),
      .chunk_count(chunk.count),
      .chunk_last (chunk.last),
      .pop_valid  (keys.pop_valid),
      .pop_run    (keys.pop_run),
      .esz        (job.cfg.esz),
      .pop_half   (keys.pop_pos[2]),
      .pop_odd    (keys.pop_pos[0]),
      .credit_valid(credit_valid),
      .first_valid(first_valid),
      .first_run  (first_run),
      .first_half (first_half),
      .first_count(first_count),
      .first_last (first_last),
      .free_valid (free_valid),
      .free_run   (free_run),
      .free_half  (free_half),
      .free_last  (free_last),
      .free_left  (free_left),
      .free_credited(free_credited)
  );

  // Admit chunk requests
  logic [COUNT_W-1:0] admit_count;
  logic admit_event;
  logic pool_at_limit;
  logic admit_overflow;
  logic admit_idle;
  logic pick_enable;
  logic pick_room;
  logic pick_dry;
  logic raise_push;
  logic [LEVELS-1:0] raise_push_run;
  logic raise_push_half;
  logic move_push;
  logic dry_push;
  logic fcst_busy;
  logic fcst_raise_valid;
  logic [LEVELS-1:0] fcst_raise_run;
  logic [KEY_W-1:0] fcst_raise_key;
  logic fcst_move_valid;
  logic fcst_dry_valid;
  logic fcst_err_valid;
  logic [7:0] fcst_err_code;
  logic [LEVELS-1:0] fcst_err_run;
  logic raise_overflow;
  logic raise_idle;

  ibs_staging_admit #(
      .LEVELS  (LEVELS),
      .LINES   (LINES),
      .E_LINES (E_LINES),
      .PICK_LAT(PICK_LAT)
  ) u_admit (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (job.start),
      .flush        (job.flush),
      .enable       (!runform),
      .esz          (job.cfg.esz),
      .num_runs     (job.cfg.num_runs),
      .free_valid   (free_valid),
      .free_run     (free_run),
      .free_half    (free_half),
      .free_last    (free_last),
      .free_left    (free_left),
      .free_credited(free_credited),
      .credit_valid (credit_valid),
      .first_valid  (first_valid),
      .first_run    (first_run),
      .first_half   (first_half),
      .first_count  (first_count),
      .first_last   (first_last),
      .refill       (refill),
      .pick_credit  (pick.credit),
      .pick_valid   (pick.valid),
      .pick_run     (pick.run),
      .pick_dry     (pick_dry),
      .pick_enable  (pick_enable),
      .pick_room    (pick_room),
      .raise_push   (raise_push),
      .raise_run    (raise_push_run),
      .raise_half   (raise_push_half),
      .move_push    (move_push),
      .dry_push     (dry_push),
      .admit_count  (admit_count),
      .admit_event  (admit_event),
      .at_limit     (pool_at_limit),
      .overflow     (admit_overflow),
      .idle         (admit_idle)
  );

  // Key requests by the last landed key of their run
  ibs_staging_raise #(
      .LEVELS(LEVELS),
      .KEY_W (KEY_W)
  ) u_raise (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (job.start),
      .flush         (job.flush),
      .key_valid     (norm_valid && !runform && !meta_seed_only[KEYNORM_LAT-1] &&
                      meta_line_valid[KEYNORM_LAT-1]),
      .key_run       (meta_run[KEYNORM_LAT-1]),
      .key_half      (meta_half[KEYNORM_LAT-1]),
      .key           (norm_key[meta_last_lane[KEYNORM_LAT-1]]),
      .push          (raise_push),
      .move_push     (move_push),
      .dry_push      (dry_push),
      .push_run      (raise_push_run),
      .push_half     (raise_push_half),
      .busy          (fcst_busy),
      .raise_valid   (fcst_raise_valid),
      .raise_run     (fcst_raise_run),
      .raise_key     (fcst_raise_key),
      .move_valid    (fcst_move_valid),
      .dry_valid     (fcst_dry_valid),
      .overflow      (raise_overflow),
      .idle          (raise_idle)
  );

  // Order waiting requests by forecast
  ibs_staging_forecast #(
      .LEVELS(LEVELS)
  ) u_forecast (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (job.flush || job.start),
      .busy          (fcst_busy),
      .raise_valid   (fcst_raise_valid),
      .raise_run     (fcst_raise_run),
      .raise_key     (fcst_raise_key),
      .move_valid    (fcst_move_valid),
      .move_run      (fcst_raise_run),
      .dry_valid     (fcst_dry_valid),
      .dry_run       (fcst_raise_run),
      .pick_credit   (pick_enable),
      .pick_room     (pick_room),
      .pick_valid    (pick.valid),
      .pick_run      (pick.run),
      .pick_dry      (pick_dry),
      .err_valid     (fcst_err_valid),
      .err_code      (fcst_err_code),
      .err_run       (fcst_err_run)
  );

  // Count entries between a leaf pop and their payload read, to know when a job has drained
  logic [COUNT_W-1:0] live;
  logic end_seen;
  logic stop_seen;
  logic pool_check;
  logic check_done;
  logic line_lost;
  logic [LINE_W:0] lines_found;
  logic free_corr;
  logic free_uncorr;
  logic pool_idle;

  always_ff @(posedge clk) begin
    if (!rst_n || job.start) begin
      live <= '0;
      end_seen <= 1'b0;
      stop_seen <= 1'b0;
      pool_check <= 1'b0;
    end else begin
      live <= live + COUNT_W'(keys.pop_valid) - COUNT_W'(pay.req_valid);
      if (tree_end) begin
        end_seen <= 1'b1;
      end
      if (job.stop || job.flush) begin
        stop_seen <= 1'b1;
      end
      pool_check <= end_seen && !stop_seen && live == '0 && !pay.req_valid;
    end
  end

  // Hand out and take back payload lines
  ibs_staging_pool #(
      .LINES(LINES)
  ) u_pool (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (job.start),
      .alloc     (alloc),
      .ret_valid (pay.req_valid && pay.req_free),
      .ret_line  (LINE_W'(pay.req_line)),
      .check     (pool_check),
      .check_done(check_done),
      .lost      (line_lost),
      .found     (lines_found),
      .ecc_corr  (free_corr),
      .ecc_uncorr(free_uncorr),
      .idle      (pool_idle)
  );

  // Name the entry of every payload response and report an uncorrectable one a cycle later.
  // Only the quarters of the entry read are judged, so a fault is reported by its own entry.
  logic [PAYLOAD_RD_LAT-1:0][LEVELS-1:0] rd_meta_run;
  logic [PAYLOAD_RD_LAT-1:0][RUN_LEN_W-1:0] rd_meta_offset;
  logic [PAYLOAD_RD_LAT-1:0][3:0] rd_meta_quarters;
  logic [3:0] req_quarters;
  logic pay_rsp_corr;
  logic pay_rsp_uncorr;
  logic lost_reported;

  always_comb begin
    case (job.cfg.esz)
      ESZ_16:  req_quarters = 4'b0001 << pay.req_pos;
      ESZ_32:  req_quarters = pay.req_pos[0] ? 4'b1100 : 4'b0011;
      default: req_quarters = 4'b1111;
    endcase
  end

  always_ff @(posedge clk) begin
    rd_meta_run <= {rd_meta_run[PAYLOAD_RD_LAT-2:0], pay.req_run};
    rd_meta_offset <= {rd_meta_offset[PAYLOAD_RD_LAT-2:0], pay.req_offset};
    rd_meta_quarters <= {rd_meta_quarters[PAYLOAD_RD_LAT-2:0], req_quarters};
  end

  assign pay_rsp_uncorr = |(pay_quarter_uncorr & rd_meta_quarters[PAYLOAD_RD_LAT-1]);
  assign pay_rsp_corr = |(pay_quarter_corr & rd_meta_quarters[PAYLOAD_RD_LAT-1]) &&
      !pay_rsp_uncorr;
  assign pay.rsp_err = pay_rsp_uncorr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.err <= '0;
      evt <= '0;
      lost_reported <= 1'b0;
    end else begin
      err.err <= '0;
      err.err.unit <= UNIT_STAGING;
      if (pay_rsp_uncorr) begin
        err.err.valid <= 1'b1;
        err.err.code <= ERR_PAY_ECC;
        err.err.run <= 32'(rd_meta_run[PAYLOAD_RD_LAT-1]);
        err.err.offset <= 32'(rd_meta_offset[PAYLOAD_RD_LAT-1]);
      end else if (free_uncorr) begin
        err.err.valid <= 1'b1;
        err.err.code <= ERR_FREE_ECC;
      end else if (fcst_err_valid) begin
        err.err.valid <= 1'b1;
        err.err.code <= fcst_err_code;
        err.err.run <= 32'(fcst_err_run);
      end else if (check_done && line_lost && !lost_reported) begin
        err.err.valid <= 1'b1;
        err.err.code <= ERR_LINE_LOST;
        err.err.offset <= 32'(lines_found);
      end
      if (job.start) begin
        lost_reported <= 1'b0;
      end else if (check_done && line_lost && !pay_rsp_uncorr && !free_uncorr && !fcst_err_valid) begin
        lost_reported <= 1'b1;
      end
      evt <= '0;
      evt.ecc_pay_corr <= pay_rsp_corr;
      evt.ecc_pay_uncorr <= pay_rsp_uncorr;
      evt.free_corr <= free_corr;
    end
  end

  // Idle once the sweep is done and nothing is in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job.stg_idle <= 1'b0;
    end else begin
      job.stg_idle <= !sweeping && !job.flush && pay_wr_idle && !beat.valid && pool_idle &&
          ~|avail_valid && !keys.avail_valid && !norm_valid && admit_idle && raise_idle &&
          !fcst_busy;
    end
  end

  // Start and stop need no further action in staging. The read channel of the current cycle is
  // left to the checker, because the banks take their own copies of the channel sent a cycle ahead.
  logic unused_job;
  assign unused_job = job.stop ^ keys.pop_pos[1] ^ admit_event ^ admit_overflow ^ pool_at_limit ^
      (^admit_count) ^ (^keys.rd_chan) ^ raise_overflow;

endmodule
