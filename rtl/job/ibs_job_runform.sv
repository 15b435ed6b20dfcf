// Run-formation job: tile commits and the formed run table

module ibs_job_runform
  import ibs_pkg::*;
#(
    parameter int unsigned LEVELS = 12
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic flush,

    // Job description
    input logic [           1:0] esz,
    input logic [          39:0] num_entries,
    input logic [AXI_ADDR_W-1:0] out_addr,
    input logic [AXI_ADDR_W-1:0] table_addr,
    input logic [          31:0] seed_tiles,
    input logic [     CRC_W-1:0] seed_out_sum,
    input logic [     CRC_W-1:0] seed_in_sum,

    // Job totals
    input logic [CNT_W-1:0] out_count,
    input logic [CRC_W-1:0] out_sum,
    input logic [CNT_W-1:0] in_count,
    input logic [CRC_W-1:0] in_sum,

    // Committed tiles and the totals at the last tile boundary
    output logic [     31:0] tiles_done,
    output logic             tile_commit,
    output logic [CNT_W-1:0] boundary_out_count,
    output logic [CRC_W-1:0] boundary_out_sum,
    output logic [CNT_W-1:0] boundary_in_count,
    output logic [CRC_W-1:0] boundary_in_sum,

    // Run table, written after the last output burst
    input logic table_request,
    output logic table_done,
    output logic table_err,
    ibs_rec_wr_if.src rec
);

  localparam int unsigned TILE_LOG = LEVELS + 1;
  localparam int unsigned TILE = 2 ** TILE_LOG;
  localparam int unsigned RUNS_PER_BEAT = 4;
  localparam int unsigned BURST_BEATS = 4;
  localparam int unsigned ENTRY_BITS = 128;

  // Runs of the whole input and the length of the last one
  logic [31:0] runs;
  logic [TILE_LOG:0] last_length;
  logic [CNT_W-1:0] boundary;

  always_ff @(posedge clk) begin
    runs <= 32'(num_entries[39:TILE_LOG]) + 32'(num_entries[TILE_LOG-1:0] != '0);
    last_length <= num_entries[TILE_LOG-1:0] == '0 ? (TILE_LOG + 1)'(TILE) :
        (TILE_LOG + 1)'(num_entries[TILE_LOG-1:0]);
  end

  // Snapshot the input sum at every tile boundary. The run former starts no load of tile
  // k + 1 before tile k has fully arrived, so the input count stops at exactly k x 8,192
  // with nothing of a later tile in the sum.
  localparam int unsigned SNAPS = 4;

  logic [1:0] settle;
  logic [31:0] in_tiles;
  logic [CNT_W-1:0] in_boundary;
  logic [CNT_W-1:0] in_end;
  logic [SNAPS-1:0][CRC_W-1:0] snap_sum;
  logic [$clog2(SNAPS)-1:0] snap_wr;
  logic [$clog2(SNAPS)-1:0] snap_rd;
  logic [$clog2(SNAPS):0] snap_count;
  logic snap_push;
  logic commit;

  assign in_end = in_boundary > CNT_W'(num_entries) ? CNT_W'(num_entries) : in_boundary;
  // Skip the first cycles after start, while the input count can still show the last job's total
  assign snap_push = settle == '0 && in_tiles < runs && in_count == in_end;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      settle <= '0;
      in_tiles <= '0;
      in_boundary <= '0;
      snap_wr <= '0;
      snap_rd <= '0;
      snap_count <= '0;
    end else if (start) begin
      settle <= 2'b11;
      in_tiles <= seed_tiles;
      in_boundary <= (CNT_W'(seed_tiles) + 1'b1) << TILE_LOG;
      snap_wr <= '0;
      snap_rd <= '0;
      snap_count <= '0;
    end else begin
      settle <= settle >> 1;
      if (snap_push) begin
        snap_sum[snap_wr] <= in_sum;
        snap_wr <= snap_wr + 1'b1;
        in_tiles <= in_tiles + 1'b1;
        in_boundary <= in_boundary + CNT_W'(TILE);
      end
      if (commit) begin
        snap_rd <= snap_rd + 1'b1;
      end
      snap_count <= snap_count + ($clog2(SNAPS) + 1)'(snap_push) - ($clog2(SNAPS) + 1)'(commit);
    end
  end

  // Count a tile once every entry up to its end has been acknowledged. The count stays
  // readable after the job, until the next run-formation job starts.
  logic counting;
  logic [CNT_W-1:0] out_end;

  assign out_end = boundary > CNT_W'(num_entries) ? CNT_W'(num_entries) : boundary;
  assign commit  = counting && tiles_done < runs && out_count >= out_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tiles_done <= '0;
      tile_commit <= 1'b0;
      counting <= 1'b0;
    end else if (flush) begin
      tile_commit <= 1'b0;
      counting <= 1'b0;
    end else if (start) begin
      tiles_done <= seed_tiles;
      tile_commit <= 1'b0;
      counting <= 1'b1;
      boundary <= (CNT_W'(seed_tiles) + 1'b1) << TILE_LOG;
    end else begin
      tile_commit <= commit;
      if (commit) begin
        tiles_done <= tiles_done + 1'b1;
        boundary   <= boundary + CNT_W'(TILE);
      end
    end
  end

  // Totals at the last committed boundary, from the seed until the first commit. A seed with
  // every tile done ends at num_entries, short of the whole tiles it counts.
  logic [CNT_W-1:0] seed_boundary;
  logic [CNT_W-1:0] seed_end;

  assign seed_boundary = CNT_W'(seed_tiles) << TILE_LOG;
  assign seed_end = seed_boundary > CNT_W'(num_entries) ? CNT_W'(num_entries) : seed_boundary;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      boundary_out_count <= '0;
      boundary_out_sum <= '0;
      boundary_in_count <= '0;
      boundary_in_sum <= '0;
    end else if (start) begin
      boundary_out_count <= seed_end;
      boundary_out_sum <= seed_out_sum;
      boundary_in_count <= seed_end;
      boundary_in_sum <= seed_in_sum;
    end else if (commit) begin
      boundary_out_count <= out_end;
      boundary_out_sum <= out_sum;
      boundary_in_count <= out_end;
      boundary_in_sum <= snap_sum[snap_rd];
    end
  end

  // Write the run table four entries to a beat and four beats to a burst
  logic writing;
  logic [31:0] next_run;
  logic [AXI_ADDR_W-1:0] next_base;
  logic [AXI_ADDR_W-1:0] beat_addr;
  logic [1:0] burst_beat;
  logic [31:0] bursts_out;
  logic [31:0] bursts_back;
  logic [2:0] burst_len;
  logic [31:0] beats_left;
  logic [AXI_ADDR_W-1:0] tile_bytes;
  logic [31:0] beats_left_all;
  logic beat_fire;

  assign beats_left_all = (runs + 32'd3) >> 2;
  assign tile_bytes = AXI_ADDR_W'(TILE) << (3'd4 + 3'(esz));
  assign beats_left = (runs - next_run + 32'd3) >> 2;
  assign beat_fire = rec.valid && rec.ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      writing <= 1'b0;
      table_done <= 1'b0;
      table_err <= 1'b0;
      rec.valid <= 1'b0;
      next_run <= '0;
      burst_beat <= '0;
      bursts_out <= '0;
      bursts_back <= '0;
    end else begin
      if (table_request && !writing && !table_done) begin
        writing <= 1'b1;
        next_run <= '0;
        next_base <= out_addr;
        beat_addr <= table_addr;
        burst_beat <= '0;
        burst_len <= 3'(beats_left_all > 32'(BURST_BEATS) ? BURST_BEATS : beats_left_all);
        rec.valid <= runs != '0;
        table_done <= runs == '0;
      end

      // Step to the next beat, and close the burst after its last one
      if (beat_fire) begin
        next_run   <= next_run + RUNS_PER_BEAT;
        next_base  <= next_base + (tile_bytes << 2);
        beat_addr  <= beat_addr + AXI_ADDR_W'(BEAT_BYTES);
        burst_beat <= burst_beat + 1'b1;
        if (rec.last) begin
          bursts_out <= bursts_out + 1'b1;
          burst_beat <= '0;
          burst_len  <= 3'(beats_left - 1'b1 > 32'(BURST_BEATS) ? BURST_BEATS : beats_left - 1'b1);
          rec.valid  <= beats_left > 32'd1;
        end
      end

      // Finish once every burst has its response
      if (rec.done || rec.err) begin
        bursts_back <= bursts_back + 1'b1;
      end
      if (rec.err) begin
        table_err <= 1'b1;
      end
      if (writing && !rec.valid && bursts_out == bursts_back && bursts_out != '0) begin
        writing <= 1'b0;
        table_done <= 1'b1;
      end
    end
  end

  // Format one beat of entries and write no byte past the last run
  logic [AXI_DATA_W-1:0] beat_data;
  logic [AXI_STRB_W-1:0] beat_strb;

  always_comb begin
    beat_data = '0;
    beat_strb = '0;
    for (int unsigned i = 0; i < RUNS_PER_BEAT; i++) begin
      if (next_run + 32'(i) < runs) begin
        beat_strb[ENTRY_BITS/8*i+:ENTRY_BITS/8] = '1;
        beat_data[ENTRY_BITS*i+:64] = 64'(next_base + tile_bytes * AXI_ADDR_W'(i));
        beat_data[ENTRY_BITS*i+64+:32] = next_run + 32'(i) + 1'b1 == runs ?
            32'(last_length) : 32'(TILE);
      end
    end
  end

  assign rec.addr  = beat_addr - AXI_ADDR_W'({burst_beat, 6'd0});
  assign rec.data  = beat_data;
  assign rec.strb  = beat_strb;
  assign rec.beats = burst_len;
  assign rec.last  = 3'(burst_beat) + 1'b1 == burst_len;

endmodule
