// Chunk burst timeout sweep

module ibs_read_timer
  import ibs_pkg::*;
  import ibs_read_pkg::*;
#(
    parameter int unsigned ID_COUNT = 128,
    localparam int unsigned TAGS = 2 * ID_COUNT,
    localparam int unsigned TAG_SEL_W = $clog2(TAGS),
    localparam int unsigned SWEEP_W = TAG_SEL_W - 1,
    localparam int unsigned BANK = TAGS / 2
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 flush,
    input  logic [         31:0] timeout,
    input  logic                 ar_fire_chunk,
    input  logic [TAG_SEL_W-1:0] ar_tag,
    output logic [  SWEEP_W-1:0] sweep_row,
    input  logic [          1:0] sweep_open,
    input  logic [ AXI_ID_W-1:0] sweep_id     [2],
    input  logic                 hold,
    output logic                 expire,
    output logic                 time_bad,
    output logic                 hit_bank,
    output logic [ AXI_ID_W-1:0] hit_id,
    output logic                 pending,
    output logic [TAG_IDX_W-1:0] pending_tag
);

  logic [TIME_W-1:0] now;
  logic [SWEEP_W-1:0] sweep_index;
  logic [TIME_W:0] time_rdata[2];
  logic t1_valid;
  logic [SWEEP_W-1:0] t1_index;
  logic [1:0] t1_fresh;
  logic t2_valid;
  logic [SWEEP_W-1:0] t2_index;
  logic [1:0] t2_fresh;
  logic [TIME_W-1:0] t2_age[2];
  logic [1:0] t2_perr;
  logic [1:0] t2_live;
  logic [1:0] t2_expired;
  logic [TAGS-1:0] expired;
  logic [1:0] t2_done;
  logic [TAG_SEL_W-1:0] hit_tag;

  // Sweep the issue times of the tags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
      sweep_index <= '0;
      t1_valid <= 1'b0;
      t2_valid <= 1'b0;
    end else begin
      now <= now + 1'b1;
      sweep_index <= sweep_index + 1'b1;
      t1_valid <= 1'b1;
      t2_valid <= t1_valid;
    end
  end

  // Keep even and odd tags in separate banks so the sweep covers every tag in 128 cycles
  for (genvar b = 0; b < 2; b++) begin : g_time
    ibs_ram_1r1w #(
        .WIDTH(TIME_W + 1),
        .DEPTH(TAGS / 2)
    ) u_time (
        .clk  (clk),
        .we   (ar_fire_chunk && ar_tag[0] == 1'(b)),
        .waddr(ar_tag[TAG_SEL_W-1:1]),
        .wdata({^now, now}),
        .re   (1'b1),
        .raddr(sweep_index),
        .rdata(time_rdata[b])
    );

    always_ff @(posedge clk) begin
      t1_fresh[b] <= !(ar_fire_chunk && ar_tag == {sweep_index, 1'(b)});
      t2_fresh[b] <= t1_fresh[b] && !(ar_fire_chunk && ar_tag == {t1_index, 1'(b)});
      t2_age[b]   <= now - time_rdata[b][TIME_W-1:0];
      t2_perr[b]  <= ^time_rdata[b];
    end

    // Read the expired marks of the row with the tag fields
    logic [BANK-1:0] bank_expired;

    for (genvar row = 0; row < BANK; row++) begin : g_row
      assign bank_expired[row] = expired[2*row+b];
    end

    ibs_read_split #(
        .WIDTH(1),
        .COUNT(BANK)
    ) u_expired (
        .clk    (clk),
        .entries(bank_expired),
        .index  (t1_index),
        .value  (t2_done[b])
    );

    assign t2_live[b] = t2_valid && t2_fresh[b] && sweep_open[b] && !t2_done[b];
    assign t2_expired[b] = t2_live[b] && !t2_perr[b] && timeout != '0 &&
        t2_age[b] > TIME_W'(timeout);
  end

  always_ff @(posedge clk) begin
    t1_index <= sweep_index;
    t2_index <= t1_index;
  end

  // Handle one tag per cycle, the other waits for the next pass
  always_comb begin
    hit_tag = {t2_index, 1'b0};
    if (!t2_expired[0] && (t2_expired[1] || !(t2_live[0] && t2_perr[0]))) begin
      hit_tag = {t2_index, 1'b1};
    end
  end

  assign expire = t2_expired[hit_tag[0]] && !pending;
  assign time_bad = t2_live[hit_tag[0]] && t2_perr[hit_tag[0]] && !t2_expired[hit_tag[0]];
  assign hit_id = sweep_id[hit_tag[0]];
  assign hit_bank = hit_tag[0];
  assign sweep_row = t1_index;

  // Mark a reported tag so that the sweep passes over it until its next AR. Its
  // ARID turns stale, so its RLAST leaves the tag open.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expired <= '0;
    end else begin
      for (int i = 0; i < TAGS; i++) begin
        if ((expire || time_bad) && hit_tag == TAG_SEL_W'(i)) begin
          expired[i] <= 1'b1;
        end
        if (ar_fire_chunk && ar_tag == TAG_SEL_W'(i)) begin
          expired[i] <= 1'b0;
        end
      end
    end
  end

  // Keep an expired tag until the lookup takes it
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pending <= 1'b0;
    end else if (expire) begin
      pending <= 1'b1;
    end else if (!hold) begin
      pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (expire) begin
      pending_tag <= TAG_IDX_W'(hit_tag);
    end
  end

endmodule
