// Job stop reason and verdict

module ibs_job_fault
  import ibs_pkg::*;
  import ibs_job_pkg::*;
#(
    parameter int unsigned LEVELS = 12
) (
    input logic   clk,
    input logic   rst_n,
    input state_e state,

    // Unit reports
    ibs_err_if.dst err_rd,
    ibs_err_if.dst err_stg,
    ibs_err_if.dst err_tree,
    ibs_err_if.dst err_out,
    ibs_err_if.dst err_int,
    ibs_err_if.dst err_wr,
    ibs_err_if.dst err_ckpt,
    ibs_err_if.dst err_rf,

    // Engine's own checks and commands
    input logic desc_ok,
    input logic [7:0] opcode,
    input logic resume_loaded,
    input logic resume_header_bad,
    input logic run_bad,
    input logic [LEVELS:0] run_bad_index,
    input logic verify_end,
    input logic counts_ok,
    input logic abort,
    input logic preempt,
    input logic out_done,
    input logic ctrl_fail,
    input logic drain_exit,
    input logic table_fail,

    // End-of-job totals
    input logic [CNT_W-1:0] in_count,
    input logic [CRC_W-1:0] in_sum,
    input logic [CNT_W-1:0] out_count,
    input logic [CRC_W-1:0] out_sum,

    // Stop timing
    input logic axi_response,
    input logic records_done,
    output logic ckpt_cycles_valid,
    output logic [31:0] ckpt_cycles,

    output reason_t reason,
    output logic stop_pending,
    output logic capture,
    output logic capture_abort,
    output logic table_failed,
    output logic out_done_late,
    output logic verdict_bad
);

  localparam int unsigned ERR_PORTS = 8;
  localparam int unsigned ERR_PICK = 8;

  err_t err_in[ERR_PORTS];
  err_t err_q[ERR_PORTS];
  err_t err_padded[ERR_PICK];
  err_t pair_pick[ERR_PICK/2];
  err_t pair_join[ERR_PICK/4];
  err_t err_pick;
  err_t err_first;
  reason_t own_event;
  logic read_failed;
  logic cmd_window;
  logic err_window;
  logic [1:0] out_done_q;
  logic count_eq;
  logic sum_eq;
  logic stop_timing;
  logic [31:0] stop_cycles;
  logic timed_out;

  // Gather error reports
  assign err_in[0] = err_rd.err;
  assign err_in[1] = err_stg.err;
  assign err_in[2] = err_tree.err;
  assign err_in[3] = err_out.err;
  assign err_in[4] = err_wr.err;
  assign err_in[5] = err_int.err;
  assign err_in[6] = err_ckpt.err;
  assign err_in[7] = err_rf.err;

  always_ff @(posedge clk) begin
    for (int i = 0; i < ERR_PORTS; i++) begin
      if (!rst_n) begin
        err_q[i] <= '0;
      end else begin
        err_q[i] <= err_in[i];
      end
    end
  end

  // Pick the lowest unit code over two register stages
  always_comb begin
    for (int i = 0; i < ERR_PICK; i++) begin
      err_padded[i] = i < ERR_PORTS ? err_q[i] : '0;
    end
    for (int i = 0; i < ERR_PICK / 2; i++) begin
      if (err_padded[2*i].valid && (!err_padded[2*i+1].valid
          || err_padded[2*i].unit <= err_padded[2*i+1].unit)) begin
        pair_pick[i] = err_padded[2*i];
      end else begin
        pair_pick[i] = err_padded[2*i+1];
      end
    end
    for (int i = 0; i < ERR_PICK / 4; i++) begin
      if (pair_pick[2*i].valid && (!pair_pick[2*i+1].valid
          || pair_pick[2*i].unit <= pair_pick[2*i+1].unit)) begin
        pair_join[i] = pair_pick[2*i];
      end else begin
        pair_join[i] = pair_pick[2*i+1];
      end
    end
    if (pair_join[0].valid && (!pair_join[1].valid || pair_join[0].unit <= pair_join[1].unit)) begin
      err_pick = pair_join[0];
    end else begin
      err_pick = pair_join[1];
    end
  end

  // Own faults and commands, unit 1 beats every other unit
  always_comb begin
    own_event = '0;
    capture_abort = 1'b0;
    if (state == S_DECIDE && !resume_loaded && !desc_ok) begin
      own_event = '{1'b1, ST_FAILED, UNIT_JOB, ERR_DESC_BAD, 32'd0, 32'd0};
    end else if (state == S_DECIDE && resume_loaded && resume_header_bad) begin
      own_event = '{1'b1, ST_FAILED, UNIT_JOB, ERR_CKPT_BAD, 32'd0, 32'd0};
    end else if (state == S_DECIDE && !(opcode inside {OP_MERGE, OP_RUNFORM, OP_RESUME})) begin
      own_event = '{1'b1, ST_FAILED, UNIT_JOB, ERR_UNSUPPORTED, 32'd0, 32'd0};
    end else if (state inside {S_RUN, S_VERIFY} && !stop_pending && run_bad) begin
      own_event = '{1'b1, ST_FAILED, UNIT_JOB, ERR_RUN_BAD, 32'(run_bad_index), 32'd0};
    end else if (verify_end && !stop_pending && !counts_ok) begin
      own_event = '{1'b1, ST_FAILED, UNIT_JOB, ERR_CKPT_BAD, 32'd0, 32'd0};
    end else if (cmd_window && abort) begin
      own_event = '{1'b1, ST_ABORTED, UNIT_JOB, ERR_ABORTED, 32'd0, 32'd0};
      capture_abort = 1'b1;
    end else if (cmd_window && preempt) begin
      own_event = '{1'b1, ST_PREEMPTED, UNIT_JOB, ERR_PREEMPTED, 32'd0, 32'd0};
    end
  end

  // Commands count until the last output burst is acknowledged. Errors are compared with
  // out_done delayed by the same two register stages as the reports.
  assign stop_pending = reason.valid || read_failed;
  assign cmd_window = !stop_pending && !out_done
      && state inside {S_FETCH, S_FETCH_WAIT, S_CHECK, S_DECIDE, S_LOAD, S_VERIFY, S_START, S_RUN};
  assign err_window = !reason.valid
      && ((state inside {S_FETCH, S_FETCH_WAIT, S_CHECK, S_DECIDE, S_LOAD, S_VERIFY, S_START, S_RUN}
          && !out_done_q[1])
          || state == S_DRAIN);
  assign capture = !reason.valid && (own_event.valid || (err_window && err_first.valid));
  assign out_done_late = out_done_q[1];
  assign verdict_bad = !count_eq || !sum_eq;

  // Keep the first stop reason
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reason <= '0;
      read_failed <= 1'b0;
      table_failed <= 1'b0;
      out_done_q <= '0;
      err_first <= '0;
    end else begin
      out_done_q <= {out_done_q[0], out_done};
      err_first  <= err_pick;

      if (capture) begin
        reason <= own_event.valid ? own_event : '{
            1'b1,
            ST_FAILED,
            err_first.unit,
            err_first.code,
            err_first.run,
            err_first.offset
        };
      end
      if (capture && own_event.valid && own_event.code == ERR_RUN_BAD) begin
        table_failed <= 1'b1;
      end
      if (ctrl_fail && state inside {S_RUN, S_LOAD, S_VERIFY, S_FETCH_WAIT, S_START}) begin
        read_failed <= 1'b1;
      end

      unique case (state)
        S_DRAIN: begin
          if (drain_exit && !reason.valid && !capture) begin
            reason <= '{1'b1, ST_FAILED, UNIT_READ, ERR_NONE, 32'd0, 32'd0};
          end
        end

        S_VERDICT: begin
          if (!count_eq) begin
            reason <= '{1'b1, ST_FAILED, UNIT_INTEGRITY, ERR_COUNT, 32'd0, 32'd0};
          end else if (!sum_eq) begin
            reason <= '{1'b1, ST_FAILED, UNIT_INTEGRITY, ERR_CHECKSUM, 32'd0, 32'd0};
          end
        end

        S_TABLE: begin
          if (table_fail) begin
            reason <= '{1'b1, ST_FAILED, UNIT_WRITE, ERR_WR_RESP, 32'd0, 32'd0};
          end
        end

        S_FLUSH: begin
          read_failed <= 1'b0;
          table_failed <= 1'b0;
          reason <= '0;
        end

        default: begin
        end
      endcase
    end
  end

  // Compare the end-of-job totals
  always_ff @(posedge clk) begin
    if (state == S_COMPARE) begin
      count_eq <= in_count == out_count;
      sum_eq   <= in_sum == out_sum;
    end
  end

  // A read or write time-out ends the wait for its response, so it restarts the stop timer
  // like a response
  assign timed_out = (err_q[0].valid && err_q[0].code == ERR_RD_TIMEOUT)
      || (err_q[4].valid && err_q[4].code == ERR_WR_TIMEOUT);

  // Time a stop from the last AXI response of the job to its last record. The
  // checkpoint and record responses are the engine's own, so they do not restart it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_timing <= 1'b0;
      stop_cycles <= '0;
      ckpt_cycles_valid <= 1'b0;
    end else begin
      ckpt_cycles_valid <= 1'b0;
      if ((axi_response || timed_out) && !(state inside {S_CKPT, S_RECORD})) begin
        stop_cycles <= '0;
      end else begin
        stop_cycles <= stop_cycles + 32'd1;
      end
      if (state == S_DRAIN) begin
        stop_timing <= 1'b1;
      end
      if (state == S_RECORD && records_done) begin
        stop_timing <= 1'b0;
        ckpt_cycles_valid <= stop_timing;
        ckpt_cycles <= stop_cycles + 32'd1;
      end
    end
  end

endmodule
