// Read fault and event reporting

module ibs_read_report
  import ibs_pkg::*;
  import ibs_read_pkg::*;
#(
    parameter int unsigned LEVELS = 12
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start,
    input  logic                      stop,
    input  logic                      flush,
    input  logic                      done_live,
    input  outcome_e                  done_outcome,
    input  logic      [MAX_RUN_W-1:0] done_run,
    input  logic      [RUN_LEN_W-1:0] done_offset,
    input  logic                      retry_push,
    input  logic                      look_timeout,
    input  logic                      look_corr,
    input  logic                      look_uncorr,
    input  logic      [MAX_RUN_W-1:0] look_run,
    input  logic      [RUN_LEN_W-1:0] look_offset,
    input  logic                      ctrl_fail,
    input  err_code_e                 ctrl_fail_code,
    input  logic                      ctrl_slverr,
    input  logic                      ctrl_decerr,
    input  logic                      ctrl_expired,
    input  logic                      issue_corr,
    input  logic                      issue_uncorr,
    input  logic      [   LEVELS-1:0] issue_run,
    input  logic                      info_corr,
    input  logic                      info_uncorr,
    input  logic                      sum_bad,
    input  logic      [MAX_RUN_W-1:0] bad_run,
    input  logic                      time_bad,
    input  logic      [MAX_RUN_W-1:0] time_bad_run,
    input  logic                      expire_chunk,
    input  logic                      accepted,
    input  logic                      stray,
    input  logic                      retry_fired,
    output err_t                      err,
    output logic                      job_failed,
    output evt_t                      evt
);

  err_t err_next;
  evt_t evt_next;

  // Report the fault with the highest priority this cycle
  always_comb begin
    err_next = '0;
    if (done_live &&
        (done_outcome == OUT_DECERR || (done_outcome == OUT_SLVERR && !retry_push && !stop))) begin
      err_next.valid = 1'b1;
      err_next.code = done_outcome == OUT_DECERR ? ERR_RD_DECERR : ERR_RD_SLVERR;
      err_next.run = 32'(done_run);
      err_next.offset = 32'(done_offset);
    end else if (look_timeout) begin
      err_next.valid = 1'b1;
      err_next.code = ERR_RD_TIMEOUT;
      err_next.run = 32'(look_run);
      err_next.offset = 32'(look_offset);
    end else if (ctrl_fail) begin
      err_next.valid = 1'b1;
      err_next.code  = ctrl_fail_code;
    end else if (issue_uncorr) begin
      err_next.valid = 1'b1;
      err_next.code  = ERR_STATE_ECC;
      err_next.run   = 32'(issue_run);
    end else if (info_uncorr || sum_bad) begin
      err_next.valid = 1'b1;
      err_next.code  = ERR_STATE_ECC;
      err_next.run   = 32'(bad_run);
    end else if (look_uncorr) begin
      err_next.valid = 1'b1;
      err_next.code  = ERR_STATE_ECC;
      err_next.run   = 32'(look_run);
    end else if (time_bad) begin
      err_next.valid = 1'b1;
      err_next.code  = ERR_STATE_ECC;
      err_next.run   = 32'(time_bad_run);
    end
    if (err_next.valid) begin
      err_next.unit = UNIT_READ;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err <= '0;
    end else begin
      err <= err_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start || flush) begin
      job_failed <= 1'b0;
    end else if (err_next.valid) begin
      job_failed <= 1'b1;
    end
  end

  // Counter events
  always_comb begin
    evt_next = '0;
    evt_next.rd_beat = accepted;
    evt_next.rd_stray = stray;
    evt_next.rd_retry = retry_fired;
    evt_next.rd_slverr = (done_live && done_outcome == OUT_SLVERR) || ctrl_slverr;
    evt_next.rd_decerr = (done_live && done_outcome == OUT_DECERR) || ctrl_decerr;
    evt_next.rd_timeout = expire_chunk || ctrl_expired;
    evt_next.state_corr = issue_corr || info_corr || look_corr;
    evt_next.state_uncorr = issue_uncorr || info_uncorr || sum_bad || look_uncorr || time_bad;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt <= '0;
    end else begin
      evt <= evt_next;
    end
  end

endmodule
