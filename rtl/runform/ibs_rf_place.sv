// Run former leaf placement

module ibs_rf_place #(
    parameter  int unsigned LEVELS = 12,
    parameter  int unsigned KEY_W  = 132,
    localparam int unsigned WAYS   = 16,
    localparam int unsigned LANE_W = LEVELS - 1,
    localparam int unsigned GRP_W  = LEVELS - 3
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Leaves that no tile reaches, per tree half
    input  logic                 sweep_go,
    input  logic [1:0][LANE_W:0] used_lanes,
    output logic                 sweeping,

    // Leaves reached by a short tile two tiles on
    input logic [LANE_W:0] short_lanes,

    // Sorted group
    input logic                        in_valid,
    input logic [ WAYS-1:0][KEY_W-1:0] in_key,
    input logic [ WAYS-1:0][      3:0] in_pos,
    input logic [      1:0]            in_tile,
    input logic [GRP_W-1:0]            in_group,
    input logic [      4:0]            in_count,
    input logic [      3:0]            in_pay_half,
    input logic                        in_last_all,
    input logic                        in_next_short,

    output logic busy,

    // Tag word check, with the response
    output logic             tag_corr,
    output logic             tag_uncorr,
    output logic [GRP_W-1:0] tag_group,

    ibs_rf_if.rf     rf,
    ibs_rf_tag_if.rf tag
);
  import ibs_pkg::*;

  // Tag of one placed key, the source position within its group and its payload half
  typedef struct packed {
    logic pay_half;
    logic [3:0] pos;
  } tag_t;

  // Hold the group while its four leaves are written
  logic [WAYS-1:0][KEY_W-1:0] key;
  logic [WAYS-1:0][3:0] pos;
  logic [1:0] tile;
  logic [GRP_W-1:0] group;
  logic [4:0] count;
  logic [3:0] pay_half;
  logic last_all;
  logic next_short;
  logic placing;
  logic [1:0] step;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      key <= in_key;
      pos <= in_pos;
      tile <= in_tile;
      group <= in_group;
      count <= in_count;
      pay_half <= in_pay_half;
      last_all <= in_last_all;
      next_short <= in_next_short;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      placing <= 1'b0;
      step <= '0;
    end else if (in_valid) begin
      placing <= 1'b1;
      step <= '0;
    end else if (placing) begin
      step <= step + 1'b1;
      placing <= step != 2'd3;
    end
  end

  // Keys of the leaf in this step
  logic [4:0] above;
  logic [2:0] leaf_count;
  logic [LANE_W-1:0] lane;
  tag_t [3:0] leaf_tag;

  assign above = count - {1'b0, step, 2'b00};
  assign leaf_count = count <= {1'b0, step, 2'b00} ? 3'd0 : above[4:2] != '0 ? 3'd4 : above[2:0];
  assign lane = {group, step};

  always_comb begin
    for (int unsigned i = 0; i < 4; i++) begin
      leaf_tag[i].pos = pos[4*step+i];
      leaf_tag[i].pay_half = pay_half[pos[4*step+i][3:2]];
    end
  end

  // Write the leaf, then announce it one cycle later
  localparam int unsigned WORD_W = $bits(tag_t) * 4;
  localparam int unsigned WORD_CW_W = WORD_W + ibs_secded_pkg::chk_bits(WORD_W);

  logic [WORD_CW_W-1:0] tag_wcw;
  logic [WORD_CW_W-1:0] tag_rcw;
  logic wr_last;
  logic [2:0] wr_count;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rf.wr_valid <= 1'b0;
    end else begin
      rf.wr_valid <= placing && leaf_count != '0;
    end
  end

  always_ff @(posedge clk) begin
    rf.wr_run  <= {tile[0], lane};
    rf.wr_half <= tile[1];
    for (int unsigned i = 0; i < 4; i++) begin
      rf.wr_key[i] <= key[4*step+i];
    end
    wr_count <= leaf_count;
    wr_last  <= last_all || (next_short && {1'b0, lane} >= short_lanes);
  end

  ibs_secded_enc #(
      .DATA_W(WORD_W)
  ) u_tag_enc (
      .data(leaf_tag),
      .cw  (tag_wcw)
  );

  ibs_ram_1r1w #(
      .WIDTH(WORD_CW_W),
      .DEPTH(2 ** (LEVELS + 1))
  ) u_tags (
      .clk  (clk),
      .we   (placing && leaf_count != '0),
      .waddr({tile[0], lane, tile[1]}),
      .wdata(tag_wcw),
      .re   (tag.req_valid),
      .raddr({tag.req_run, tag.req_pos[2]}),
      .rdata(tag_rcw)
  );

  // Sweep the leaves that no tile reaches
  logic sweep_half;
  logic [LANE_W:0] sweep_lane;
  logic sweep_emit;

  assign sweep_emit = sweeping && !sweep_lane[LANE_W];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      sweeping   <= 1'b0;
      sweep_half <= 1'b0;
      sweep_lane <= '0;
    end else if (sweep_go) begin
      sweeping   <= 1'b1;
      sweep_half <= 1'b0;
      sweep_lane <= used_lanes[0];
    end else if (sweeping) begin
      if (!sweep_lane[LANE_W]) begin
        sweep_lane <= sweep_lane + 1'b1;
      end else if (!sweep_half) begin
        sweep_half <= 1'b1;
        sweep_lane <= used_lanes[1];
      end else begin
        sweeping <= 1'b0;
      end
    end
  end

  // Announce placed leaves and empty finished leaves
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rf.avail_valid <= 1'b0;
    end else begin
      rf.avail_valid <= rf.wr_valid || sweep_emit;
    end
  end

  always_ff @(posedge clk) begin
    if (rf.wr_valid) begin
      rf.avail_run   <= rf.wr_run;
      rf.avail_first <= {rf.wr_half, 2'b00};
      rf.avail_count <= wr_count;
      rf.avail_last  <= wr_last;
      rf.avail_eot   <= 1'b1;
    end else begin
      rf.avail_run   <= {sweep_half, sweep_lane[LANE_W-1:0]};
      rf.avail_first <= '0;
      rf.avail_count <= '0;
      rf.avail_last  <= 1'b1;
      rf.avail_eot   <= 1'b0;
    end
  end

  // Look up the payload of a placed key
  tag_t [3:0] tag_word;
  tag_t tag_hit;
  logic word_corr;
  logic word_uncorr;
  logic [LEVELS-3:0] read_group;
  logic [1:0] tag_slot;
  logic tag_pending;

  always_ff @(posedge clk) begin
    read_group <= tag.req_run[LEVELS-1:2];
    tag_slot   <= tag.req_pos[1:0];
  end

  ibs_secded_dec #(
      .DATA_W(WORD_W)
  ) u_tag_dec (
      .cw           (tag_rcw),
      .data         (tag_word),
      .corrected    (word_corr),
      .uncorrectable(word_uncorr)
  );

  assign tag_hit = tag_word[tag_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_pending   <= 1'b0;
      tag.rsp_valid <= 1'b0;
      tag_corr      <= 1'b0;
      tag_uncorr    <= 1'b0;
    end else begin
      tag_pending   <= tag.req_valid;
      tag.rsp_valid <= tag_pending;
      tag_corr      <= tag_pending && word_corr;
      tag_uncorr    <= tag_pending && word_uncorr;
    end
  end

  always_ff @(posedge clk) begin
    tag.rsp_run  <= {read_group, tag_hit.pos[3:2]};
    tag.rsp_half <= tag_hit.pay_half;
    tag.rsp_slot <= tag_hit.pos[1:0];
    tag.rsp_err  <= word_uncorr;
    tag_group    <= read_group[GRP_W-1:0];
  end

  assign busy = placing || rf.wr_valid || rf.avail_valid || sweeping;

endmodule
