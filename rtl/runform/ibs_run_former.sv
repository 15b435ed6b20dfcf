// Run former

module ibs_run_former #(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned KEY_W  = 132,
    parameter int unsigned GROUPS = 64
) (
    input  logic                  clk,
    input  logic                  rst_n,
           ibs_job_if.rf          job,
           ibs_rf_if.rf           rf,
           ibs_run_load_if.engine load,
    input  logic                  root_eot,
           ibs_err_if.src         err,
    output ibs_pkg::evt_t         evt
);
  import ibs_pkg::*;

  localparam int unsigned WAYS = 16;
  localparam int unsigned LANE_W = LEVELS - 1;
  localparam int unsigned GRP_W = LEVELS - 3;
  localparam int unsigned TILE_LOG = LEVELS + 1;
  localparam int unsigned TILE_W = 40 - LEVELS;
  localparam int unsigned SLOT_W = $clog2(GROUPS);
  localparam int unsigned HALF_LEAVES = 2 ** LANE_W;
  localparam int unsigned LOC_W = PTAG_LINE_W + PTAG_POS_W;

  if (LEVELS < 5 || GRP_W + TILE_W < SLOT_W) begin : g_size_check
    $error("ibs_run_former needs LEVELS of at least 5 and a group slot index that fits");
  end

  typedef logic [TILE_W-1:0] tile_t;

  // Job geometry, three cycles after start
  logic [2:0] setup;
  tile_t tiles_total;
  tile_t tiles_done;
  tile_t tiles;
  logic [39:0] first_pos;
  logic [39:0] entries;
  logic [TILE_LOG:0] last_entries;
  logic [LANE_W:0] last_lanes;
  logic [GRP_W-1:0] last_group;
  logic [1:0][LANE_W:0] used_lanes;
  logic go;

  assign go = setup[2];

  always_ff @(posedge clk) begin
    if (!rst_n || job.flush) begin
      setup <= '0;
    end else begin
      setup <= {setup[1:0], job.start && job.cfg.opcode == OP_RUNFORM};
    end
  end

  always_ff @(posedge clk) begin
    // Count tiles and the size of the last one
    tiles_total <= tile_t'(job.cfg.num_entries[39:TILE_LOG]) +
        tile_t'(job.cfg.num_entries[TILE_LOG-1:0] != '0);
    tiles_done <= tile_t'(job.seed.tiles_done);
    first_pos <= 40'(job.seed.tiles_done) << TILE_LOG;
    last_entries <= job.cfg.num_entries[TILE_LOG-1:0] == '0 ? (TILE_LOG + 1)'(2 ** TILE_LOG) :
        (TILE_LOG + 1)'(job.cfg.num_entries[TILE_LOG-1:0]);

    // Tiles left to form from the resume point. A resume of a job whose run-table write failed
    // has none left, and its first position lies past a short last tile, so it loads nothing.
    if (setup[0]) begin
      tiles <= tiles_total > tiles_done ? tiles_total - tiles_done : '0;
      entries <= tiles_total > tiles_done ? job.cfg.num_entries - first_pos : '0;
      last_lanes <= (LANE_W + 1)'((last_entries + (TILE_LOG + 1)'(3)) >> 2);
      last_group <= GRP_W'((last_entries - 1'b1) >> 4);
    end

    // Leaves of each half reached by its first tile
    if (setup[1]) begin
      for (int unsigned h = 0; h < 2; h++) begin
        if (tiles <= tile_t'(h)) begin
          used_lanes[h] <= '0;
        end else if (tiles == tile_t'(h + 1)) begin
          used_lanes[h] <= last_lanes;
        end else begin
          used_lanes[h] <= (LANE_W + 1)'(HALF_LEAVES);
        end
      end
    end
  end

  // Job state
  logic  active;
  logic  halted;
  tile_t tiles_out;

  always_ff @(posedge clk) begin
    if (!rst_n || job.flush) begin
      active <= 1'b0;
      tiles_out <= '0;
    end else begin
      if (go) begin
        active <= 1'b1;
      end
      if (root_eot && active) begin
        tiles_out <= tiles_out + 1'b1;
      end
    end
  end

  // Chunk loads
  logic slot_free;
  logic alloc_valid;
  logic [SLOT_W-1:0] alloc_slot;
  logic [4:0] alloc_count;
  logic [2:0] alloc_chunks;
  logic [1:0][TILE_W-1:0] half_tile;
  logic fetch_busy;

  ibs_rf_fetch #(
      .LEVELS(LEVELS),
      .GROUPS(GROUPS),
      .TILE_W(TILE_W)
  ) u_fetch (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (job.flush),
      .go          (go),
      .stop        (job.stop || halted),
      .src_addr    (job.cfg.src_addr),
      .esz         (job.cfg.esz),
      .first_pos   (first_pos),
      .entries     (entries),
      .tiles_out   (tiles_out),
      .chunk_done  (rf.chunk_valid && active),
      .slot_free   (slot_free),
      .alloc_valid (alloc_valid),
      .alloc_slot  (alloc_slot),
      .alloc_count (alloc_count),
      .alloc_chunks(alloc_chunks),
      .half_tile   (half_tile),
      .busy        (fetch_busy),
      .load        (load)
  );

  // Group slot of an arriving key or chunk
  logic [SLOT_W-1:0] key_slot;
  logic [SLOT_W-1:0] chunk_slot;

  assign key_slot   = SLOT_W'({half_tile[rf.key_run[LEVELS-1]], rf.key_run[LANE_W-1:2]});
  assign chunk_slot = SLOT_W'({half_tile[rf.chunk_run[LEVELS-1]], rf.chunk_run[LANE_W-1:2]});

  // Group table
  logic [GROUPS-1:0][2:0] need;
  logic [GROUPS-1:0][2:0] got;
  logic [GROUPS-1:0][4:0] count;
  logic [SLOT_W:0] in_use;
  logic feed_take;
  logic [SLOT_W-1:0] feed_slot;

  assign slot_free = in_use < (SLOT_W + 1)'(GROUPS);

  always_ff @(posedge clk) begin
    if (!rst_n || job.flush) begin
      need <= '0;
      got <= '0;
      in_use <= '0;
    end else begin
      if (alloc_valid) begin
        need[alloc_slot] <= alloc_chunks;
        got[alloc_slot]  <= '0;
      end
      if (rf.chunk_valid && active) begin
        got[chunk_slot] <= got[chunk_slot] + 1'b1;
      end
      if (feed_take) begin
        need[feed_slot] <= '0;
      end
      in_use <= in_use + (SLOT_W + 1)'(alloc_valid) - (SLOT_W + 1)'(feed_take);
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      count[alloc_slot] <= alloc_count;
    end
  end

  // Keys into the group assembly buffer
  logic gab_rd;
  logic [SLOT_W-1:0] read_slot;
  logic [1:0] gab_row;
  logic [3:0][KEY_W-1:0] gab_key;
  logic [3:0][LOC_W-1:0] gab_loc;
  logic [3:0][LOC_W-1:0] key_loc;
  logic [3:0] gab_corr;
  logic [3:0] gab_uncorr;

  // Keep the line and position of each key's payload, whose last flag is always clear here
  always_comb begin
    for (int unsigned l = 0; l < 4; l++) begin
      key_loc[l] = rf.key_tag[l][LOC_W-1:0];
    end
  end

  ibs_rf_gab #(
      .KEY_W (KEY_W),
      .GROUPS(GROUPS)
  ) u_gab (
      .clk      (clk),
      .esz      (job.cfg.esz),
      .wr_valid (rf.key_valid && active),
      .wr_slot  (key_slot),
      .wr_row   (rf.key_run[1:0]),
      .wr_beat  (rf.key_beat),
      .wr_key   (rf.key),
      .wr_loc   (key_loc),
      .rd_valid (gab_rd),
      .rd_slot  (read_slot),
      .rd_row   (gab_row),
      .rd_key   (gab_key),
      .rd_loc   (gab_loc),
      .rd_corr  (gab_corr),
      .rd_uncorr(gab_uncorr)
  );

  // Feed complete groups in order, one row of four keys per cycle
  typedef struct packed {
    logic [1:0] tile;
    logic [GRP_W-1:0] group;
    logic [4:0] count;
    logic last_all;
    logic next_short;
  } meta_t;

  tile_t feed_tile;
  logic [GRP_W-1:0] feed_group;
  logic [1:0] row_valid;
  logic [1:0][1:0] row_index;
  logic feeding;
  logic sweeping;
  logic feed_ready;
  meta_t feed_meta;

  assign feed_slot = SLOT_W'({feed_tile, feed_group});
  assign feed_ready = active && !job.stop && !halted && !sweeping && feed_tile < tiles &&
      need[feed_slot] != '0 && got[feed_slot] == need[feed_slot];
  assign feed_take = feed_ready && !feeding && row_valid == '0;
  assign gab_rd = feeding;

  always_ff @(posedge clk) begin
    if (!rst_n || job.flush) begin
      feeding <= 1'b0;
      gab_row <= '0;
      feed_tile <= '0;
      feed_group <= '0;
    end else if (feed_take) begin
      feeding <= 1'b1;
      gab_row <= '0;
      if (feed_tile + 1'b1 == tiles ? feed_group == last_group : &feed_group) begin
        feed_tile  <= feed_tile + 1'b1;
        feed_group <= '0;
      end else begin
        feed_group <= feed_group + 1'b1;
      end
    end else if (feeding) begin
      gab_row <= gab_row + 1'b1;
      feeding <= gab_row != 2'd3;
    end
  end

  // The slot and group already moved on, so keep the group read
  tile_t row_tile;

  always_ff @(posedge clk) begin
    if (feed_take) begin
      read_slot <= feed_slot;
      feed_meta.tile <= feed_tile[1:0];
      feed_meta.group <= feed_group;
      feed_meta.count <= count[feed_slot];
      feed_meta.last_all <= feed_tile + tile_t'(2) >= tiles;
      feed_meta.next_short <= feed_tile + tile_t'(3) == tiles;
      row_tile <= tiles_done + feed_tile;
    end
  end

  // Collect the decoded rows of a group and check them
  logic [WAYS-1:0][KEY_W-1:0] group_key;
  logic [WAYS-1:0][LOC_W-1:0] group_loc;
  logic [3:0] row_live;
  logic [3:0] row_bad;
  logic group_bad;
  logic launch;
  meta_t launch_meta;

  // Lanes past the end of a short group were never written, so their check bits are ignored.
  always_comb begin
    for (int unsigned q = 0; q < 4; q++) begin
      row_live[q] = {row_index[1], 2'(q)} < feed_meta.count[3:0] || feed_meta.count[4];
    end
  end

  assign row_bad = gab_uncorr & row_live;

  always_ff @(posedge clk) begin
    if (!rst_n || job.flush) begin
      row_valid <= '0;
      launch <= 1'b0;
      group_bad <= 1'b0;
      halted <= 1'b0;
    end else begin
      row_valid <= {row_valid[0], feeding};
      launch <= row_valid[1] && row_index[1] == 2'd3 && !group_bad && row_bad == '0;
      if (row_valid[1]) begin
        group_bad <= row_index[1] != 2'd3 && (group_bad || row_bad != '0);
        if (row_bad != '0) begin
          halted <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    row_index <= {row_index[0], gab_row};
    if (row_valid[1]) begin
      group_key[4*row_index[1]+:4] <= gab_key;
      group_loc[4*row_index[1]+:4] <= gab_loc;
    end
    if (row_valid[1] && row_index[1] == 2'd3) begin
      launch_meta <= feed_meta;
    end
  end

  // Report the first uncorrectable word of the job
  logic [1:0] bad_lane;
  logic gab_fault;

  always_comb begin
    bad_lane = 2'd0;
    for (int q = 3; q >= 0; q--) begin
      if (row_bad[q]) begin
        bad_lane = 2'(q);
      end
    end
  end

  assign gab_fault = row_valid[1] && row_bad != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.err <= '0;
    end else begin
      err.err.valid  <= gab_fault && !halted;
      err.err.unit   <= UNIT_RUNFORM;
      err.err.code   <= ERR_RF_ECC;
      err.err.run    <= 32'(row_tile);
      err.err.offset <= 32'({feed_meta.group, row_index[1], bad_lane});
    end
  end

  // Count buffer corrections, one pulse per row
  always_ff @(posedge clk) begin
    if (!rst_n || job.flush) begin
      evt <= '0;
    end else begin
      evt <= '0;
      evt.ecc_key_corr <= row_valid[1] && (gab_corr & row_live) != '0;
      evt.ecc_key_uncorr <= gab_fault;
    end
  end

  // Sort the group
  logic [WAYS-1:0] pad;
  logic net_valid;
  logic [WAYS-1:0][KEY_W-1:0] net_key;
  logic [WAYS-1:0][3:0] net_pos;
  logic [WAYS-1:0][LOC_W-1:0] net_loc;
  meta_t net_meta;
  logic net_busy;

  for (genvar e = 0; e < WAYS; e++) begin : g_pad
    assign pad[e] = launch_meta.count <= 5'(e);
  end

  ibs_rf_sort_net #(
      .KEY_W (KEY_W),
      .META_W($bits(meta_t)),
      .DATA_W(LOC_W)
  ) u_net (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (launch),
      .in_pad   (pad),
      .in_key   (group_key),
      .in_data  (group_loc),
      .in_meta  (launch_meta),
      .out_valid(net_valid),
      .out_key  (net_key),
      .out_pos  (net_pos),
      .out_data (net_loc),
      .out_meta (net_meta),
      .busy     (net_busy)
  );

  // Place the sorted keys into their leaves
  logic place_busy;

  ibs_rf_place #(
      .LEVELS(LEVELS),
      .KEY_W (KEY_W)
  ) u_place (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (job.flush),
      .stop         (job.stop),
      .sweep_go     (go),
      .used_lanes   (used_lanes),
      .sweeping     (sweeping),
      .short_lanes  (last_lanes),
      .in_valid     (net_valid),
      .in_key       (net_key),
      .in_loc       (net_loc),
      .in_tile      (net_meta.tile),
      .in_group     (net_meta.group),
      .in_count     (net_meta.count),
      .in_last_all  (net_meta.last_all),
      .in_next_short(net_meta.next_short),
      .busy         (place_busy),
      .rf           (rf)
  );

  // Idle once stopped or done and nothing is in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job.rf_idle <= 1'b0;
    end else begin
      job.rf_idle <= (!active || job.stop) && setup == '0 && !fetch_busy && !feeding &&
          row_valid == '0 && !launch && !net_busy && !place_busy;
    end
  end

  // Chunk sizes follow from the job geometry, and placement needs no source positions
  logic unused_bits;
  assign unused_bits = ^{rf.chunk_count, net_pos};

endmodule
