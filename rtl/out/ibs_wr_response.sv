// Write responses and write IDs

module ibs_wr_response #(
    parameter  int unsigned PAYLOAD_W = 1,
    localparam int unsigned TRACK_W   = $clog2(ibs_pkg::WR_OUTSTANDING) + 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [                 31:0] now,
    input  logic [                 31:0] timeout,
    input  logic                         aw_fire,
    input  logic                         aw_pending,
    input  logic [ibs_pkg::AXI_ID_W-1:0] aw_id,
    input  logic                         aw_record,
    input  logic [        PAYLOAD_W-1:0] aw_payload,
    input  logic [ibs_pkg::AXI_ID_W-1:0] bid,
    input  logic [                  1:0] bresp,
    input  logic                         bvalid,
    output logic [ ibs_pkg::WR_ID_W-1:0] cur_id,
    output logic                         sink,
    output logic                         retire,
    output logic                         retire_okay,
    output logic                         retire_lost,
    output logic [        PAYLOAD_W-1:0] head_payload,
    output logic                         expire,
    output logic                         expire_record,
    output logic                         flushing,
    output logic [          TRACK_W-1:0] outstanding,
    output logic                         b_stray
);
  import ibs_pkg::*;

  localparam int unsigned OWED_W = $clog2(WR_OUTSTANDING) + 1;

  logic b_valid;
  logic [AXI_ID_W-1:0] b_id;
  logic [1:0] b_resp;
  logic b_known;
  logic b_current;
  logic b_late;
  logic [WR_IDS-1:0] retired;
  logic [WR_IDS-1:0][OWED_W-1:0] owed;
  logic [WR_IDS-1:0] free_ids;
  logic [WR_ID_W-1:0] free_id;
  logic flush_done;

  // Register the B channel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else begin
      b_valid <= bvalid;
    end
  end

  always_ff @(posedge clk) begin
    b_id   <= bid;
    b_resp <= bresp;
  end

  // Sort each B by its ID: the current ID's queue, a retired ID's late answer, or stray
  assign b_known = 32'(b_id) < WR_IDS && owed[WR_ID_W'(b_id)] != '0;
  assign b_current = b_valid && b_known && WR_ID_W'(b_id) == cur_id && !retired[cur_id];
  assign b_late = b_valid && b_known && retired[WR_ID_W'(b_id)];
  assign b_stray = b_valid && !b_current;

  ibs_wr_track #(
      .PAYLOAD_W(PAYLOAD_W)
  ) u_track (
      .clk             (clk),
      .rst_n           (rst_n),
      .now             (now),
      .timeout         (timeout),
      .push            (aw_fire),
      .push_payload    (aw_payload),
      .push_record     (aw_record),
      .b_valid         (b_current),
      .b_okay          (b_resp == RESP_OKAY),
      .aw_pending      (aw_pending),
      .retire_valid    (retire),
      .retire_okay     (retire_okay),
      .retire_lost     (retire_lost),
      .head_payload    (head_payload),
      .timed_out       (expire),
      .timed_out_record(expire_record),
      .flushing        (flushing),
      .flush_done      (flush_done),
      .outstanding     (outstanding)
  );

  // Count the bursts each ID still owes a B
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      for (int i = 0; i < WR_IDS; i++) begin
        owed[i] <= owed[i] + OWED_W'(aw_fire && aw_id == AXI_ID_W'(i))
            - OWED_W'((b_current || b_late) && b_id == AXI_ID_W'(i));
      end
    end
  end

  // Retire the current ID on a time-out and take it back once every burst on it is answered
  always_comb begin
    for (int i = 0; i < WR_IDS; i++) begin
      free_ids[i] = !retired[i] || (owed[i] == '0 && !(aw_pending && cur_id == WR_ID_W'(i)));
    end
    free_id = '0;
    for (int i = WR_IDS - 1; i >= 0; i--) begin
      if (free_ids[i]) begin
        free_id = WR_ID_W'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retired <= '0;
      cur_id <= '0;
      sink <= 1'b0;
    end else begin
      for (int i = 0; i < WR_IDS; i++) begin
        if (retired[i] && owed[i] == '0 && !(flushing && cur_id == WR_ID_W'(i)) && !sink) begin
          retired[i] <= 1'b0;
        end
      end
      if (expire) begin
        retired[cur_id] <= 1'b1;
      end
      if (flush_done) begin
        cur_id <= free_id;
        sink   <= sink || free_ids == '0;
      end
    end
  end

endmodule
