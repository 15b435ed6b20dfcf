// Control reads for the job engine

module ibs_read_ctrl
  import ibs_pkg::*;
  import ibs_read_pkg::*;
#(
    localparam int unsigned SLOTS  = CTRL_TAGS,
    localparam int unsigned SLOT_W = CTRL_TAG_W
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       stop,
    input  logic      [          31:0] timeout,
    input  logic                       req_valid,
    output logic                       req_ready,
    input  logic      [    LINE_W-1:0] req_line,
    input  logic      [           2:0] req_beats,
    input  logic      [    SLOT_W-1:0] req_tag,
    output logic                       rsp_valid,
    output logic      [AXI_DATA_W-1:0] rsp_data,
    output logic                       rsp_last,
    output logic                       rsp_err,
    output logic      [    SLOT_W-1:0] rsp_tag,
    output logic                       send,
    output logic      [    LINE_W-1:0] send_line,
    output logic      [           1:0] send_len,
    output logic                       send_retry,
    output logic      [    SLOT_W-1:0] send_slot,
    input  logic                       sent,
    input  logic      [  AXI_ID_W-1:0] sent_id,
    input  logic                       fired,
    input  logic      [    SLOT_W-1:0] fired_slot,
    input  logic                       ended,
    input  logic      [    SLOT_W-1:0] ended_slot,
    input  logic                       beat_valid,
    input  logic      [    SLOT_W-1:0] beat_slot,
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
    SLOT_FREE = 3'd0,
    SLOT_SEND = 3'd1,
    SLOT_WAIT = 3'd2,
    SLOT_DONE = 3'd3,
    SLOT_FAIL = 3'd4
  } slot_state_e;

  typedef logic [SLOTS-1:0] slot_mask_t;

  // Per-slot request state
  slot_state_e state[SLOTS];
  logic [LINE_W-1:0] line[SLOTS];
  logic [1:0] len[SLOTS];
  logic [SLOT_W-1:0] tag[SLOTS];
  logic [1:0] attempt[SLOTS];
  logic [AXI_ID_W-1:0] slot_id[SLOTS];
  logic [TIME_W-1:0] fire_time[SLOTS];
  slot_mask_t on_bus;

  // Request order
  logic [SLOT_W:0] head;
  logic [SLOT_W:0] tail;
  logic [SLOT_W-1:0] head_slot;
  logic [SLOT_W-1:0] tail_slot;
  logic take;

  // Send pick
  slot_mask_t send_mask;
  logic pick_valid;
  logic [SLOT_W-1:0] pick_slot;

  // Attempt end
  logic finish;
  logic retry;
  logic finish_fail;

  // Timeout sweep
  logic [TIME_W-1:0] now;
  logic [SLOT_W-1:0] sweep_slot;
  logic age_valid;
  logic [SLOT_W-1:0] age_slot;
  logic [TIME_W-1:0] age;

  // Response replay
  logic [1:0] ptr;
  logic out_valid;
  logic out_last;
  logic out_err;
  logic [SLOT_W-1:0] out_tag;

  assign head_slot = head[SLOT_W-1:0];
  assign tail_slot = tail[SLOT_W-1:0];
  assign req_ready = !stop && (head ^ tail) != {1'b1, SLOT_W'(0)};
  assign take = req_valid && req_ready;
  assign idle = head == tail && !rsp_valid;

  // Pick the lowest slot that needs an AR, other than the one on offer
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      send_mask[i] = state[i] == SLOT_SEND && !(send && send_slot == SLOT_W'(i));
    end
    pick_valid = 1'b0;
    pick_slot  = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (send_mask[i]) begin
        pick_valid = 1'b1;
        pick_slot  = SLOT_W'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      send <= 1'b0;
    end else if (!send || sent) begin
      send <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!send || sent) begin
      send_slot <= pick_slot;
    end
  end

  assign send_line = line[send_slot];
  assign send_len = len[send_slot];
  assign send_retry = attempt[send_slot] != '0;

  // Decide the outcome of an attempt at its last beat
  assign finish = beat_valid && beat_last && state[beat_slot] == SLOT_WAIT;
  assign retry = finish && beat_outcome == OUT_SLVERR && !stop &&
      attempt[beat_slot] < 2'(RD_RETRIES);
  assign finish_fail = finish && beat_outcome != OUT_OKAY && !retry;
  assign slverr = finish && beat_outcome == OUT_SLVERR;
  assign decerr = finish && beat_outcome == OUT_DECERR;

  // Age one slot per cycle, then compare in the next
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
      sweep_slot <= '0;
      age_valid <= 1'b0;
    end else begin
      now <= now + 1'b1;
      sweep_slot <= sweep_slot + 1'b1;
      age_valid <= on_bus[sweep_slot] && state[sweep_slot] == SLOT_WAIT;
    end
  end

  always_ff @(posedge clk) begin
    age_slot <= sweep_slot;
    age <= now - fire_time[sweep_slot];
  end

  // The slot must still be on the bus, because its RLAST may have passed since the age was taken.
  assign expired = age_valid && on_bus[age_slot] && state[age_slot] == SLOT_WAIT &&
      timeout != '0 && age > TIME_W'(timeout);
  assign id = slot_id[age_slot];

  assign fail = expired || (finish_fail && !(beat_outcome == OUT_SLVERR && stop));
  assign fail_code = expired ? ERR_RD_TIMEOUT :
      beat_outcome == OUT_DECERR ? ERR_RD_DECERR : ERR_RD_SLVERR;

  // Slot state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < SLOTS; i++) begin
        state[i] <= SLOT_FREE;
      end
      on_bus <= '0;
    end else begin
      if (out_valid && out_last) begin
        state[head_slot] <= SLOT_FREE;
      end
      if (take) begin
        state[tail_slot] <= SLOT_SEND;
      end
      if (sent) begin
        state[send_slot] <= SLOT_WAIT;
      end
      if (fired) begin
        on_bus[fired_slot] <= 1'b1;
      end
      if (ended) begin
        on_bus[ended_slot] <= 1'b0;
      end
      if (finish) begin
        if (beat_outcome == OUT_OKAY) begin
          state[beat_slot] <= SLOT_DONE;
        end else if (retry) begin
          state[beat_slot] <= SLOT_SEND;
        end else begin
          state[beat_slot] <= SLOT_FAIL;
        end
      end
      if (expired) begin
        state[age_slot]  <= SLOT_FAIL;
        on_bus[age_slot] <= 1'b0;
      end
      if (stop) begin
        for (int i = 0; i < SLOTS; i++) begin
          if (state[i] == SLOT_SEND) begin
            state[i] <= SLOT_FAIL;
          end
        end
      end
    end
  end

  // Request fields, attempts and issue times
  always_ff @(posedge clk) begin
    if (take) begin
      line[tail_slot] <= req_line;
      len[tail_slot] <= 2'(req_beats - 3'd1);
      tag[tail_slot] <= req_tag;
      attempt[tail_slot] <= '0;
    end
    if (retry) begin
      attempt[beat_slot] <= attempt[beat_slot] + 1'b1;
    end
    // Replay as many beats as were returned
    if (finish && beat_outcome == OUT_OKAY) begin
      len[beat_slot] <= beat_num;
    end
    if (sent) begin
      slot_id[send_slot] <= sent_id;
    end
    if (fired) begin
      fire_time[fired_slot] <= now;
    end
  end

  // Beats of every read, SLOTS x 4 lines
  ibs_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(SLOTS * 4)
  ) u_held (
      .clk  (clk),
      .we   (beat_valid && state[beat_slot] == SLOT_WAIT),
      .waddr({beat_slot, beat_num}),
      .wdata(beat_data),
      .re   (out_valid),
      .raddr({head_slot, ptr}),
      .rdata(rsp_data)
  );

  // Replay the oldest read once it is done or has failed
  always_comb begin
    out_valid = 1'b0;
    out_last  = 1'b0;
    out_err   = 1'b0;
    out_tag   = tag[head_slot];
    if (head != tail) begin
      if (state[head_slot] == SLOT_DONE) begin
        out_valid = 1'b1;
        out_last  = ptr == len[head_slot];
      end else if (state[head_slot] == SLOT_FAIL) begin
        out_valid = 1'b1;
        out_last  = 1'b1;
        out_err   = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      ptr <= '0;
      rsp_valid <= 1'b0;
    end else begin
      if (take) begin
        tail <= tail + 1'b1;
      end
      if (out_valid && out_last) begin
        head <= head + 1'b1;
        ptr  <= '0;
      end else if (out_valid) begin
        ptr <= ptr + 1'b1;
      end
      rsp_valid <= out_valid;
    end
  end

  always_ff @(posedge clk) begin
    rsp_last <= out_last;
    rsp_err  <= out_err;
    rsp_tag  <= out_tag;
  end

endmodule
