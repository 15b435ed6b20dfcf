// Checkpoint load and count lookup

module ibs_job_resume
  import ibs_pkg::*;
#(
    parameter  int unsigned LEVELS = 12,
    localparam int unsigned LANES  = 16,
    localparam int unsigned LINES  = (1 << LEVELS) / LANES,
    localparam int unsigned LINE_W = LEVELS - 4
) (
    input logic clk,
    input logic rst_n,

    // Checkpoint image in beat order
    input logic clear,
    input logic raw_valid,
    input logic [AXI_DATA_W-1:0] raw_data,
    input logic [LEVELS:0] num_runs,
    input logic [39:0] num_entries,
    input logic desc_ok,
    input logic [7:0] opcode,
    output logic copy_beat,
    output logic loaded,
    output logic header_bad,
    output logic counts_ok,

    // Seed of the resumed job
    input logic arm,
    output job_seed_t seed,

    // Count writes into the checkpoint manager
    output logic load_we,
    output logic load_arrived,
    output logic [LINE_W-1:0] load_line,
    output logic [LANES-1:0][31:0] load_data,

    // Run loads, each merge load with its counts while a resume looks them up
    input logic lookup_active,
    input logic check_bounds,
    input logic check_open,
    input logic runform,
    ibs_run_load_if.rd table_load,
    ibs_run_load_if.rd rf_load,
    ibs_run_load_if.engine load,

    // Table reads in the checkpoint manager
    output logic lookup_re,
    output logic [LINE_W-1:0] lookup_line,
    input logic lookup_valid,
    input logic [LINE_W-1:0] lookup_rline,
    input logic [LANES-1:0][31:0] lookup_committed,
    input logic [LANES-1:0][31:0] lookup_arrived
);

  localparam int unsigned HEADER_BEATS = CKPT_HDR_BYTES / BEAT_BYTES;
  localparam int unsigned RAW_BEATS = HEADER_BEATS + 2 * LINES;
  localparam int unsigned INDEX_W = LEVELS + 1;
  localparam int unsigned QUAD_W = 34;
  localparam int unsigned HALF_W = 35;

  logic [INDEX_W-1:0] raw_index;
  logic beat_valid;
  logic [INDEX_W-1:0] beat_index;
  logic [AXI_DATA_W-1:0] beat_data;
  logic count_beat;
  logic [LINE_W:0] count_line;
  logic [LANES-1:0] lane_extra;
  logic [3:0][QUAD_W-1:0] quad;
  logic quad_valid;
  logic [1:0][HALF_W-1:0] half;
  logic half_valid;
  logic [CNT_W-1:0] committed_sum;
  logic magic_ok;
  logic valid_flag;
  logic extra_seen;
  job_seed_t header;
  logic cached;
  logic busy;
  logic [LINE_W-1:0] cached_line;
  logic hit;
  logic [31:0] lane_committed;
  logic [31:0] lane_arrived;
  logic header_ok;
  logic sum_ok;
  logic extra_ok;
  logic bounds_ok;
  logic tiles_ok;
  logic run_valid;
  logic [LEVELS-1:0] run;
  logic [RUN_LEN_W-1:0] length;
  logic count_ready;
  logic resume_hold;

  assign run_valid = table_load.valid;
  assign run = table_load.run;
  assign length = table_load.length;

  // Register each beat with its index
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      raw_index  <= '0;
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= raw_valid;
      if (raw_valid) begin
        raw_index <= raw_index + 1'b1;
      end
    end
    beat_index <= raw_index;
    beat_data  <= raw_data;
  end

  assign count_beat = beat_valid && beat_index >= INDEX_W'(HEADER_BEATS);
  assign count_line = (LINE_W + 1)'(beat_index - INDEX_W'(HEADER_BEATS));

  // Find counts of runs at or past num_runs
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_extra[lane] = beat_data[32*lane+:32] != '0
          && {1'b0, count_line[LINE_W-1:0], 4'(lane)} >= num_runs;
    end
  end

  // Keep the header fields
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      magic_ok <= 1'b0;
      valid_flag <= 1'b0;
      extra_seen <= 1'b0;
      header <= '0;
    end else begin
      if (beat_valid && beat_index == INDEX_W'(1)) begin
        magic_ok <= beat_data[31:0] == CKPT_MAGIC;
        valid_flag <= beat_data[32];
        header.last_valid <= beat_data[33];
        header.out_count <= beat_data[127:64];
        header.out_sum <= beat_data[191:128];
        header.in_count <= beat_data[255:192];
        header.in_sum <= beat_data[319:256];
        header.last_run <= MAX_RUN_W'(beat_data[351:320]);
        header.tiles_done <= beat_data[383:352];
        header.last_key[127:0] <= beat_data[511:384];
      end
      if (beat_valid && beat_index == INDEX_W'(2)) begin
        header.last_key[KEY_W_DEF-1:128] <= beat_data[KEY_W_DEF-129:0];
      end
      if (count_beat && lane_extra != '0) begin
        extra_seen <= 1'b1;
      end
    end
  end

  // A run-formation checkpoint must hold exactly its finished tiles, each at its length
  localparam int unsigned TILE_LOG = LEVELS + 1;

  logic [31:0] tile_runs;
  logic [TILE_LOG:0] tile_last;
  logic [LANES-1:0] tile_wrong;
  logic tile_seen_bad;

  always_ff @(posedge clk) begin
    tile_runs <= 32'(num_entries[39:TILE_LOG]) + 32'(num_entries[TILE_LOG-1:0] != '0);
    tile_last <= num_entries[TILE_LOG-1:0] == '0 ? (TILE_LOG + 1)'(2 ** TILE_LOG)
        : (TILE_LOG + 1)'(num_entries[TILE_LOG-1:0]);
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [31:0] tile;
      logic [31:0] tile_length;
      logic [31:0] count;
      tile  = 32'({count_line[LINE_W-1:0], 4'(lane)});
      count = beat_data[32*lane+:32];
      if (tile + 32'd1 < tile_runs) begin
        tile_length = 32'(2 ** TILE_LOG);
      end else if (tile + 32'd1 == tile_runs) begin
        tile_length = 32'(tile_last);
      end else begin
        tile_length = '0;
      end

      tile_wrong[lane] = count != (tile < header.tiles_done ? tile_length : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      tile_seen_bad <= 1'b0;
    end else if (count_beat && tile_wrong != '0) begin
      tile_seen_bad <= 1'b1;
    end
  end

  // Every entry below the boundary was read and written once, so the input totals must equal
  // the output totals
  logic totals_match;

  always_ff @(posedge clk) begin
    totals_match <= header.in_count == header.out_count && header.in_sum == header.out_sum;
  end

  assign tiles_ok = !tile_seen_bad && header.tiles_done <= tile_runs && totals_match;

  // Sum the committed counts over three stages
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      quad_valid <= 1'b0;
      half_valid <= 1'b0;
      committed_sum <= '0;
    end else begin
      quad_valid <= count_beat && !count_line[LINE_W];
      half_valid <= quad_valid;
      if (half_valid) begin
        committed_sum <= committed_sum + CNT_W'(half[0]) + CNT_W'(half[1]);
      end
    end
    for (int q = 0; q < 4; q++) begin
      quad[q] <= QUAD_W'(beat_data[128*q+:32]) + QUAD_W'(beat_data[128*q+32+:32])
          + QUAD_W'(beat_data[128*q+64+:32]) + QUAD_W'(beat_data[128*q+96+:32]);
    end
    half[0] <= HALF_W'(quad[0]) + HALF_W'(quad[1]);
    half[1] <= HALF_W'(quad[2]) + HALF_W'(quad[3]);
  end

  assign loaded = raw_index == INDEX_W'(RAW_BEATS) && !beat_valid && !quad_valid && !half_valid;
  assign header_ok = magic_ok && valid_flag;
  assign sum_ok = committed_sum == header.out_count;
  assign extra_ok = !extra_seen;
  assign header_bad = !header_ok || !sum_ok || !desc_ok || !(opcode inside {OP_MERGE, OP_RUNFORM});
  assign copy_beat = raw_valid && raw_index == '0;

  always_comb begin
    seed = '0;
    if (arm) begin
      seed = header;
      seed.valid = 1'b1;
    end
  end

  // Write each count line into its table
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      load_we <= 1'b0;
    end else begin
      load_we <= count_beat;
    end
    load_arrived <= count_line[LINE_W];
    load_line <= count_line[LINE_W-1:0];
    load_data <= beat_data;
  end

  // Read the line of the head run once, later runs of the line hit the held read data
  assign hit = cached && cached_line == run[LEVELS-1:4];
  assign lookup_re = lookup_active && run_valid && !hit && !busy;
  assign lookup_line = run[LEVELS-1:4];

  always_ff @(posedge clk) begin
    if (!rst_n || clear || !lookup_active) begin
      cached <= 1'b0;
      busy   <= 1'b0;
    end else begin
      if (lookup_re) begin
        busy   <= 1'b1;
        cached <= 1'b0;
      end
      if (busy && lookup_valid) begin
        busy <= 1'b0;
        cached <= 1'b1;
        cached_line <= lookup_rline;
      end
    end
  end

  assign lane_committed = lookup_committed[run[3:0]];
  assign lane_arrived = lookup_arrived[run[3:0]];
  assign count_ready = lookup_active && run_valid && hit;

  // The run former issues the loads of a run-formation job. A resumed merge holds each load
  // until its counts are read. Until a resume has passed its check, the check walk consumes
  // the loads, and a load it still holds when it stops is dropped rather than passed on.
  assign resume_hold = lookup_active && !count_ready;
  assign load.valid = runform ? rf_load.valid : table_load.valid && !resume_hold && !check_open;
  assign load.run = runform ? rf_load.run : table_load.run;
  assign load.base = runform ? rf_load.base : table_load.base;
  assign load.length = runform ? rf_load.length : table_load.length;
  assign load.first = runform ? rf_load.first
      : lookup_active ? RUN_LEN_W'(lane_committed) : table_load.first;
  assign load.arrived = runform ? rf_load.arrived
      : lookup_active ? RUN_LEN_W'(lane_arrived) : table_load.arrived;
  assign table_load.ready = check_open ? count_ready || !check_bounds
      : load.ready && !runform && !resume_hold;
  assign rf_load.ready = load.ready && runform;

  // Check committed <= arrived <= length for every run of the table
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      bounds_ok <= 1'b1;
    end else if (check_bounds && count_ready
        && !(lane_committed <= lane_arrived && lane_arrived <= 32'(length))) begin
      bounds_ok <= 1'b0;
    end
  end

  // A run-formation checkpoint has no run table, so only its tile counts are judged
  assign counts_ok = opcode == OP_RUNFORM ? tiles_ok : bounds_ok && extra_ok;

endmodule
