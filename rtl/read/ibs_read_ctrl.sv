// Control reads for the job engine

module ibs_read_ctrl
  import ibs_pkg::*;
  import ibs_read_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       stop,
    input  logic      [          31:0] timeout,
    input  logic                       req_valid,
    output logic                       req_ready,
    input  logic      [    LINE_W-1:0] req_line,
    input  logic      [           2:0] req_beats,
    output logic                       rsp_valid,
    output logic      [AXI_DATA_W-1:0] rsp_data,
    output logic                       rsp_last,
    output logic                       rsp_err,
    output logic                       send,
    output logic      [    LINE_W-1:0] send_line,
    output logic      [           1:0] send_len,
    output logic                       send_retry,
    input  logic                       sent,
    input  logic      [  AXI_ID_W-1:0] sent_id,
    input  logic                       fired,
    input  logic                       beat_valid,
    input  logic      [           1:0] beat_num,
    input  logic      [AXI_DATA_W-1:0] beat_data,
    input  logic                       beat_last,
    input  outcome_e                   beat_outcome,
    output logic      [  AXI_ID_W-1:0] id,
    output logic                       expired,
    output logic                       fail,
    output err_code_e                  fail_code,
    output logic                       slverr,
    output logic                       decerr,
    output logic                       idle
);

  typedef enum logic [2:0] {
    CTRL_IDLE   = 3'd0,
    CTRL_SEND   = 3'd1,
    CTRL_WAIT   = 3'd2,
    CTRL_REPLAY = 3'd3,
    CTRL_FAIL   = 3'd4
  } ctrl_state_e;

  ctrl_state_e state;
  logic [1:0] attempt;
  logic [TIME_W-1:0] age;
  logic [AXI_DATA_W-1:0] held[4];
  logic [1:0] last_beat;
  logic [1:0] ptr;
  logic take;
  logic finish;
  logic retry;

  assign req_ready = state == CTRL_IDLE && !stop;
  assign take = req_valid && req_ready;
  assign send = state == CTRL_SEND;
  assign send_retry = attempt != '0;
  assign idle = state == CTRL_IDLE;

  // End of an attempt and what follows it
  assign finish = beat_valid && beat_last && state == CTRL_WAIT;
  assign retry = finish && beat_outcome == OUT_SLVERR && !stop && attempt < 2'(RD_RETRIES);
  assign expired = state == CTRL_WAIT && timeout != '0 && age > TIME_W'(timeout);
  assign fail = expired ||
      (finish && beat_outcome != OUT_OKAY && !retry && !(beat_outcome == OUT_SLVERR && stop));
  assign fail_code = expired ? ERR_RD_TIMEOUT :
      beat_outcome == OUT_DECERR ? ERR_RD_DECERR : ERR_RD_SLVERR;
  assign slverr = finish && beat_outcome == OUT_SLVERR;
  assign decerr = finish && beat_outcome == OUT_DECERR;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CTRL_IDLE;
    end else begin
      case (state)
        CTRL_IDLE: begin
          if (take) begin
            state <= CTRL_SEND;
          end
        end
        CTRL_SEND: begin
          if (stop) begin
            state <= CTRL_FAIL;
          end else if (sent) begin
            state <= CTRL_WAIT;
          end
        end
        CTRL_WAIT: begin
          if (expired) begin
            state <= CTRL_FAIL;
          end else if (finish) begin
            if (beat_outcome == OUT_OKAY) begin
              state <= CTRL_REPLAY;
            end else if (retry) begin
              state <= CTRL_SEND;
            end else begin
              state <= CTRL_FAIL;
            end
          end
        end
        CTRL_REPLAY: begin
          if (ptr == last_beat) begin
            state <= CTRL_IDLE;
          end
        end
        default: state <= CTRL_IDLE;
      endcase
    end
  end

  // Request, attempt and beat buffer
  always_ff @(posedge clk) begin
    if (take) begin
      send_line <= req_line;
      send_len  <= 2'(req_beats - 3'd1);
      attempt   <= '0;
    end else if (retry) begin
      attempt <= attempt + 1'b1;
    end
    if (sent) begin
      id <= sent_id;
    end
    if (fired) begin
      age <= '0;
    end else begin
      age <= age + 1'b1;
    end
    if (beat_valid && state == CTRL_WAIT) begin
      held[beat_num] <= beat_data;
      last_beat <= beat_num;
      ptr <= '0;
    end else if (state == CTRL_REPLAY) begin
      ptr <= ptr + 1'b1;
    end
  end

  // Return the beats in order once the attempt is good
  assign rsp_valid = state == CTRL_REPLAY || state == CTRL_FAIL;
  assign rsp_data  = held[ptr];
  assign rsp_last  = state == CTRL_FAIL || ptr == last_beat;
  assign rsp_err   = state == CTRL_FAIL;

endmodule
