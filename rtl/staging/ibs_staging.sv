// Staging buffer

module ibs_staging #(
    parameter int unsigned LEVELS = 12
) (
    input  logic                 clk,
    input  logic                 rst_n,
           ibs_job_if.stg        job,
           ibs_beat_if.stg       beat,
           ibs_chunk_if.stg      chunk,
           ibs_refill_if.stg     refill,
           ibs_keyslot_if.stg    keys,
           ibs_rf_if.stg         rf,
           ibs_payload_rd_if.stg pay,
           ibs_seed_if.stg       seed,
           ibs_err_if.src        err,
    output ibs_pkg::evt_t        evt
);
  import ibs_pkg::*;

  localparam int unsigned KEY_W = 132;
  localparam int unsigned CHUNK_W = RUN_LEN_W - 2;
  localparam int unsigned REFILL_DEPTH = 32;
  // Keys of a beat taken in cycle t leave the normalizer in t + KEYNORM_LAT, are written one cycle
  // later by the bank registers and are readable one cycle after that. The last cycle of the delay
  // is the registered avail output.
  localparam int unsigned AVAIL_DELAY = KEYNORM_LAT + 1;

  if (LEVELS < 3) begin : g_levels_check
    $error("ibs_staging needs LEVELS of at least 3 for its bank select");
  end

  // Write and read payload
  logic pay_wr_ready;
  logic pay_wr_idle;
  logic [1:0] rd_word;
  logic [3:0] pay_quarter_corr;
  logic [3:0] pay_quarter_uncorr;
  logic [3:0] rsp_quarters;
  logic pay_rsp_corr;
  logic pay_rsp_uncorr;

  always_comb begin
    case (job.cfg.esz)
      ESZ_16:  rd_word = 2'd0;
      ESZ_32:  rd_word = {1'b0, pay.req_tag[1]};
      default: rd_word = pay.req_tag[1:0];
    endcase
  end

  // Hold RREADY low during reset, and hold a seed beat until the checker can take its key
  assign beat.ready = rst_n && pay_wr_ready && (!beat.seed || seed.ready);

  ibs_staging_pay #(
      .LEVELS(LEVELS)
  ) u_pay (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid  (beat.valid && !beat.seed_only),
      .wr_ready  (pay_wr_ready),
      .wr_run    (beat.run),
      .wr_half   (beat.half),
      .wr_word   (beat.beat),
      .wr_data   (beat.data),
      .rd_valid  (pay.req_valid),
      .rd_run    (pay.req_run),
      .rd_half   (pay.req_tag[2]),
      .rd_word   (rd_word),
      .rsp_valid (pay.rsp_valid),
      .rsp_data  (pay.rsp_data),
      .rsp_corr  (pay_quarter_corr),
      .rsp_uncorr(pay_quarter_uncorr),
      .wr_idle   (pay_wr_idle)
  );


  // Normalize and store keys
  logic beat_fire;
  logic norm_valid;
  logic [3:0][KEY_W-1:0] norm_key;
  logic [KEYNORM_LAT-1:0][LEVELS-1:0] meta_run;
  logic [KEYNORM_LAT-1:0] meta_half;
  logic [KEYNORM_LAT-1:0][1:0] meta_beat;
  logic [KEYNORM_LAT-1:0] meta_seed;
  logic [KEYNORM_LAT-1:0][1:0] meta_seed_lane;
  logic [KEYNORM_LAT-1:0] meta_seed_only;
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

  // Run formation sends the keys to the run former and takes its sorted keys back
  logic runform;

  assign runform = job.cfg.opcode == OP_RUNFORM;
  assign rf.key_valid = norm_valid && runform;
  assign rf.key_run = meta_run[KEYNORM_LAT-1];
  assign rf.key_half = meta_half[KEYNORM_LAT-1];
  assign rf.key_beat = meta_beat[KEYNORM_LAT-1];
  assign rf.key = norm_key;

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
      .rd_en    (keys.rd_en),
      .rd_chan  (keys.rd_chan),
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
    logic [CHUNK_W-1:0] number;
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
  assign rf.chunk_half  = avail_data[AVAIL_DELAY-1].half;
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

  // Track halves and release them
  logic sweeping;
  logic [CHUNK_W-1:0] rd_chunk;
  logic pay_rel_valid;
  logic [LEVELS-1:0] pay_rel_run;
  logic pay_rel_half;
  logic pay_rel_urgent;
  logic key_rel_valid;
  logic [LEVELS-1:0] key_rel_run;
  logic key_rel_half;
  logic key_rel_urgent;

  ibs_staging_half #(
      .LEVELS (LEVELS),
      .CHUNK_W(CHUNK_W)
  ) u_half (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (job.flush),
      .sweeping      (sweeping),
      .chunk_valid   (chunk.valid),
      .chunk_run     (chunk.run),
      .chunk_half    (chunk.half),
      .chunk_count   (chunk.count),
      .chunk_last    (chunk.last),
      .chunk_number  (chunk.number),
      .pop_valid     (keys.pop_valid),
      .pop_run       (keys.pop_run),
      .pop_half      (keys.pop_pos[2]),
      .rd_valid      (pay.req_valid),
      .rd_run        (pay.req_run),
      .rd_half       (pay.req_tag[2]),
      .rd_chunk      (rd_chunk),
      .pay_rel_valid (pay_rel_valid),
      .pay_rel_run   (pay_rel_run),
      .pay_rel_half  (pay_rel_half),
      .pay_rel_urgent(pay_rel_urgent),
      .key_rel_valid (key_rel_valid),
      .key_rel_run   (key_rel_run),
      .key_rel_half  (key_rel_half),
      .key_rel_urgent(key_rel_urgent)
  );

  // Refill queues, one per release source, merged into a registered output
  typedef struct packed {
    logic [LEVELS-1:0] run;
    logic half;
    logic urgent;
  } refill_t;

  localparam int unsigned REFILL_CNT_W = $clog2(REFILL_DEPTH + 1);

  logic pay_q_full;
  logic pay_q_empty;
  logic pay_q_pop;
  refill_t pay_q_head;
  logic [REFILL_CNT_W-1:0] pay_q_count;
  logic key_q_full;
  logic key_q_empty;
  logic key_q_pop;
  refill_t key_q_head;
  logic [REFILL_CNT_W-1:0] key_q_count;
  logic refill_load;
  refill_t refill_out;

  ibs_fifo #(
      .WIDTH($bits(refill_t)),
      .DEPTH(REFILL_DEPTH)
  ) u_pay_refill (
      .clk  (clk),
      .rst_n(rst_n && !job.flush),
      .push (pay_rel_valid),
      .wdata({pay_rel_run, pay_rel_half, pay_rel_urgent}),
      .pop  (pay_q_pop),
      .rdata(pay_q_head),
      .full (pay_q_full),
      .empty(pay_q_empty),
      .count(pay_q_count)
  );

  ibs_fifo #(
      .WIDTH($bits(refill_t)),
      .DEPTH(REFILL_DEPTH)
  ) u_key_refill (
      .clk  (clk),
      .rst_n(rst_n && !job.flush),
      .push (key_rel_valid),
      .wdata({key_rel_run, key_rel_half, key_rel_urgent}),
      .pop  (key_q_pop),
      .rdata(key_q_head),
      .full (key_q_full),
      .empty(key_q_empty),
      .count(key_q_count)
  );

  // Load the output register when it is free or being taken
  assign refill_load = !refill.valid || refill.ready;
  assign pay_q_pop   = refill_load && !pay_q_empty;
  assign key_q_pop   = refill_load && pay_q_empty && !key_q_empty;

  always_ff @(posedge clk) begin
    if (!rst_n || job.flush) begin
      refill.valid <= 1'b0;
    end else if (refill_load) begin
      refill.valid <= !pay_q_empty || !key_q_empty;
    end
  end

  always_ff @(posedge clk) begin
    if (refill_load) begin
      refill_out <= !pay_q_empty ? pay_q_head : key_q_head;
    end
  end

  assign refill.run = refill_out.run;
  assign refill.half = refill_out.half;
  assign refill.urgent = refill_out.urgent;

  // Name the entry of every payload response, and report an uncorrectable one a cycle later
  logic [PAYLOAD_RD_LAT-1:0][LEVELS-1:0] rd_meta_run;
  logic [PAYLOAD_RD_LAT-1:0][1:0] rd_meta_slot;
  logic [PAYLOAD_RD_LAT-1:2][CHUNK_W-1:0] rd_meta_chunk;

  // The half tables return the chunk number two cycles after the request
  always_ff @(posedge clk) begin
    rd_meta_run   <= {rd_meta_run[PAYLOAD_RD_LAT-2:0], pay.req_run};
    rd_meta_slot  <= {rd_meta_slot[PAYLOAD_RD_LAT-2:0], pay.req_tag[1:0]};
    rd_meta_chunk <= {rd_meta_chunk[PAYLOAD_RD_LAT-2:2], rd_chunk};
  end

  assign pay.rsp_offset = {rd_meta_chunk[PAYLOAD_RD_LAT-1], rd_meta_slot[PAYLOAD_RD_LAT-1]};

  // Judge only the quarters of the entry read, so a fault names its own entry and counts once
  always_comb begin
    case (job.cfg.esz)
      ESZ_16:  rsp_quarters = 4'b0001 << rd_meta_slot[PAYLOAD_RD_LAT-1];
      ESZ_32:  rsp_quarters = rd_meta_slot[PAYLOAD_RD_LAT-1][0] ? 4'b1100 : 4'b0011;
      default: rsp_quarters = 4'b1111;
    endcase
  end

  assign pay_rsp_uncorr = |(pay_quarter_uncorr & rsp_quarters);
  assign pay_rsp_corr = |(pay_quarter_corr & rsp_quarters) && !pay_rsp_uncorr;
  assign pay.rsp_err = pay_rsp_uncorr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.err <= '0;
      evt <= '0;
    end else begin
      err.err.valid <= pay_rsp_uncorr;
      err.err.unit <= UNIT_STAGING;
      err.err.code <= ERR_PAY_ECC;
      err.err.run <= 32'(rd_meta_run[PAYLOAD_RD_LAT-1]);
      err.err.offset <= 32'(pay.rsp_offset);
      evt <= '0;
      evt.ecc_pay_corr <= pay_rsp_corr;
      evt.ecc_pay_uncorr <= pay_rsp_uncorr;
    end
  end

  // Idle once the sweep is done and nothing is in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job.stg_idle <= 1'b0;
    end else begin
      job.stg_idle <= !sweeping && !job.flush && pay_wr_idle && !beat.valid &&
          ~|avail_valid && !keys.avail_valid && !norm_valid && pay_q_empty && key_q_empty &&
          !refill.valid;
    end
  end

  // Start and stop need no action in staging
  logic unused_job;
  assign unused_job = job.start ^ job.stop ^ pay_q_full ^ key_q_full ^ (|pay_q_count) ^
      (|key_q_count) ^ (|keys.pop_pos[1:0]) ^ pay.req_tag[3];

endmodule
