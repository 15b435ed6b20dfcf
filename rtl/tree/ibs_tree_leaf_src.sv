// Leaf key source over the staging key slots

module ibs_tree_leaf_src #(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned KEY_W = 132,
    parameter int unsigned ENT_W = KEY_W + LEVELS + ibs_pkg::ENT_FIXED_W,
    parameter int unsigned READ_COPIES = 1,
    parameter int unsigned WAKE_COPIES = 1,
    localparam int unsigned LOOK = 2,
    localparam int unsigned CH_W = LEVELS - 1,
    localparam int unsigned LOOK_W = 2,
    localparam int unsigned SLOT_W = KEY_W + ibs_pkg::TAG_W,
    localparam int unsigned CW_W = SLOT_W + ibs_secded_pkg::chk_bits(SLOT_W)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [12:0] num_runs,
    output logic clearing,

    // Read of both runs of one channel
    input  logic                              rd_valid,
    input  logic [       CH_W-1:0]            rd_chan,
    input  logic [READ_COPIES-1:0][ CH_W-1:0] rd_chan_copy,
    output logic [       LOOK-1:0][ENT_W-1:0] snap_a,
    output logic [       LOOK-1:0][ENT_W-1:0] snap_b,
    output logic [     LOOK_W-1:0]            snap_cnt_a,
    output logic [     LOOK_W-1:0]            snap_cnt_b,
    output logic [       LOOK-1:0]            snap_corr_a,
    output logic [       LOOK-1:0]            snap_corr_b,
    output logic [       LOOK-1:0]            snap_bad_a,
    output logic [       LOOK-1:0]            snap_bad_b,

    // Live state of the channel in the decision stage, addressed a cycle ahead
    input  logic [CH_W-1:0] q_next_chan,
    output logic            q_a_some,
    output logic            q_a_more,
    output logic            q_a_fin,
    output logic            q_b_some,
    output logic            q_b_more,
    output logic            q_b_fin,

    // Pop decided by the cell
    input logic              pop_valid,
    input logic [LEVELS-1:0] pop_idx,
    input logic [ KEY_W-1:0] pop_key,
    input logic [       2:0] pop_pos,

    // Channel touched by an arriving chunk
    output logic                             wake_valid,
    output logic [       CH_W-1:0]           wake_chan,
    output logic [WAKE_COPIES-1:0][CH_W-1:0] wake_next_chan,
    output logic                             wake_a_ok,
    output logic                             wake_b_ok,
    output logic                             wake_to_a,
    output logic                             wake_to_b,

    // Key slot reads, frees and arrivals
    output logic [              CH_W-1:0] rd_next_chan,
    output logic                          rd_en,
    output logic [              CH_W-1:0] rd_chan_o,
    output logic [                   2:0] rd_pos_a0,
    output logic [                   2:0] rd_pos_a1,
    output logic [                   2:0] rd_pos_b0,
    output logic [                   2:0] rd_pos_b1,
    input  logic [              CW_W-1:0] rd_cw_a0,
    input  logic [              CW_W-1:0] rd_cw_a1,
    input  logic [              CW_W-1:0] rd_cw_b0,
    input  logic [              CW_W-1:0] rd_cw_b1,
    output logic                          slot_pop_valid,
    output logic [            LEVELS-1:0] slot_pop_run,
    output logic [                   2:0] slot_pop_pos,
    input  logic                          avail_valid,
    input  logic [            LEVELS-1:0] avail_run,
    input  logic [                   2:0] avail_first,
    input  logic [                   2:0] avail_count,
    input  logic                          avail_last,
    input  logic                          avail_eot,
    input  logic [ibs_pkg::RUN_LEN_W-3:0] avail_chunk,

    // Leaf pops for the input-order check
    output logic                          leaf_pop_valid,
    output logic [            LEVELS-1:0] leaf_pop_run,
    output logic [                   2:0] leaf_pop_pos,
    output logic [             KEY_W-1:0] leaf_pop_key,
    output logic [ibs_pkg::RUN_LEN_W-1:0] leaf_pop_offset,

    // Run table word that failed parity
    output logic              table_bad,
    output logic [LEVELS-1:0] table_run
);

  localparam int unsigned NRUN = 2 ** LEVELS;
  localparam int unsigned RUN_LSB = ibs_pkg::ENT_RUN_LSB;
  localparam int unsigned KEY_LSB = RUN_LSB + LEVELS;
  localparam int unsigned LAT = ibs_pkg::KEYSLOT_RD_LAT;

  // Read copies of the item channel, each exact while the item is valid
  localparam int unsigned COPY_ARRIVE = 0;
  localparam int unsigned COPY_POP = READ_COPIES > 1 ? 1 : 0;
  localparam int unsigned COPY_SLOT = READ_COPIES > 2 ? 2 : 0;

  logic              item_valid;
  logic [  CH_W-1:0] item_chan;
  logic [       2:0] item_pos_a;
  logic [       2:0] item_pos_b;
  logic [LOOK_W-1:0] item_cnt_a;
  logic [LOOK_W-1:0] item_cnt_b;
  logic [  LOOK-1:0] item_eot_a;
  logic [  LOOK-1:0] item_eot_b;
  logic              run_bad;
  logic [LEVELS-1:0] run_bad_run;
  logic              chunk_bad;

  typedef struct packed {
    logic [LEVELS-1:0] run_a;
    logic [LEVELS-1:0] run_b;
    logic [2:0] pos_a;
    logic [2:0] pos_b;
    logic [LOOK_W-1:0] cnt_a;
    logic [LOOK_W-1:0] cnt_b;
    logic [LOOK-1:0] eot_a;
    logic [LOOK-1:0] eot_b;
  } snap_t;

  snap_t snap_now;
  snap_t snap_pipe[LAT+1];

  // Arrival registers

  localparam int unsigned CHUNK_W = ibs_pkg::RUN_LEN_W - 2;

  logic arrive_valid;
  logic [LEVELS-1:0] arrive_run;
  logic [2:0] arrive_first;
  logic [2:0] arrive_count;
  logic arrive_last;
  logic arrive_eot;
  logic [CH_W-1:0] table_next_chan;
  (* keep *) logic [WAKE_COPIES-1:0][CH_W-1:0] wake_next_r;
  (* keep *) logic chunk_we_r;
  (* keep *) logic [LEVELS:0] chunk_waddr_r;
  (* keep *) logic [CHUNK_W:0] chunk_wdata_r;

  // Take every arrival into registers of the leaf, with a copy of its channel for each group of
  // table pins, so that the staging register drives only these. The wake reaches the cell a
  // cycle later than the arrival.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      arrive_valid <= 1'b0;
      arrive_run <= '0;
      arrive_first <= '0;
      arrive_count <= '0;
      arrive_last <= 1'b0;
      arrive_eot <= 1'b0;
      wake_next_r <= '0;
      chunk_we_r <= 1'b0;
      chunk_waddr_r <= '0;
      chunk_wdata_r <= '0;
    end else begin
      arrive_valid <= avail_valid;
      arrive_run <= avail_run;
      arrive_first <= avail_first;
      arrive_count <= avail_count;
      arrive_last <= avail_last;
      arrive_eot <= avail_eot;
      wake_next_r <= {WAKE_COPIES{avail_run[LEVELS-1:1]}};
      chunk_we_r <= avail_valid;
      chunk_waddr_r <= {avail_run, avail_first[2]};
      chunk_wdata_r <= {^avail_chunk, avail_chunk};
    end
  end

  assign wake_next_chan = wake_next_r;

  logic [KEY_W-1:0] key_dec[4];
  logic [ibs_pkg::TAG_W-1:0] tag_dec[4];
  logic corr_dec[4];
  logic bad_dec[4];
  logic [CW_W-1:0] cw_in[4];

  ibs_tree_leaf_table #(
      .LEVELS(LEVELS)
  ) u_table (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .num_runs      (num_runs),
      .clearing      (clearing),
      .rd_valid      (rd_valid),
      .rd_chan       (rd_chan),
      .rd_arrive_chan(rd_chan_copy[COPY_ARRIVE]),
      .rd_pop_chan   (rd_chan_copy[COPY_POP]),
      .item_valid    (item_valid),
      .item_chan     (item_chan),
      .item_pos_a    (item_pos_a),
      .item_pos_b    (item_pos_b),
      .item_cnt_a    (item_cnt_a),
      .item_cnt_b    (item_cnt_b),
      .item_eot_a    (item_eot_a),
      .item_eot_b    (item_eot_b),
      .q_a_some      (q_a_some),
      .q_a_more      (q_a_more),
      .q_a_fin       (q_a_fin),
      .q_b_some      (q_b_some),
      .q_b_more      (q_b_more),
      .q_b_fin       (q_b_fin),
      .pop_valid     (pop_valid),
      .pop_idx       (pop_idx),
      .avail_valid   (arrive_valid),
      .avail_run     (arrive_run),
      .avail_first   (arrive_first),
      .avail_count   (arrive_count),
      .avail_last    (arrive_last),
      .avail_eot     (arrive_eot),
      .wake_valid    (wake_valid),
      .wake_chan     (wake_chan),
      .wake_next_chan(table_next_chan),
      .wake_a_ok     (wake_a_ok),
      .wake_b_ok     (wake_b_ok),
      .wake_to_a     (wake_to_a),
      .wake_to_b     (wake_to_b),
      .table_bad     (run_bad),
      .table_run     (run_bad_run)
  );

  // The table follows the item channel itself to read the live state a cycle earlier, so the
  // channel that the cell sends ahead is left to the bound checker
  logic unused_next;
  assign unused_next = ^{q_next_chan, table_next_chan};

  // Issue the key slot read once the positions are back. The channel goes out a cycle ahead as
  // well, because the table read that returns the positions takes that cycle.
  // The key slots take the read channel a cycle ahead and use it only when the read is valid
  assign rd_next_chan = rd_chan_copy[COPY_SLOT];
  assign rd_en = item_valid;
  assign rd_chan_o = item_chan;
  assign rd_pos_a0 = item_pos_a;
  assign rd_pos_a1 = item_pos_a + 3'd1;
  assign rd_pos_b0 = item_pos_b;
  assign rd_pos_b1 = item_pos_b + 3'd1;

  // Capture what the read can see
  always_comb begin
    snap_now.run_a = {item_chan, 1'b0};
    snap_now.run_b = {item_chan, 1'b1};
    snap_now.pos_a = item_pos_a;
    snap_now.pos_b = item_pos_b;
    snap_now.cnt_a = item_cnt_a;
    snap_now.cnt_b = item_cnt_b;
    snap_now.eot_a = item_eot_a;
    snap_now.eot_b = item_eot_b;
  end

  // Carry the capture alongside the read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s <= LAT; s++) begin
        snap_pipe[s] <= '0;
      end
    end else begin
      snap_pipe[0] <= snap_now;
      for (int unsigned s = 1; s <= LAT; s++) begin
        snap_pipe[s] <= snap_pipe[s-1];
      end
    end
  end

  // Correct the four codewords
  assign cw_in[0] = rd_cw_a0;
  assign cw_in[1] = rd_cw_a1;
  assign cw_in[2] = rd_cw_b0;
  assign cw_in[3] = rd_cw_b1;

  for (genvar w = 0; w < 4; w++) begin : g_dec
    logic corr;
    logic bad;
    logic [SLOT_W-1:0] data;

    ibs_secded_dec #(
        .DATA_W(SLOT_W)
    ) u_dec (
        .cw           (cw_in[w]),
        .data         (data),
        .corrected    (corr),
        .uncorrectable(bad)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        key_dec[w]  <= '0;
        tag_dec[w]  <= '0;
        corr_dec[w] <= 1'b0;
        bad_dec[w]  <= 1'b0;
      end else begin
        key_dec[w]  <= data[KEY_W-1:0];
        tag_dec[w]  <= data[KEY_W+:ibs_pkg::TAG_W];
        corr_dec[w] <= corr;
        bad_dec[w]  <= bad;
      end
    end
  end

  // Build tree entries, parity left to the cell
  always_comb begin
    snap_t s;
    s = snap_pipe[LAT];
    for (int unsigned o = 0; o < LOOK; o++) begin
      snap_a[o] = '0;
      snap_b[o] = '0;
      snap_a[o][KEY_LSB+:KEY_W] = key_dec[o];
      snap_b[o][KEY_LSB+:KEY_W] = key_dec[2+o];
      snap_a[o][RUN_LSB+:LEVELS] = s.run_a;
      snap_b[o][RUN_LSB+:LEVELS] = s.run_b;
      snap_a[o][ibs_pkg::ENT_TAG_LSB+:ibs_pkg::TAG_W] = tag_dec[o];
      snap_b[o][ibs_pkg::ENT_TAG_LSB+:ibs_pkg::TAG_W] = tag_dec[2+o];
      snap_a[o][ibs_pkg::ENT_POS_LSB+:ibs_pkg::ENT_POS_W] = s.pos_a + 3'(o);
      snap_b[o][ibs_pkg::ENT_POS_LSB+:ibs_pkg::ENT_POS_W] = s.pos_b + 3'(o);
      snap_a[o][0] = s.eot_a[o];
      snap_b[o][0] = s.eot_b[o];
      snap_corr_a[o] = corr_dec[o];
      snap_corr_b[o] = corr_dec[2+o];
      snap_bad_a[o] = bad_dec[o];
      snap_bad_b[o] = bad_dec[2+o];
    end
    snap_cnt_a = s.cnt_a;
    snap_cnt_b = s.cnt_b;
  end

  // Chunk number of every run half, with even parity
  logic [CHUNK_W:0] chunk_word;
  logic [1:0] pop_slot_q;

  ibs_ram_1r1w #(
      .WIDTH(CHUNK_W + 1),
      .DEPTH(2 * NRUN)
  ) u_chunk (
      .clk  (clk),
      .we   (chunk_we_r),
      .waddr(chunk_waddr_r),
      .wdata(chunk_wdata_r),
      .re   (pop_valid),
      .raddr({pop_idx, pop_pos[2]}),
      .rdata(chunk_word)
  );

  assign leaf_pop_offset = {chunk_word[CHUNK_W-1:0], pop_slot_q};
  assign chunk_bad = leaf_pop_valid && ^chunk_word;

  // Name the run of a failed table word, the chunk table first
  assign table_bad = chunk_bad || run_bad;
  assign table_run = chunk_bad ? leaf_pop_run : run_bad_run;

  // Report pops to staging and the integrity checker
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_pop_valid <= 1'b0;
      slot_pop_run   <= '0;
      slot_pop_pos   <= '0;
      leaf_pop_valid <= 1'b0;
      leaf_pop_run   <= '0;
      leaf_pop_pos   <= '0;
      leaf_pop_key   <= '0;
      pop_slot_q     <= '0;
    end else begin
      slot_pop_valid <= pop_valid;
      slot_pop_run   <= pop_idx;
      slot_pop_pos   <= pop_pos;
      leaf_pop_valid <= pop_valid;
      leaf_pop_run   <= pop_idx;
      leaf_pop_pos   <= pop_pos;
      leaf_pop_key   <= pop_key;
      pop_slot_q     <= pop_pos[1:0];
    end
  end

endmodule
