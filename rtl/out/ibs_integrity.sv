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
    ibs_err_if.src err,
    output ibs_pkg::evt_t evt
);
  import ibs_pkg::*;

  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_W = AXI_DATA_W / LANES;
  localparam int unsigned PAIR_W = KEY_W + MAX_RUN_W;
  localparam int unsigned HALF_W = PAIR_W / 2;
  localparam int unsigned KEY_HALF_W = KEY_W / 2;
  localparam int unsigned STAGES = 6;
  localparam int unsigned FIFO_DEPTH = 16;
  localparam int unsigned HELD_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned TILE_W = 13;
  localparam int unsigned RUNS = 2 ** LEVELS;
  localparam int unsigned WORDS = (RUNS + 63) / 64;
  localparam int unsigned COUNT_W = RUN_LEN_W;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic [2:0] count;
    logic [CRC_W-1:0] checksum;
    logic [LANES-1:0][MAX_RUN_W-1:0] runs;
    logic last;
    logic eos;
    logic bad;
  } line_t;

  typedef struct packed {
    logic [COUNT_W-1:0] count;
    logic [KEY_W-1:0]   key;
  } last_t;

  // Line pipeline
  logic in_fire;
  logic [HELD_W-1:0] held;
  logic [STAGES-1:0] stage_valid;
  line_t stage[STAGES];
  logic tile_start[STAGES];
  logic [TILE_W-1:0] tile_pos;
  // FIFO and normalizer status kept for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic fifo_full;
  logic fifo_empty;
  logic norm4_valid;
  logic norm_low_valid;
  logic norm_high_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  line_t head;
  logic out_fire;

  // Checksums
  logic [LANES-1:0][CRC_W-1:0] crc16;
  logic [1:0][CRC_W-1:0] crc32;
  logic [CRC_W-1:0] crc64;
  logic [LANES-1:0][CRC_W-1:0] crc;
  logic [1:0][CRC_W-1:0] crc_pair;
  logic [CRC_W-1:0] crc_sum;

  // Output order
  logic [LANES-1:0][KEY_W-1:0] norm4_key;
  logic [0:0][KEY_W-1:0] norm_low_key;
  logic [0:0][KEY_W-1:0] norm_high_key;
  logic [LANES-1:0][PAIR_W-1:0] pair;
  logic [PAIR_W-1:0] last_pair;
  logic last_valid;
  logic [LANES-1:0] order_check;
  logic [LANES-1:0] high_lt;
  logic [LANES-1:0] high_eq;
  logic [LANES-1:0] low_lt;
  logic [LANES-1:0] order_fault;
  logic [LANES-1:0][MAX_RUN_W-1:0] fault_runs;
  logic line_fault;
  logic [MAX_RUN_W-1:0] fault_run;
  logic out_fault;
  logic [MAX_RUN_W-1:0] out_fault_run;

  // Input order
  logic pop_valid[4];
  logic [LEVELS-1:0] pop_run[4];
  logic [KEY_W-1:0] pop_key[3];
  logic [COUNT_W-1:0] pop_count;
  logic [COUNT_W-1:0] pop_offset;
  logic [COUNT_W-1:0] written_count;
  logic [COUNT_W-1:0] offset_q[2];
  logic [KEY_W-1:0] prior_key;
  logic [KEY_W-1:0] prior_key_q;
  logic prior_valid;
  logic prior_valid_q[2];
  logic [WORDS-1:0][63:0] seen;
  logic [63:0] seen_word;
  last_t last_read;
  logic bypass;
  logic key_high_lt;
  logic key_high_eq;
  logic key_low_lt;
  logic in_fault;
  logic check_inputs;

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
    stage[0].last <= in.last;
    stage[0].eos <= in.eos;
    stage[0].bad <= in.bad;
    tile_start[0] <= tile_pos == '0;
    for (int s = 1; s < STAGES; s++) begin
      stage[s] <= stage[s-1];
      tile_start[s] <= tile_start[s-1];
    end
    stage[4].checksum <= crc_sum;
    stage[5].bad <= stage[4].bad || line_fault;
  end

  // Count entries within the run-formation tile
  always_ff @(posedge clk) begin
    if (!rst_n || job.start) begin
      tile_pos <= '0;
    end else if (in_fire && !in.eos) begin
      tile_pos <= tile_pos + TILE_W'(in.count);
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

  // Derive the keys again from the payload
  ibs_key_norm #(
      .LANES(4),
      .KEY_W(KEY_W)
  ) u_norm4 (
      .clk      (clk),
      .rst_n    (rst_n),
      .cols     (job.cfg.cols),
      .num_cols (job.cfg.num_cols),
      .esz      (job.cfg.esz),
      .in_valid (stage_valid[0] && !stage[0].eos && job.cfg.esz == ESZ_16),
      .in_data  (stage[0].data),
      .out_valid(norm4_valid),
      .out_key  (norm4_key)
  );

  ibs_key_norm #(
      .LANES(1),
      .KEY_W(KEY_W)
  ) u_norm_low (
      .clk      (clk),
      .rst_n    (rst_n),
      .cols     (job.cfg.cols),
      .num_cols (job.cfg.num_cols),
      .esz      (job.cfg.esz),
      .in_valid (stage_valid[0] && !stage[0].eos && job.cfg.esz != ESZ_16),
      .in_data  (stage[0].data),
      .out_valid(norm_low_valid),
      .out_key  (norm_low_key)
  );

  ibs_key_norm #(
      .LANES(1),
      .KEY_W(KEY_W)
  ) u_norm_high (
      .clk      (clk),
      .rst_n    (rst_n),
      .cols     (job.cfg.cols),
      .num_cols (job.cfg.num_cols),
      .esz      (job.cfg.esz),
      .in_valid (stage_valid[0] && !stage[0].eos && job.cfg.esz == ESZ_32),
      .in_data  (AXI_DATA_W'(stage[0].data >> (2 * LANE_W))),
      .out_valid(norm_high_valid),
      .out_key  (norm_high_key)
  );

  // Pair each entry key with its run
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      case (job.cfg.esz)
        ESZ_16:  pair[i] = {norm4_key[i], stage[3].runs[i]};
        ESZ_32:  pair[i] = {i == 1 ? norm_high_key[0] : norm_low_key[0], stage[3].runs[i]};
        default: pair[i] = {norm_low_key[0], stage[3].runs[i]};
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
  end

  // Keep the last pair of every line
  always_ff @(posedge clk) begin
    if (!rst_n || job.start) begin
      last_valid <= 1'b0;
    end else if (stage_valid[3] && !stage[3].eos && stage[3].count != '0) begin
      last_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[3] && !stage[3].eos && stage[3].count != '0) begin
      last_pair <= pair[2'(stage[3].count-1'b1)];
    end
  end

  // Resolve the compare and name the first faulty entry
  always_comb begin
    order_fault = order_check & (high_lt | (high_eq & low_lt));
    line_fault  = order_fault != '0;
    fault_run   = '0;
    for (int i = LANES - 1; i >= 0; i--) begin
      if (order_fault[i]) begin
        fault_run = fault_runs[i];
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
  end

  ibs_out_ram_fifo #(
      .WIDTH($bits(line_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(job.flush),
      .push (stage_valid[5]),
      .wdata(stage[5]),
      .full (fifo_full),
      .pop  (out_fire),
      .rdata(head),
      .valid(out.valid),
      .empty(fifo_empty)
  );

  assign out.data = head.data;
  assign out.strb = head.strb;
  assign out.count = head.count;
  assign out.sum = head.checksum;
  assign out.runs = head.runs;
  assign out.key = '0;
  assign out.offsets = '0;
  assign out.last = head.last;
  assign out.eos = head.eos;
  assign out.bad = head.bad;

  // Register each pop and read its run's last key
  assign check_inputs = job.cfg.opcode != OP_RUNFORM;

  always_ff @(posedge clk) begin
    if (!rst_n || job.flush) begin
      for (int s = 0; s < 4; s++) begin
        pop_valid[s] <= 1'b0;
      end
    end else begin
      pop_valid[0] <= pop.valid;
      for (int s = 1; s < 4; s++) begin
        pop_valid[s] <= pop_valid[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    pop_run[0] <= pop.run;
    pop_key[0] <= pop.key;
    for (int s = 1; s < 4; s++) begin
      pop_run[s] <= pop_run[s-1];
    end
    pop_key[1] <= pop_key[0];
    pop_key[2] <= pop_key[1];
    seen_word  <= seen[pop_run[0]>>6];
  end

  ibs_ram_1r1w #(
      .WIDTH($bits(last_t)),
      .DEPTH(RUNS)
  ) u_last (
      .clk  (clk),
      .we   (pop_valid[1]),
      .waddr(pop_run[1]),
      .wdata({pop_count, pop_key[1]}),
      .re   (pop_valid[0]),
      .raddr(pop_run[0]),
      .rdata(last_read)
  );

  // Forward the pop one ahead, because the RAM read ran beside its write
  assign bypass = pop_valid[2] && pop_run[2] == pop_run[1];

  always_comb begin
    if (bypass) begin
      prior_key   = pop_key[2];
      prior_valid = 1'b1;
      pop_offset  = written_count;
    end else begin
      prior_key   = last_read.key;
      prior_valid = seen_word[6'(pop_run[1])];
      pop_offset  = prior_valid ? last_read.count : '0;
    end
    pop_count = pop_offset + 1'b1;
  end

  // Mark runs that have popped in this job
  always_ff @(posedge clk) begin
    if (!rst_n || job.start) begin
      seen <= '0;
    end else if (pop_valid[1]) begin
      seen[pop_run[1]>>6][6'(pop_run[1])] <= 1'b1;
    end
  end

  // Compare the key with its predecessor, upper and lower halves apart
  always_ff @(posedge clk) begin
    written_count <= pop_count;
    prior_key_q <= prior_key;
    prior_valid_q[0] <= prior_valid;
    prior_valid_q[1] <= prior_valid_q[0];
    offset_q[0] <= pop_offset;
    offset_q[1] <= offset_q[0];
    key_high_lt <= pop_key[2][KEY_W-1:KEY_HALF_W] < prior_key_q[KEY_W-1:KEY_HALF_W];
    key_high_eq <= pop_key[2][KEY_W-1:KEY_HALF_W] == prior_key_q[KEY_W-1:KEY_HALF_W];
    key_low_lt <= pop_key[2][KEY_HALF_W-1:0] < prior_key_q[KEY_HALF_W-1:0];
  end

  assign in_fault = pop_valid[3] && prior_valid_q[1] && check_inputs
      && (key_high_lt || (key_high_eq && key_low_lt));

  // Report faults, input order first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.err <= '0;
      evt <= '0;
    end else begin
      err.err <= '0;
      if (in_fault) begin
        err.err.valid <= 1'b1;
        err.err.unit <= UNIT_INTEGRITY;
        err.err.code <= ERR_IN_ORDER;
        err.err.run <= 32'(pop_run[3]);
        err.err.offset <= 32'(offset_q[1]);
      end else if (out_fault) begin
        err.err.valid <= 1'b1;
        err.err.unit <= UNIT_INTEGRITY;
        err.err.code <= ERR_OUT_ORDER;
        err.err.run <= 32'(out_fault_run);
        err.err.offset <= '0;
      end
      evt <= '0;
      evt.in_order <= in_fault;
      evt.out_order <= out_fault;
    end
  end

endmodule
