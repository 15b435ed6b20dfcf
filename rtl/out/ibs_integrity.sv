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
  localparam int unsigned FIFO_DEPTH = 16;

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

  // Checked lines
  logic line_push;
  line_t line;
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

  // Output order
  logic norm4_in_valid;
  logic [AXI_DATA_W-1:0] norm4_data;
  logic [LANES-1:0][KEY_W-1:0] norm4_key;
  logic out_fault;
  logic [MAX_RUN_W-1:0] out_fault_run;
  logic [RUN_LEN_W-1:0] out_fault_offset;

  // Input order
  logic runform;
  logic in_fault;
  logic ecc_fault;
  logic ecc_corrected;
  logic [LEVELS-1:0] in_fault_run;
  logic [RUN_LEN_W-1:0] in_fault_offset;

  assign out_fire = out.valid && out.ready;

  // Check output order and sum the lines
  ibs_integrity_out #(
      .KEY_W     (KEY_W),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_out (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (job.start),
      .flush           (job.flush),
      .esz             (job.cfg.esz),
      .runform         (runform),
      .seed_last_valid (job.seed.last_valid),
      .seed_last_run   (job.seed.last_run),
      .seed_last_key   (job.seed.last_key),
      .in_valid        (in.valid),
      .in_ready        (in.ready),
      .in_data         (in.data),
      .in_strb         (in.strb),
      .in_count        (in.count),
      .in_runs         (in.runs),
      .in_offsets      (in.offsets),
      .in_key          (in.key),
      .in_last         (in.last),
      .in_eot          (in.eot),
      .in_eos          (in.eos),
      .in_bad          (in.bad),
      .out_fire        (out_fire),
      .norm_valid      (norm4_in_valid),
      .norm_data       (norm4_data),
      .norm_key        (norm4_key),
      .push            (line_push),
      .push_data       (line.data),
      .push_strb       (line.strb),
      .push_count      (line.count),
      .push_sum        (line.checksum),
      .push_runs       (line.runs),
      .push_offsets    (line.offsets),
      .push_key        (line.key),
      .push_last       (line.last),
      .push_eot        (line.eot),
      .push_eos        (line.eos),
      .push_bad        (line.bad),
      .out_fault       (out_fault),
      .out_fault_run   (out_fault_run),
      .out_fault_offset(out_fault_offset)
  );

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
      .in_valid (norm4_in_valid),
      .in_data  (norm4_data),
      .out_valid(norm4_valid),
      .out_key  (norm4_key)
  );

  ibs_out_ecc_fifo #(
      .WIDTH  ($bits(line_t)),
      .DEPTH  (FIFO_DEPTH),
      .GROUP_W(GROUP_W)
  ) u_fifo (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (job.flush),
      .push         (line_push),
      .wdata        (line),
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
      corr_owed  <= '0;
    end else begin
      corr_phase <= !corr_phase;
      corr_owed  <= corr_owed + OWED_W'(corr_add) - OWED_W'(corr_emit);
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
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (job.flush),
      .check        (!runform),
      .pop          (pop),
      .seed         (seed),
      .sweeping     (in_sweeping),
      .order_fault  (in_fault),
      .ecc_fault    (ecc_fault),
      .ecc_corrected(ecc_corrected),
      .fault_run    (in_fault_run),
      .fault_offset (in_fault_offset)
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
