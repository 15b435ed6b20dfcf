// Issue-order write tracker for the current AWID

module ibs_wr_track #(
    parameter int unsigned PAYLOAD_W = 1,
    parameter int unsigned DEPTH = ibs_pkg::WR_OUTSTANDING,
    localparam int unsigned PTR_W = $clog2(DEPTH) + 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [         31:0] now,
    input  logic [         31:0] timeout,
    input  logic                 push,
    input  logic [PAYLOAD_W-1:0] push_payload,
    input  logic                 push_record,
    input  logic                 b_valid,
    input  logic                 b_okay,
    input  logic                 aw_pending,
    output logic                 retire_valid,
    output logic                 retire_okay,
    output logic                 retire_lost,
    output logic [PAYLOAD_W-1:0] head_payload,
    output logic                 timed_out,
    output logic                 timed_out_record,
    output logic                 flushing,
    output logic                 flush_done,
    output logic [    PTR_W-1:0] outstanding
);

  localparam int unsigned IDX_W = PTR_W - 1;

  typedef struct packed {
    logic record;
    logic [31:0] issued;
  } stamp_t;

  // Pointers carry a wrap bit, so head == tail means empty
  logic [PTR_W-1:0] head;
  logic [PTR_W-1:0] tail;
  logic match;
  logic give_up;
  logic pop;
  stamp_t stamp;
  logic [PTR_W-1:0] read_tag;
  logic read_live;
  logic [PTR_W-1:0] age_tag;
  logic age_live;
  logic age_record;
  logic [31:0] age;
  logic expire;

  assign outstanding = tail - head;

  // Match a B against the oldest burst, or give bursts up one per cycle after a time-out
  assign match = b_valid && head != tail && !flushing;
  assign give_up = flushing && head != tail;
  assign pop = match || give_up;

  // Time out the oldest burst unless its B lands in the same cycle
  assign expire = age_live && age_tag == head && !match && !flushing && timeout != '0
      && age >= timeout;
  assign timed_out = expire;
  assign timed_out_record = expire && age_record;

  // The flush ends once the queue is empty and the AW on the bus has been taken
  assign flush_done = flushing && head == tail && !push && !aw_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      flushing <= 1'b0;
    end else begin
      if (push) begin
        tail <= tail + 1'b1;
      end
      if (pop) begin
        head <= head + 1'b1;
      end
      if (expire) begin
        flushing <= 1'b1;
      end else if (flush_done) begin
        flushing <= 1'b0;
      end
    end
  end

  // Issue times, read at the oldest burst
  ibs_ram_1r1w #(
      .WIDTH($bits(stamp_t)),
      .DEPTH(DEPTH)
  ) u_time (
      .clk  (clk),
      .we   (push),
      .waddr(tail[IDX_W-1:0]),
      .wdata({push_record, now}),
      .re   (1'b1),
      .raddr(head[IDX_W-1:0]),
      .rdata(stamp)
  );

  // Age the oldest burst over two stages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_live <= 1'b0;
      age_live  <= 1'b0;
    end else begin
      read_live <= head != tail;
      age_live  <= read_live;
    end
  end

  always_ff @(posedge clk) begin
    read_tag <= head;
    age_tag <= read_tag;
    age <= now - stamp.issued;
    age_record <= stamp.record;
  end

  // Retire the oldest burst
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_valid <= 1'b0;
    end else begin
      retire_valid <= pop;
    end
  end

  always_ff @(posedge clk) begin
    retire_okay <= b_okay && !give_up;
    retire_lost <= give_up;
  end

  // Read the oldest burst in every cycle. The word is that of the retiring burst while
  // retire_valid is high, and that of the expiring burst while timed_out is high, because
  // a burst times out only after it has been the oldest for two cycles.
  ibs_ram_1r1w #(
      .WIDTH(PAYLOAD_W),
      .DEPTH(DEPTH)
  ) u_payload (
      .clk  (clk),
      .we   (push),
      .waddr(tail[IDX_W-1:0]),
      .wdata(push_payload),
      .re   (1'b1),
      .raddr(head[IDX_W-1:0]),
      .rdata(head_payload)
  );

endmodule
