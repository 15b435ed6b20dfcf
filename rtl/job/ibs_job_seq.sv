// Job engine sequence

module ibs_job_seq
  import ibs_pkg::*;
  import ibs_job_pkg::*;
#(
    parameter int unsigned LEVELS = 12
) (
    input logic clk,
    input logic rst_n,
    input logic csr_enable,
    input logic [31:0] csr_timeout,
    input logic [3:0] csr_sq_size,
    input logic [15:0] csr_sq_tail,
    output logic [7:0] csr_cur_opcode,
    output logic [15:0] csr_cur_tag,
    output logic csr_job_start,
    output logic csr_enable_clr,
    output logic csr_job_good,
    output logic csr_job_failed,
    output logic job_start,
    output logic job_stop,
    output logic job_flush,
    output job_cfg_t job_cfg,
    input logic job_rd_idle,
    input logic job_stg_idle,
    input logic job_tree_idle,
    input logic job_out_idle,
    input logic job_wr_idle,
    input logic job_wr_ids_retired,
    input logic job_ckpt_idle,
    input logic job_rf_idle,
    input logic ctrl_req_ready,
    input logic ctrl_rsp_valid,
    input logic ctrl_rsp_err,
    input logic ctrl_idle,
    // Only the fields that configure the job are read
    /* verilator lint_off UNUSEDSIGNAL */
    input desc_t desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic desc_ok,
    input logic stop_pending,
    input logic capture,
    input logic capture_abort,
    input logic table_start,
    input logic command_stop,
    input logic ckpt_loaded,
    input logic verify_end,
    input logic runform,
    input logic out_done_late,
    input logic loads_done,
    input logic table_done,
    input logic load_pending,
    input logic table_failed,
    input logic verdict_bad,
    input logic table_done_rf,
    input logic table_err,
    input logic ckpt_write_done,
    input logic ckpt_write_ok,
    input logic records_done,
    input logic job_failed_end,
    output state_e state,
    output logic desc_fetch,
    output logic [RING_IDX_W-1:0] sq_head,
    output logic started,
    output logic all_idle,
    output logic drain_exit,
    output logic resume_job,
    output logic resume_loaded,
    output logic verify_started,
    output logic table_begun,
    output logic ckpt_passed,
    output logic ckpt_stands,
    output logic loaded_stands,
    output logic ckpt_written,
    output logic ckpt_write_req,
    output logic ckpt_write_clear,
    output logic [63:0] cycles,
    output logic [15:0] resume_tag,
    output logic [7:0] resume_opcode
);

  logic [RING_IDX_W-1:0] sq_mask;
  logic sq_pending;
  logic fetch_idle;
  logic bus_idle;
  logic early_fault;
  logic [3:0] drain_age;
  logic [AXI_ADDR_W-1:0] resume_ckpt_addr;
  logic [AXI_ADDR_W-1:0] resume_src_addr;
  logic ckpt_apart;
  logic counts_asked;

  // Ring masks and occupancy
  assign sq_mask = RING_IDX_W'((17'd1 << csr_sq_size) - 17'd1);
  assign sq_pending = (csr_sq_tail & sq_mask) != sq_head;

  // Fetch while the other units still sweep their tables
  assign desc_fetch = state == S_IDLE && csr_enable && sq_pending && fetch_idle
      && !job_wr_ids_retired;

  // Leave the drain once every unit is idle. A job that never started has used only the read
  // scheduler, the write manager and the checkpoint manager, so it does not wait for the sweeps.
  assign drain_exit = state == S_DRAIN && drain_age[3] && (started ? all_idle : bus_idle)
      && ctrl_idle && !load_pending;

  // A merge that fails after its run-table read began but before its start
  assign early_fault = !started && table_begun && !command_stop && !resume_job;

  // A resume leaves the loaded checkpoint standing when it writes no checkpoint of its own and
  // nothing to the loaded area: it never started, a bad run-table entry on its second walk kept
  // it from writing, or the write of its counts failed in an area apart from the loaded one
  assign loaded_stands = resume_job
      && (!started || table_failed || (counts_asked && !ckpt_written && ckpt_apart));

  // A resume's own area lies apart from the loaded one when neither overlaps the other
  localparam logic [AXI_ADDR_W:0] CkptAreaBytes = (AXI_ADDR_W + 1)'(256 + 8 * 2 ** LEVELS);

  always_ff @(posedge clk) begin
    ckpt_apart <= ({1'b0, resume_ckpt_addr} + CkptAreaBytes <= {1'b0, resume_src_addr})
        || ({1'b0, resume_src_addr} + CkptAreaBytes <= {1'b0, resume_ckpt_addr});
  end

  // Main sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
      sq_head <= '0;
      started <= 1'b0;
      all_idle <= 1'b0;
      fetch_idle <= 1'b0;
      bus_idle <= 1'b0;
      drain_age <= '0;
      ckpt_written <= 1'b0;
      ckpt_stands <= 1'b0;
      counts_asked <= 1'b0;
      resume_job <= 1'b0;
      resume_loaded <= 1'b0;
      ckpt_passed <= 1'b0;
      verify_started <= 1'b0;
      table_begun <= 1'b0;
      ckpt_write_req <= 1'b0;
      ckpt_write_clear <= 1'b0;
      job_start <= 1'b0;
      job_stop <= 1'b0;
      job_flush <= 1'b0;
      csr_job_start <= 1'b0;
      csr_enable_clr <= 1'b0;
      csr_job_good <= 1'b0;
      csr_job_failed <= 1'b0;
      csr_cur_opcode <= '0;
      csr_cur_tag <= '0;
    end else begin
      job_start <= 1'b0;
      job_flush <= 1'b0;
      csr_job_start <= 1'b0;
      csr_enable_clr <= 1'b0;
      csr_job_good <= 1'b0;
      csr_job_failed <= 1'b0;
      ckpt_write_req <= 1'b0;

      all_idle <= job_rd_idle && job_stg_idle && job_tree_idle && job_out_idle && job_wr_idle
          && job_ckpt_idle && job_rf_idle;
      fetch_idle <= job_rd_idle && job_wr_idle;
      bus_idle <= job_rd_idle && job_wr_idle && job_ckpt_idle;
      drain_age <= state == S_DRAIN ? {drain_age[2:0], 1'b1} : '0;

      if (capture && capture_abort) begin
        csr_enable_clr <= 1'b1;
      end
      unique case (state)
        S_IDLE: begin
          if (desc_fetch) begin
            ckpt_written <= 1'b0;
            ckpt_stands <= 1'b0;
            counts_asked <= 1'b0;
            resume_job <= 1'b0;
            resume_loaded <= 1'b0;
            ckpt_passed <= 1'b0;
            verify_started <= 1'b0;
            table_begun <= 1'b0;
            cycles <= '0;
            state <= S_FETCH;
          end
        end

        S_FETCH: begin
          if (ctrl_req_ready) begin
            state <= S_FETCH_WAIT;
          end
        end

        S_FETCH_WAIT: begin
          if (ctrl_rsp_valid) begin
            sq_head <= (sq_head + 1'b1) & sq_mask;
            if (ctrl_rsp_err) begin
              state <= S_DRAIN;
            end else begin
              state <= S_CHECK;
            end
          end
        end

        S_CHECK: begin
          if (!resume_loaded) begin
            csr_cur_opcode <= desc.opcode;
            csr_cur_tag <= desc.tag;
          end
          state <= S_DECIDE;
        end

        // Mark a checked resume ahead of the stop test. A resume stopped during its fetch or
        // while the units sweep their tables must still report that its checkpoint stands.
        S_DECIDE: begin
          if (!resume_loaded && desc.opcode == OP_RESUME && desc_ok) begin
            resume_job <= 1'b1;
            resume_tag <= desc.tag;
            resume_opcode <= desc.opcode;
            resume_ckpt_addr <= desc.ckpt_addr[AXI_ADDR_W-1:0];
            resume_src_addr <= desc.src_addr[AXI_ADDR_W-1:0];
          end
          if (stop_pending || capture) begin
            state <= S_DRAIN;
          end else if (resume_loaded) begin
            state <= S_VERIFY;
          end else if (desc.opcode == OP_RESUME) begin
            if (all_idle) begin
              state <= S_LOAD;
            end
          end else begin
            state <= S_START;
          end
        end

        // Read the whole checkpoint image, then check the descriptor copy
        S_LOAD: begin
          if (stop_pending || capture) begin
            state <= S_DRAIN;
          end else if (ckpt_loaded && ctrl_idle) begin
            resume_loaded <= 1'b1;
            state <= S_CHECK;
          end
        end

        // Walk the run table once to check the counts before any run is loaded
        S_VERIFY: begin
          if (table_start) begin
            verify_started <= 1'b1;
          end
          if (stop_pending || capture) begin
            state <= S_DRAIN;
          end else if (verify_end) begin
            ckpt_passed <= 1'b1;
            state <= S_START;
          end
        end

        // all_idle shows the read scheduler two cycles late, so the start also waits until no
        // control read is counted from its raise on. A merge that fails here drains without a
        // start. A resume is still started and stopped, so its checkpoint keeps the loaded counts.
        S_START: begin
          if (table_start) begin
            table_begun <= 1'b1;
          end
          if (stop_pending && (!table_begun || command_stop || !resume_job)) begin
            state <= S_DRAIN;
          end else if (all_idle && ctrl_idle && !capture) begin
            job_start <= 1'b1;
            csr_job_start <= 1'b1;
            started <= 1'b1;
            state <= S_RUN;
          end
        end

        S_RUN: begin
          if (stop_pending) begin
            job_stop <= 1'b1;
            state <= S_DRAIN;
          end else if (!capture && out_done_late && ctrl_idle
              && (runform || (loads_done && table_done))) begin
            state <= S_COMPARE;
          end
        end

        // Stay at least four cycles, so the units see stop before idle is trusted and a
        // late read-fault report still arrives. Every control read in flight must return first,
        // because its tag is reused by the next job.
        S_DRAIN: begin
          if (drain_exit) begin
            if (started && !table_failed) begin
              ckpt_write_req <= 1'b1;
              ckpt_write_clear <= 1'b0;
              counts_asked <= 1'b1;
              state <= S_CKPT;
            end else if (early_fault && !table_failed) begin
              // A cleared checkpoint is the image of a merge stopped at its start
              ckpt_write_req <= 1'b1;
              ckpt_write_clear <= 1'b1;
              state <= S_CKPT;
            end else begin
              state <= S_RECORD;
            end
          end
        end

        S_COMPARE: begin
          state <= S_VERDICT;
        end

        S_VERDICT: begin
          if (verdict_bad) begin
            ckpt_write_req <= 1'b1;
            ckpt_write_clear <= 1'b1;
            state <= S_CKPT;
          end else begin
            state <= runform ? S_TABLE : S_RECORD;
          end
        end

        // A failed run-table write still leaves every tile committed, so it checkpoints them
        S_TABLE: begin
          if (table_done_rf && table_err) begin
            ckpt_write_req <= 1'b1;
            ckpt_write_clear <= 1'b0;
            counts_asked <= 1'b1;
            state <= S_CKPT;
          end else if (table_done_rf) begin
            state <= S_RECORD;
          end
        end

        S_CKPT: begin
          if (ckpt_write_done) begin
            ckpt_written <= ckpt_write_ok;
            state <= S_RECORD;
          end
        end

        S_RECORD: begin
          ckpt_stands <= loaded_stands;
          if (records_done) begin
            csr_job_good <= !job_failed_end;
            csr_job_failed <= job_failed_end;
            job_flush <= 1'b1;
            state <= S_FLUSH;
          end
        end

        S_FLUSH: begin
          job_stop <= 1'b0;
          started <= 1'b0;
          csr_cur_opcode <= '0;
          csr_cur_tag <= '0;
          state <= S_IDLE;
        end

        default: state <= S_IDLE;
      endcase

      if (state != S_IDLE) begin
        cycles <= cycles + 64'd1;
      end
    end
  end

  // Load the job configuration. The timeout is taken when the descriptor read is raised,
  // because that read is already timed with it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_cfg <= '0;
      job_cfg.timeout <= TIMEOUT_RESET;
    end else begin
      if (desc_fetch) begin
        job_cfg.timeout <= csr_timeout;
      end
      if (state == S_DECIDE) begin
        job_cfg.opcode <= desc.opcode;
        job_cfg.esz <= desc.entry_size[1:0];
        job_cfg.tag <= desc.tag;
        job_cfg.num_runs <= desc.opcode == OP_RUNFORM ? 13'(2 ** LEVELS) : desc.num_runs[12:0];
        job_cfg.num_cols <= desc.num_cols[2:0];
        job_cfg.cols <= desc.cols;
        job_cfg.src_addr <= desc.src_addr[AXI_ADDR_W-1:0];
        job_cfg.out_addr <= desc.out_addr[AXI_ADDR_W-1:0];
        job_cfg.ckpt_addr <= resume_loaded ? resume_ckpt_addr : desc.ckpt_addr[AXI_ADDR_W-1:0];
        job_cfg.num_entries <= desc.num_entries[39:0];
        job_cfg.table_out_addr <= desc.table_out_addr[AXI_ADDR_W-1:0];
      end
    end
  end

endmodule
