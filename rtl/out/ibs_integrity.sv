// Output integrity checker

module ibs_integrity #(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned KEY_W  = 132
) (
    input logic clk,
    input logic rst_n,
    ibs_job_if.monitor job,
    ibs_wr_stream_if.snk in,
    ibs_wr_stream_if.src out,
    ibs_pop_if.chk pop,
    ibs_seed_if.chk seed,
    ibs_err_if.src err,
    output ibs_pkg::evt_t evt
);
  import ibs_pkg::*;

  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_W = AXI_DATA_W / LANES;
  localparam int unsigned PAIR_W = KEY_W + MAX_RUN_W;
  localparam int unsigned HALF_W = PAIR_W / 2;
  localparam int unsigned STAGES = 6;
  localparam int unsigned FIFO_DEPTH = 16;
  localparam int unsigned HELD_W = $clog2(FIFO_DEPTH + 1);

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic [2:0] count;
    logic [CRC_W-1:0] checksum;
    logic [LANES-1:0][MAX_RUN_W-1:0] runs;
    logic [LANES-1:0][RUN_LEN_W-1:0] offsets;
    logic [KEY_W-1:0] key;
    logic last;
    logic eot;
    logic eos;
    logic bad;
  } line_t;

  // SECDED groups of the output FIFO word. The first entry's run and offset lie in groups
  // 1 and 2.
  localparam int unsigned GROUP_W = 128;
  localparam int unsigned GROUPS = ($bits(line_t) + GROUP_W - 1) / GROUP_W;
  localparam int unsigned OFFSET_LSB = 4 + KEY_W;
  localparam int unsigned RUN_LSB = OFFSET_LSB + LANES * RUN_LEN_W;
  localparam int unsigned OWED_W = 3;

  // Line pipeline, kept in flops rather than a memory because every stage is read at once
  logic in_fire;
  logic [HELD_W-1:0] held;
  logic [STAGES-1:0] stage_valid;
  line_t [STAGES-1:0] stage;
  logic [STAGES-1:0] tile_start;
  logic after_eot;
  // FIFO and normalizer status kept for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic fifo_full;
  logic fifo_empty;
  logic norm4_valid;
  logic in_sweeping;
  /* verilator lint_on UNUSEDSIGNAL */
  line_t head;
  logic out_fire;
  logic head_corrected;
  logic head_uncorr;
  logic [GROUPS-1:0] head_bad_groups;
  logic head_place_bad;
  logic ecc_out;
  logic [31:0] ecc_out_run;
  logic [31:0] ecc_out_offset;
  logic corr_phase;
  logic [OWED_W-1:0] corr_owed;
  logic corr_add;
  logic corr_emit;

  // Checksums
  logic [LANES-1:0][CRC_W-1:0] crc16;
  logic [1:0][CRC_W-1:0] crc32;
  logic [CRC_W-1:0] crc64;
  logic [LANES-1:0][CRC_W-1:0] crc;
  logic [1:0][CRC_W-1:0] crc_pair;
  logic [CRC_W-1:0] crc_sum;

  // Output order
  logic [LANES-1:0][KEY_W-1:0] norm4_key;
  logic [LANES-1:0][PAIR_W-1:0] pair;
  logic [PAIR_W-1:0] last_pair;
  logic last_valid;
  logic [LANES-1:0] order_check;
  logic [LANES-1:0] high_lt;
  logic [LANES-1:0] high_eq;
  logic [LANES-1:0] low_lt;
  logic [LANES-1:0] order_fault;
  logic [LANES-1:0][MAX_RUN_W-1:0] fault_runs;
  logic [LANES-1:0][RUN_LEN_W-1:0] fault_offsets;
  logic line_fault;
  logic [MAX_RUN_W-1:0] fault_run;
  logic [RUN_LEN_W-1:0] fault_offset;
  logic out_fault;
  logic [MAX_RUN_W-1:0] out_fault_run;
  logic [RUN_LEN_W-1:0] out_fault_offset;
  logic [KEY_W-1:0] line_key;

  // Input order
  logic runform;
  logic in_fault;
  logic ecc_fault;
  logic ecc_corrected;
  logic [LEVELS-1:0] in_fault_run;
  logic [RUN_LEN_W-1:0] in_fault_offset;

  // Admit a line only if the output FIFO can hold it
  assign in.ready = held < HELD_W'(FIFO_DEPTH);
  assign in_fire  = in.valid && in.ready;
  assign out_fire = out.valid && out.ready;

  always_ff @(posedge clk) begin
    if (!rst_n || job.flush) begin
      held <= '0;
    end else begin
      held <= held + HELD_W'(in_fire) - HELD_W'(out_fire);
    end
  end

  // Advance the line pipeline every cycle
  always_ff @(posedge clk) begin
    if (!rst_n || job.flush) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-2:0], in_fire};
    end
  end

  always_ff @(posedge clk) begin
    stage[0].data <= in.data;
    stage[0].strb <= in.strb;
    stage[0].count <= in.count;
    stage[0].checksum <= '0;
    stage[0].runs <= in.runs;
    stage[0].offsets <= in.offsets;
    stage[0].key <= in.key;
    stage[0].last <= in.last;
    stage[0].eot <= in.eot;
    stage[0].eos <= in.eos;
    stage[0].bad <= in.bad;
    tile_start[0] <= after_eot;
    for (int s = 1; s < STAGES; s++) begin
      stage[s] <= stage[s-1];
      tile_start[s] <= tile_start[s-1];
    end
    stage[4].checksum <= crc_sum;
    stage[4].key <= line_key;
    stage[5].bad <= stage[4].bad || line_fault;
  end

  // Forget the predecessor after a tile end
  always_ff @(posedge clk) begin
    if (!rst_n || job.start) begin
      after_eot <= 1'b0;
    end else if (in_fire && !in.eos) begin
      after_eot <= in.eot;
    end
  end

  // Compute one CRC per entry
  for (genvar i = 0; i < LANES; i++) begin : g_crc16
    ibs_crc64 #(
        .BYTES(16)
    ) u_crc (
        .data(stage[0].data[LANE_W*i+:LANE_W]),
        .crc (crc16[i])
    );
  end

  for (genvar i = 0; i < 2; i++) begin : g_crc32
    ibs_crc64 #(
        .BYTES(32)
    ) u_crc (
        .data(stage[0].data[2*LANE_W*i+:2*LANE_W]),
        .crc (crc32[i])
    );
  end

  ibs_crc64 #(
      .BYTES(64)
  ) u_crc64 (
      .data(stage[0].data),
      .crc (crc64)
  );

  // Add the CRCs of the entries present
  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) begin
      crc[i] <= '0;
      if (!stage[0].eos && 3'(i) < stage[0].count) begin
        case (job.cfg.esz)
          ESZ_16:  crc[i] <= crc16[i];
          ESZ_32:  crc[i] <= i < 2 ? crc32[i] : '0;
          default: crc[i] <= i == 0 ? crc64 : '0;
        endcase
      end
    end
    crc_pair[0] <= crc[0] + crc[1];
    crc_pair[1] <= crc[2] + crc[3];
    crc_sum <= crc_pair[0] + crc_pair[1];
  end

  // Derive the keys again from the payload. One four-lane normalizer serves every entry size,
  // because its lanes start at the entries of a 32-byte or 64-byte line as well.
  ibs_key_norm #(
      .LANES(4),
      .KEY_W(KEY_W)
  ) u_norm4 (
      .clk      (clk),
      .rst_n    (rst_n),
      .cols     (job.cfg.cols),
      .num_cols (job.cfg.num_cols),
      .esz      (job.cfg.esz),
      .in_valid (stage_valid[0] && !stage[0].eos),
      .in_data  (stage[0].data),
      .out_valid(norm4_valid),
      .out_key  (norm4_key)
  );

  // Pair each entry key with its run
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      case (job.cfg.esz)
        ESZ_16:  pair[i] = {norm4_key[i], stage[3].runs[i]};
        ESZ_32:  pair[i] = {i == 1 ? norm4_key[1] : norm4_key[0], stage[3].runs[i]};
        default: pair[i] = {norm4_key[0], stage[3].runs[i]};
      endcase
    end
  end

  // Compare each pair with its predecessor, upper and lower halves apart
  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) begin
      logic [PAIR_W-1:0] previous;
      previous = i == 0 ? last_pair : pair[i-1];
      order_check[i] <= stage_valid[3] && !stage[3].eos && !stage[3].bad
          && 3'(i) < stage[3].count && (i != 0 || (last_valid && !tile_start[3]));
      high_lt[i] <= pair[i][PAIR_W-1:HALF_W] < previous[PAIR_W-1:HALF_W];
      high_eq[i] <= pair[i][PAIR_W-1:HALF_W] == previous[PAIR_W-1:HALF_W];
      low_lt[i] <= pair[i][HALF_W-1:0] < previous[HALF_W-1:0];
    end
    fault_runs <= stage[3].runs;
    fault_offsets <= stage[3].offsets;
  end

  // Keep the last pair of every line, starting from the committed pair on resume
  assign line_key = pair[2'(stage[3].count-1'b1)][PAIR_W-1:MAX_RUN_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
    end else if (job.start) begin
      last_valid <= job.seed.last_valid && !runform;
    end else if (stage_valid[3] && !stage[3].eos && stage[3].count != '0) begin
      last_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (job.start) begin
      last_pair <= {job.seed.last_key, job.seed.last_run};
    end else if (stage_valid[3] && !stage[3].eos && stage[3].count != '0) begin
      last_pair <= pair[2'(stage[3].count-1'b1)];
    end
  end

  // Resolve the compare and name the first faulty entry
  always_comb begin
    order_fault = order_check & (high_lt | (high_eq & low_lt));
    line_fault = order_fault != '0;
    fault_run = '0;
    fault_offset = '0;
    for (int i = LANES - 1; i >= 0; i--) begin
      if (order_fault[i]) begin
        fault_run = fault_runs[i];
        fault_offset = fault_offsets[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_fault <= 1'b0;
    end else begin
      out_fault <= stage_valid[4] && line_fault;
    end
  end

  always_ff @(posedge clk) begin
    out_fault_run <= fault_run;
    out_fault_offset <= fault_offset;
  end

  ibs_out_ecc_fifo #(
      .WIDTH  ($bits(line_t)),
      .DEPTH  (FIFO_DEPTH),
      .GROUP_W(GROUP_W)
  ) u_fifo (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (job.flush),
      .push         (stage_valid[5]),
      .wdata        (stage[5]),
      .full         (fifo_full),
      .pop          (out_fire),
      .rdata        (head),
      .valid        (out.valid),
      .empty        (fifo_empty),
      .corrected    (head_corrected),
      .uncorrectable(head_uncorr),
      .bad_groups   (head_bad_groups)
  );

  // An uncorrectable word leaves as a bad line without eos, so its burst is never issued.
  // Its run and offset are all ones when their own bits cannot be trusted.
  assign head_place_bad = head_bad_groups[OFFSET_LSB/GROUP_W]
      || head_bad_groups[(OFFSET_LSB+RUN_LEN_W-1)/GROUP_W] || head_bad_groups[RUN_LSB/GROUP_W]
      || head_bad_groups[(RUN_LSB+MAX_RUN_W-1)/GROUP_W];

  always_ff @(posedge clk) begin
    if (!rst_n || job.flush) begin
      ecc_out <= 1'b0;
    end else begin
      ecc_out <= out_fire && head_uncorr;
    end
  end

  always_ff @(posedge clk) begin
    ecc_out_run <= head_place_bad ? '1 : 32'(head.runs[0]);
    ecc_out_offset <= head_place_bad ? '1 : 32'(head.offsets[0]);
  end

  assign corr_emit = !corr_phase && corr_owed != '0;
  assign corr_add  = out_fire && head_corrected && (corr_owed != '1 || corr_emit);

  // Count corrected words on even cycles only, because the write manager's data FIFO counts
  // into the same event bit on odd cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corr_phase <= 1'b0;
      corr_owed <= '0;
    end else begin
      corr_phase <= !corr_phase;
      corr_owed <= corr_owed + OWED_W'(corr_add) - OWED_W'(corr_emit);
    end
  end

  assign out.data = head.data;
  assign out.strb = head.strb;
  assign out.count = head.count;
  assign out.sum = head.checksum;
  assign out.runs = head.runs;
  assign out.key = head.key;
  assign out.offsets = head.offsets;
  assign out.last = head.last;
  assign out.eot = head.eot;
  assign out.eos = head.eos && !head_uncorr;
  assign out.bad = head.bad || head_uncorr;

  // Check input order, except in run formation
  assign runform = job.cfg.opcode == OP_RUNFORM;

  ibs_integrity_in #(
      .LEVELS(LEVELS),
      .KEY_W (KEY_W)
  ) u_in (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (job.flush),
      .check       (!runform),
      .pop         (pop),
      .seed        (seed),
      .sweeping    (in_sweeping),
      .order_fault (in_fault),
      .ecc_fault   (ecc_fault),
      .ecc_corrected(ecc_corrected),
      .fault_run   (in_fault_run),
      .fault_offset(in_fault_offset)
  );

  // Report faults, input order first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.err <= '0;
      evt <= '0;
    end else begin
      err.err <= '0;
      if (in_fault || ecc_fault) begin
        err.err.valid <= 1'b1;
        err.err.unit <= UNIT_INTEGRITY;
        err.err.code <= ecc_fault ? ERR_ORDER_ECC : ERR_IN_ORDER;
        err.err.run <= 32'(in_fault_run);
        err.err.offset <= 32'(in_fault_offset);
      end else if (ecc_out) begin
        err.err.valid <= 1'b1;
        err.err.unit <= UNIT_INTEGRITY;
        err.err.code <= ERR_OUT_ECC;
        err.err.run <= ecc_out_run;
        err.err.offset <= ecc_out_offset;
      end else if (out_fault) begin
        err.err.valid <= 1'b1;
        err.err.unit <= UNIT_INTEGRITY;
        err.err.code <= ERR_OUT_ORDER;
        err.err.run <= 32'(out_fault_run);
        err.err.offset <= 32'(out_fault_offset);
      end
      evt <= '0;
      evt.in_order <= in_fault;
      evt.out_order <= out_fault;
      evt.order_corr <= ecc_corrected;
      evt.out_corr <= corr_emit;
    end
  end

endmodule
