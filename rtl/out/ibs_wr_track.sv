// Issue-order write tracker for one AWID

module ibs_wr_track #(
    parameter int unsigned PAYLOAD_W = 1,
    parameter int unsigned DEPTH = ibs_pkg::WR_OUTSTANDING,
    parameter logic PHASE = 1'b0,
    localparam int unsigned PTR_W = $clog2(DEPTH) + 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [         31:0] now,
    input  logic [         31:0] timeout,
    input  logic                 push,
    input  logic [PAYLOAD_W-1:0] push_payload,
    input  logic                 b_valid,
    input  logic                 b_okay,
    output logic                 retire_valid,
    output logic                 retire_okay,
    output logic [PAYLOAD_W-1:0] retire_payload,
    output logic                 stray,
    output logic                 timed_out,
    output logic [    PTR_W-1:0] outstanding,
    output logic [    PTR_W-1:0] live
);

  localparam int unsigned IDX_W = PTR_W - 1;

  // Pointers carry a wrap bit, so head == tail means empty.
  // Entries from head up to check are stale, entries from check up to tail are live.
  logic [PTR_W-1:0] head;
  logic [PTR_W-1:0] check;
  logic [PTR_W-1:0] tail;
  logic match;
  logic drop;
  logic [31:0] issued;
  logic [PTR_W-1:0] read_tag;
  logic read_live;
  logic [PTR_W-1:0] age_tag;
  logic age_live;
  logic [31:0] age;
  logic expire;

  assign outstanding = tail - head;
  assign live = tail - check;

  // Match a B against the oldest burst
  assign match = b_valid && head != tail && head == check;
  assign drop = b_valid && head != tail && head != check;
  assign stray = b_valid && !match;

  // Retire a timed-out burst unless its B lands in the same cycle
  assign expire = age_live && age_tag == check && !match && now[0] == PHASE
      && timeout != '0 && age >= timeout;
  assign timed_out = expire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= '0;
      check <= '0;
      tail  <= '0;
    end else begin
      if (push) begin
        tail <= tail + 1'b1;
      end
      if (match || drop) begin
        head <= head + 1'b1;
      end
      if (match || expire) begin
        check <= check + 1'b1;
      end
    end
  end

  // Issue times, read at the oldest live burst
  ibs_ram_1r1w #(
      .WIDTH(32),
      .DEPTH(DEPTH)
  ) u_time (
      .clk  (clk),
      .we   (push),
      .waddr(tail[IDX_W-1:0]),
      .wdata(now),
      .re   (1'b1),
      .raddr(check[IDX_W-1:0]),
      .rdata(issued)
  );

  // Age the oldest live burst over two stages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_live <= 1'b0;
      age_live  <= 1'b0;
    end else begin
      read_live <= check != tail;
      age_live  <= read_live;
    end
  end

  always_ff @(posedge clk) begin
    read_tag <= check;
    age_tag <= read_tag;
    age <= now - issued;
  end

  // Payload of the retiring burst
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_valid <= 1'b0;
    end else begin
      retire_valid <= match;
    end
  end

  always_ff @(posedge clk) begin
    retire_okay <= b_okay;
  end

  ibs_ram_1r1w #(
      .WIDTH(PAYLOAD_W),
      .DEPTH(DEPTH)
  ) u_payload (
      .clk  (clk),
      .we   (push),
      .waddr(tail[IDX_W-1:0]),
      .wdata(push_payload),
      .re   (match),
      .raddr(head[IDX_W-1:0]),
      .rdata(retire_payload)
  );

endmodule
