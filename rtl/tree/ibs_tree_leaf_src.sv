// Leaf key source over the staging key slots

module ibs_tree_leaf_src #(
    parameter  int unsigned LEVELS = 12,
    parameter  int unsigned KEY_W  = 132,
    parameter  int unsigned ENT_W  = KEY_W + LEVELS + 7,
    localparam int unsigned LOOK   = 2,
    localparam int unsigned CH_W   = LEVELS - 1,
    localparam int unsigned LOOK_W = 2,
    localparam int unsigned CW_W   = KEY_W + ibs_secded_pkg::chk_bits(KEY_W)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [12:0] num_runs,

    // Read of both runs of one channel
    input  logic                         rd_valid,
    input  logic [  CH_W-1:0]            rd_chan,
    output logic [  LOOK-1:0][ENT_W-1:0] snap_a,
    output logic [  LOOK-1:0][ENT_W-1:0] snap_b,
    output logic [LOOK_W-1:0]            snap_cnt_a,
    output logic [LOOK_W-1:0]            snap_cnt_b,
    output logic [  LOOK-1:0]            snap_corr_a,
    output logic [  LOOK-1:0]            snap_corr_b,
    output logic [  LOOK-1:0]            snap_bad_a,
    output logic [  LOOK-1:0]            snap_bad_b,

    // Live state of one channel
    input  logic [CH_W-1:0] q_chan,
    output logic            q_a_some,
    output logic            q_a_fin,
    output logic            q_b_some,
    output logic            q_b_fin,

    // Pop decided by the cell
    input logic              pop_valid,
    input logic [LEVELS-1:0] pop_idx,
    input logic [ KEY_W-1:0] pop_key,
    input logic [       2:0] pop_pos,

    // Channel touched by an arriving chunk
    output logic            wake_valid,
    output logic [CH_W-1:0] wake_chan,
    output logic            wake_a_ok,
    output logic            wake_b_ok,

    // Key slot reads, frees and arrivals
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

    // Chunk table word that failed parity, with the pop report
    output logic table_bad
);

  localparam int unsigned NRUN = 2 ** LEVELS;
  localparam int unsigned RUN_LSB = 6;
  localparam int unsigned KEY_LSB = RUN_LSB + LEVELS;
  localparam int unsigned LAT = ibs_pkg::KEYSLOT_RD_LAT;

  // Read positions, visible counts and tile ends per run
  logic [2:0] rd_pos[NRUN];
  logic [3:0] avail[NRUN];
  logic last[NRUN];
  logic eot_valid[NRUN];
  logic [2:0] eot_pos[NRUN];

  logic [LEVELS-1:0] run_a;
  logic [LEVELS-1:0] run_b;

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

  logic [KEY_W-1:0] key_dec[4];
  logic corr_dec[4];
  logic bad_dec[4];
  logic [CW_W-1:0] cw_in[4];

  assign run_a = {rd_chan, 1'b0};
  assign run_b = {rd_chan, 1'b1};

  // Issue the key slot read
  assign rd_en = rd_valid;
  assign rd_chan_o = rd_chan;
  assign rd_pos_a0 = rd_pos[run_a];
  assign rd_pos_a1 = rd_pos[run_a] + 3'd1;
  assign rd_pos_b0 = rd_pos[run_b];
  assign rd_pos_b1 = rd_pos[run_b] + 3'd1;

  // Capture what the read can see
  always_comb begin
    snap_now.run_a = run_a;
    snap_now.run_b = run_b;
    snap_now.pos_a = rd_pos[run_a];
    snap_now.pos_b = rd_pos[run_b];
    snap_now.cnt_a = avail[run_a] > 4'd2 ? 2'd2 : 2'(avail[run_a]);
    snap_now.cnt_b = avail[run_b] > 4'd2 ? 2'd2 : 2'(avail[run_b]);
    for (int unsigned o = 0; o < LOOK; o++) begin
      snap_now.eot_a[o] = eot_valid[run_a] && eot_pos[run_a] == rd_pos[run_a] + 3'(o);
      snap_now.eot_b[o] = eot_valid[run_b] && eot_pos[run_b] == rd_pos[run_b] + 3'(o);
    end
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
    logic [KEY_W-1:0] data;

    ibs_secded_dec #(
        .DATA_W(KEY_W)
    ) u_dec (
        .cw           (cw_in[w]),
        .data         (data),
        .corrected    (corr),
        .uncorrectable(bad)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        key_dec[w]  <= '0;
        corr_dec[w] <= 1'b0;
        bad_dec[w]  <= 1'b0;
      end else begin
        key_dec[w]  <= data;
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
      snap_a[o][5:2] = {1'b0, s.pos_a + 3'(o)};
      snap_b[o][5:2] = {1'b0, s.pos_b + 3'(o)};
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

  // Live state, runs past num_runs are finished
  function automatic logic run_fin(logic [LEVELS-1:0] run);
    return 13'(run) >= num_runs || (last[run] && avail[run] == '0);
  endfunction

  assign q_a_some = avail[{q_chan, 1'b0}] != '0;
  assign q_b_some = avail[{q_chan, 1'b1}] != '0;
  assign q_a_fin = run_fin({q_chan, 1'b0});
  assign q_b_fin = run_fin({q_chan, 1'b1});

  // Wake the channel of an arriving chunk
  assign wake_valid = avail_valid;
  assign wake_chan = avail_run[LEVELS-1:1];
  assign wake_a_ok = (!avail_run[0] && (avail_count != '0 || avail_last))
      || avail[{avail_run[LEVELS-1:1], 1'b0}] != '0 || run_fin(
      {avail_run[LEVELS-1:1], 1'b0}
  );
  assign wake_b_ok = (avail_run[0] && (avail_count != '0 || avail_last))
      || avail[{avail_run[LEVELS-1:1], 1'b1}] != '0 || run_fin(
      {avail_run[LEVELS-1:1], 1'b1}
  );

  // Per-run tables
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int unsigned r = 0; r < NRUN; r++) begin
        rd_pos[r] <= '0;
        avail[r] <= '0;
        last[r] <= 1'b0;
        eot_valid[r] <= 1'b0;
        eot_pos[r] <= '0;
      end
    end else begin
      for (int unsigned r = 0; r < NRUN; r++) begin
        logic add;
        logic sub;
        add = avail_valid && avail_run == LEVELS'(r);
        sub = pop_valid && pop_idx == LEVELS'(r);
        avail[r] <= avail[r] + (add ? 4'(avail_count) : 4'd0) - 4'(sub);
        if (sub) begin
          rd_pos[r] <= rd_pos[r] + 3'd1;
          if (eot_valid[r] && eot_pos[r] == rd_pos[r]) begin
            eot_valid[r] <= 1'b0;
          end
        end else if (add && avail[r] == '0) begin
          rd_pos[r] <= avail_first;
        end
        if (add && avail_last) begin
          last[r] <= 1'b1;
        end
        if (add && avail_eot && avail_count != '0) begin
          eot_valid[r] <= 1'b1;
          eot_pos[r]   <= avail_first + avail_count - 3'd1;
        end
      end
    end
  end

  // Chunk number of every run half, with even parity
  localparam int unsigned CHUNK_W = ibs_pkg::RUN_LEN_W - 2;

  logic [CHUNK_W:0] chunk_word;
  logic [1:0] pop_slot_q;

  ibs_ram_1r1w #(
      .WIDTH(CHUNK_W + 1),
      .DEPTH(2 * NRUN)
  ) u_chunk (
      .clk  (clk),
      .we   (avail_valid),
      .waddr({avail_run, avail_first[2]}),
      .wdata({^avail_chunk, avail_chunk}),
      .re   (pop_valid),
      .raddr({pop_idx, pop_pos[2]}),
      .rdata(chunk_word)
  );

  assign leaf_pop_offset = {chunk_word[CHUNK_W-1:0], pop_slot_q};
  assign table_bad = leaf_pop_valid && ^chunk_word;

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
