// Functional cover points of the whole block

module ibs_cover
  import ibs_pkg::*;
  import ibs_job_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job control
    input logic     job_start,
    input job_cfg_t job_cfg,
    input logic     busy,
    input logic     abort_req,
    input logic     preempt_req,
    input logic [7:0] cur_opcode,
    input logic [3:0] ckpt_info,

    // Records
    input logic                  rec_valid,
    input logic                  rec_ready,
    input logic [AXI_DATA_W-1:0] rec_data,

    // Runs, tree and staging
    input logic                 load_valid,
    input logic                 load_ready,
    input logic [RUN_LEN_W-1:0] load_length,
    input logic                 root_valid,
    input logic                 root_fin,
    input logic                 pred_hold,
    input logic                 pool_at_limit,

    // AXI managers
    input logic [AXI_ID_W-1:0] m_axi_rd_rid,
    input logic [         1:0] m_axi_rd_rresp,
    input logic                m_axi_rd_rlast,
    input logic                m_axi_rd_rvalid,
    input logic                m_axi_rd_rready,
    input logic                 wr_aw_record,
    input logic                m_axi_wr_awvalid,
    input logic                m_axi_wr_awready,
    input logic [         1:0] m_axi_wr_bresp,
    input logic                m_axi_wr_bvalid,
    input logic                m_axi_wr_bready
);

  localparam logic [1:0] TYPE_MERGE = 2'(OP_MERGE);
  localparam logic [1:0] TYPE_RUNFORM = 2'(OP_RUNFORM);
  localparam logic [1:0] TYPE_RESUME = 2'(OP_RESUME);

  localparam logic [1:0] STATUS_GOOD = 2'(ST_GOOD);
  localparam logic [1:0] STATUS_FAILED = 2'(ST_FAILED);
  localparam logic [1:0] STATUS_ABORTED = 2'(ST_ABORTED);
  localparam logic [1:0] STATUS_PREEMPTED = 2'(ST_PREEMPTED);

  localparam logic [2:0] PHASE_FILL = 3'd0;
  localparam logic [2:0] PHASE_STEADY = 3'd1;
  localparam logic [2:0] PHASE_FINAL = 3'd2;
  localparam logic [2:0] PHASE_CKPT_LOAD = 3'd3;
  localparam logic [2:0] PHASE_CKPT_WRITE = 3'd4;

  localparam logic [1:0] NULLS_NONE = 2'd0;
  localparam logic [1:0] NULLS_FIRST = 2'd1;
  localparam logic [1:0] NULLS_LAST = 2'd2;

  // Sample the column formats of every started job, once per column
  covergroup column_cg with function sample (
      logic [1:0] esz,
      logic [2:0] ctype,
      logic desc,
      logic [1:0] nulls
  );
    entry_size: coverpoint esz {
      bins b16 = {ESZ_16};
      bins b32 = {ESZ_32};
      bins b64 = {ESZ_64};
    }
    key_type: coverpoint ctype {
      bins uint = {COL_UINT};
      bins sint = {COL_SINT};
      bins f32 = {COL_F32};
      bins f64 = {COL_F64};
      bins bytes = {COL_BYTES};
    }
    order: coverpoint desc {
      bins ascending = {1'b0};
      bins descending = {1'b1};
    }
    null_placement: coverpoint nulls {
      bins none = {NULLS_NONE};
      bins first = {NULLS_FIRST};
      bins last = {NULLS_LAST};
    }
    format: cross entry_size, key_type, order, null_placement;
  endgroup

  // Sample each record's outcome by job type and its error code with the unit
  covergroup record_cg with function sample (
      logic [7:0] opcode,
      logic [7:0] status,
      logic [15:0] unit_code
  );
    outcome: coverpoint {opcode[1:0], status[1:0]} {
      bins merge_good = {{TYPE_MERGE, STATUS_GOOD}};
      bins merge_failed = {{TYPE_MERGE, STATUS_FAILED}};
      bins merge_aborted = {{TYPE_MERGE, STATUS_ABORTED}};
      bins merge_preempted = {{TYPE_MERGE, STATUS_PREEMPTED}};
      bins runform_good = {{TYPE_RUNFORM, STATUS_GOOD}};
      bins runform_failed = {{TYPE_RUNFORM, STATUS_FAILED}};
      bins runform_aborted = {{TYPE_RUNFORM, STATUS_ABORTED}};
      bins runform_preempted = {{TYPE_RUNFORM, STATUS_PREEMPTED}};
      bins resume_good = {{TYPE_RESUME, STATUS_GOOD}};
      bins resume_failed = {{TYPE_RESUME, STATUS_FAILED}};
      bins resume_aborted = {{TYPE_RESUME, STATUS_ABORTED}};
      bins resume_preempted = {{TYPE_RESUME, STATUS_PREEMPTED}};
    }
    error: coverpoint unit_code {
      bins job_desc_bad = {{UNIT_JOB, ERR_DESC_BAD}};
      bins job_run_bad = {{UNIT_JOB, ERR_RUN_BAD}};
      bins job_ckpt_bad = {{UNIT_JOB, ERR_CKPT_BAD}};
      bins job_unsupported = {{UNIT_JOB, ERR_UNSUPPORTED}};
      bins job_aborted = {{UNIT_JOB, ERR_ABORTED}};
      bins job_preempted = {{UNIT_JOB, ERR_PREEMPTED}};
      bins read_slverr = {{UNIT_READ, ERR_RD_SLVERR}};
      bins read_decerr = {{UNIT_READ, ERR_RD_DECERR}};
      bins read_timeout = {{UNIT_READ, ERR_RD_TIMEOUT}};
      bins read_state_ecc = {{UNIT_READ, ERR_STATE_ECC}};
      bins staging_pay_ecc = {{UNIT_STAGING, ERR_PAY_ECC}};
      bins tree_key_ecc = {{UNIT_TREE, ERR_KEY_ECC}};
      bins tree_parity = {{UNIT_TREE, ERR_TREE_PARITY}};
      bins tree_table = {{UNIT_TREE, ERR_TREE_TABLE}};
      bins write_resp = {{UNIT_WRITE, ERR_WR_RESP}};
      bins write_timeout = {{UNIT_WRITE, ERR_WR_TIMEOUT}};
      bins integrity_in_order = {{UNIT_INTEGRITY, ERR_IN_ORDER}};
      bins integrity_out_order = {{UNIT_INTEGRITY, ERR_OUT_ORDER}};
      bins integrity_count = {{UNIT_INTEGRITY, ERR_COUNT}};
      bins integrity_checksum = {{UNIT_INTEGRITY, ERR_CHECKSUM}};
      bins integrity_order_ecc = {{UNIT_INTEGRITY, ERR_ORDER_ECC}};
      bins ckpt_ecc = {{UNIT_CKPT, ERR_CKPT_ECC}};
      bins runform_ecc = {{UNIT_RUNFORM, ERR_RF_ECC}};
    }
  endgroup

  // Sample abort and preempt requests by job type and phase
  covergroup stop_cg with function sample (
      logic [7:0] opcode,
      logic [2:0] phase,
      logic is_preempt
  );
    phase_by_type: coverpoint {opcode[1:0], phase} {
      bins merge_fill = {{TYPE_MERGE, PHASE_FILL}};
      bins merge_steady = {{TYPE_MERGE, PHASE_STEADY}};
      bins merge_final = {{TYPE_MERGE, PHASE_FINAL}};
      bins merge_ckpt_write = {{TYPE_MERGE, PHASE_CKPT_WRITE}};
      bins runform_fill = {{TYPE_RUNFORM, PHASE_FILL}};
      bins runform_steady = {{TYPE_RUNFORM, PHASE_STEADY}};
      bins runform_final = {{TYPE_RUNFORM, PHASE_FINAL}};
      bins runform_ckpt_write = {{TYPE_RUNFORM, PHASE_CKPT_WRITE}};
      bins resume_ckpt_load = {{TYPE_RESUME, PHASE_CKPT_LOAD}};
      bins resume_fill = {{TYPE_RESUME, PHASE_FILL}};
      bins resume_steady = {{TYPE_RESUME, PHASE_STEADY}};
      bins resume_final = {{TYPE_RESUME, PHASE_FINAL}};
      bins resume_ckpt_write = {{TYPE_RESUME, PHASE_CKPT_WRITE}};
    }
    kind_by_type: coverpoint {opcode[1:0], is_preempt} {
      bins merge_abort = {{TYPE_MERGE, 1'b0}};
      bins merge_preempt = {{TYPE_MERGE, 1'b1}};
      bins runform_abort = {{TYPE_RUNFORM, 1'b0}};
      bins runform_preempt = {{TYPE_RUNFORM, 1'b1}};
      bins resume_abort = {{TYPE_RESUME, 1'b0}};
      bins resume_preempt = {{TYPE_RESUME, 1'b1}};
    }
  endgroup

  // Sample the responses on both manager ports
  covergroup read_resp_cg with function sample (logic [1:0] resp, logic interleaved);
    r_resp: coverpoint resp {
      bins okay = {RESP_OKAY};
      bins slverr = {RESP_SLVERR};
      bins decerr = {RESP_DECERR};
    }
    r_interleave: coverpoint interleaved {bins interleaved = {1'b1};}
  endgroup

  covergroup write_resp_cg with function sample (logic [1:0] resp);
    b_resp: coverpoint resp {
      bins okay = {RESP_OKAY};
      bins slverr = {RESP_SLVERR};
      bins decerr = {RESP_DECERR};
    }
  endgroup

  // Sample run lengths as loaded
  covergroup run_cg with function sample (logic [RUN_LEN_W-1:0] length);
    run_length: coverpoint length {
      bins zero = {0};
      bins one = {1};
      bins short_run = {[2 : 8]};
      bins long_run = {[9 : $]};
    }
  endgroup

  // Sample the stall predictor and the payload pool
  covergroup flow_cg with function sample (logic hold, logic at_limit);
    predictor_hold: coverpoint hold {bins hold = {1'b1};}
    pool_admission_limit: coverpoint at_limit {bins at_limit = {1'b1};}
  endgroup

  column_cg column_cov = new;
  record_cg record_cov = new;
  stop_cg stop_cov = new;
  read_resp_cg read_resp_cov = new;
  write_resp_cg write_resp_cov = new;
  run_cg run_cov = new;
  flow_cg flow_cov = new;

  record_t record;
  logic output_aw_seen;
  logic fin_seen;
  logic r_open;
  logic [AXI_ID_W-1:0] r_last_id;
  logic r_beat;
  logic interleaved;
  logic [2:0] phase;

  assign record = record_t'(rec_data);
  assign r_beat = m_axi_rd_rvalid && m_axi_rd_rready;
  assign interleaved = r_beat && r_open && m_axi_rd_rid != r_last_id;

  // Name the phase that a stop request lands in
  always_comb begin
    if (ckpt_info[3]) begin
      phase = PHASE_CKPT_WRITE;
    end else if (ckpt_info[2]) begin
      phase = PHASE_CKPT_LOAD;
    end else if (fin_seen) begin
      phase = PHASE_FINAL;
    end else if (output_aw_seen) begin
      phase = PHASE_STEADY;
    end else begin
      phase = PHASE_FILL;
    end
  end

  // Track the job's output and the open read burst
  always_ff @(posedge clk) begin
    if (!rst_n || !busy || job_start) begin
      output_aw_seen <= 1'b0;
      fin_seen <= 1'b0;
    end else begin
      if (m_axi_wr_awvalid && m_axi_wr_awready && !wr_aw_record) begin
        output_aw_seen <= 1'b1;
      end
      if (root_valid && root_fin) begin
        fin_seen <= 1'b1;
      end
    end
    if (!rst_n) begin
      r_open <= 1'b0;
      r_last_id <= '0;
    end else if (r_beat) begin
      r_open <= !m_axi_rd_rlast;
      r_last_id <= m_axi_rd_rid;
    end
  end

  // Sample the cover groups
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (job_start) begin
        for (int c = 0; c < MAX_COLS; c++) begin
          if (c < int'(job_cfg.num_cols)) begin
            column_cov.sample(job_cfg.esz, job_cfg.cols[c].ctype, job_cfg.cols[c].desc,
                              !job_cfg.cols[c].null_en ? NULLS_NONE
                              : job_cfg.cols[c].nulls_last ? NULLS_LAST : NULLS_FIRST);
          end
        end
      end
      // Skip the checkpoint bursts, which share the record port. Their magic word
      // otherwise reads as a failed run-formation record.
      if (rec_valid && rec_ready && !ckpt_info[3]) begin
        record_cov.sample(record.opcode, record.status, {record.unit, record.code});
      end
      if (busy && (abort_req || preempt_req)) begin
        stop_cov.sample(cur_opcode, phase, preempt_req && !abort_req);
      end
      if (r_beat) begin
        read_resp_cov.sample(m_axi_rd_rresp, interleaved);
      end
      if (m_axi_wr_bvalid && m_axi_wr_bready) begin
        write_resp_cov.sample(m_axi_wr_bresp);
      end
      if (load_valid && load_ready) begin
        run_cov.sample(load_length);
      end
      if (pred_hold || pool_at_limit) begin
        flow_cov.sample(pred_hold, pool_at_limit);
      end
    end
  end

endmodule

bind ibs_top ibs_cover u_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_start       (job_link.start),
    .job_cfg         (job_link.cfg),
    .busy            (csr_link.busy),
    .abort_req       (csr_link.abort),
    .preempt_req     (csr_link.preempt),
    .cur_opcode      (csr_link.cur_opcode),
    .ckpt_info       (csr_link.ckpt_info),
    .rec_valid       (record_link.valid),
    .rec_ready       (record_link.ready),
    .rec_data        (record_link.data),
    .load_valid      (load_link.valid),
    .load_ready      (load_link.ready),
    .load_length     (load_link.length),
    .root_valid      (root_link.valid),
    .root_fin        (root_link.fin),
    .pred_hold       (tree_evt.pred_hold),
    .pool_at_limit   (u_staging.pool_at_limit),
    .m_axi_rd_rid    (m_axi_rd_rid),
    .m_axi_rd_rresp  (m_axi_rd_rresp),
    .m_axi_rd_rlast  (m_axi_rd_rlast),
    .m_axi_rd_rvalid (m_axi_rd_rvalid),
    .m_axi_rd_rready (m_axi_rd_rready),
    .wr_aw_record    (u_write_mgr.aw_record),
    .m_axi_wr_awvalid(m_axi_wr_awvalid),
    .m_axi_wr_awready(m_axi_wr_awready),
    .m_axi_wr_bresp  (m_axi_wr_bresp),
    .m_axi_wr_bvalid (m_axi_wr_bvalid),
    .m_axi_wr_bready (m_axi_wr_bready)
);
