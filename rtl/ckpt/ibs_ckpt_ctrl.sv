// Checkpoint writer and table control

module ibs_ckpt_ctrl
  import ibs_pkg::*;
#(
    parameter  int unsigned LEVELS = 12,
    parameter  int unsigned LANES  = 16,
    parameter  int unsigned OWED_W = 10,
    localparam int unsigned LINE_W = LEVELS - 4
) (
    input logic clk,
    input logic rst_n,

    // Job
    input logic flush,
    input logic [7:0] opcode,
    input logic [39:0] num_entries,
    input logic [AXI_ADDR_W-1:0] ckpt_addr,
    input logic [31:0] seed_tiles_done,
    output logic ckpt_idle,

    // Arrived-count updates
    input logic arrive_valid,
    input logic [LEVELS-1:0] arrive_run,
    input logic [RUN_LEN_W-1:0] arrive_count,

    // Commit queue
    input logic [LANES-1:0] commit_we,
    input logic [LANES-1:0][LINE_W-1:0] commit_line,
    input logic [LANES-1:0][RUN_LEN_W-1:0] commit_offset,
    input logic [OWED_W-1:0] owed,
    input logic queue_bad,
    input logic last_valid,
    input logic [MAX_RUN_W-1:0] last_run,
    input logic [KEY_W_DEF-1:0] last_key,
    input logic [KEY_W_DEF-1:0] tile_key,
    input logic pop_corrected,
    input logic pop_uncorrectable,
    input logic pop_first_bad,

    // Counts of a loaded checkpoint and their lookup by line
    input logic load_we,
    input logic load_arrived,
    input logic [LINE_W-1:0] load_line,
    input logic [LANES-1:0][31:0] load_data,
    input logic lookup_re,
    input logic [LINE_W-1:0] lookup_line,
    output logic lookup_valid,
    output logic [LINE_W-1:0] lookup_rline,
    output logic [LANES-1:0][31:0] lookup_committed,
    output logic [LANES-1:0][31:0] lookup_arrived,

    // Committed-count table
    output logic [LANES-1:0] committed_we,
    output logic [LANES-1:0][LINE_W-1:0] committed_waddr,
    output logic [LANES-1:0][31:0] committed_wdata,
    output logic committed_re,
    input logic committed_rvalid,
    input logic [LINE_W-1:0] committed_rline,
    input logic [LANES-1:0][31:0] committed_rdata,
    input logic committed_corrected,
    input logic committed_uncorrectable,

    // Arrived-count table
    output logic [LANES-1:0] arrived_we,
    output logic [LANES-1:0][LINE_W-1:0] arrived_waddr,
    output logic [LANES-1:0][31:0] arrived_wdata,
    output logic arrived_re,
    input logic arrived_rvalid,
    input logic [LINE_W-1:0] arrived_rline,
    input logic [LANES-1:0][31:0] arrived_rdata,
    input logic arrived_corrected,
    input logic arrived_uncorrectable,

    // Table read address, shared by both tables
    output logic [LINE_W-1:0] table_raddr,

    // Checkpoint request from the job engine
    input logic write_req,
    input logic write_clear,
    input logic [AXI_DATA_W-1:0] desc_line,
    input logic [CNT_W-1:0] out_count,
    input logic [CRC_W-1:0] out_sum,
    input logic [CNT_W-1:0] in_count,
    input logic [CRC_W-1:0] in_sum,
    input logic [31:0] tiles_done,
    input logic [CNT_W-1:0] tile_out_count,
    input logic [CRC_W-1:0] tile_out_sum,
    input logic [CNT_W-1:0] tile_in_count,
    input logic [CRC_W-1:0] tile_in_sum,
    output logic write_done,
    output logic write_ok,
    output logic write_busy,

    // Record port
    output logic rec_valid,
    input logic rec_ready,
    output logic [AXI_ADDR_W-1:0] rec_addr,
    output logic [AXI_DATA_W-1:0] rec_data,
    output logic [AXI_STRB_W-1:0] rec_strb,
    output logic [2:0] rec_beats,
    output logic rec_last,
    input logic rec_done,
    input logic rec_err,

    // Fault and counter events
    output err_t err,
    output evt_t evt
);

  localparam int unsigned LINES = (1 << LEVELS) / LANES;
  localparam int unsigned BEAT_DEPTH = 8;
  localparam int unsigned BEAT_CNT_W = $clog2(BEAT_DEPTH + 1);
  localparam int unsigned HEADER_BEATS = CKPT_HDR_BYTES / BEAT_BYTES;
  localparam int unsigned TABLE_BEATS = 2 * LINES;
  localparam int unsigned BURSTS = (HEADER_BEATS + TABLE_BEATS) / 4;
  localparam int unsigned BURST_W = $clog2(BURSTS + 2);
  localparam int unsigned READ_W = $clog2(TABLE_BEATS + 1);

  typedef enum logic [2:0] {
    W_IDLE,
    W_DRAIN,
    W_HEADER,
    W_TABLES,
    W_FIX,
    W_WAIT
  } write_state_e;

  // Table writes
  logic arrive_q_valid;
  logic [LEVELS-1:0] arrive_q_run;
  logic [RUN_LEN_W-1:0] arrive_q_count;
  logic sweeping;
  logic [LINE_W-1:0] sweep_line;

  // Checkpoint writer
  write_state_e state;
  logic clear_mode;
  logic [AXI_DATA_W-1:0] header_desc;
  logic [CNT_W-1:0] header_out_count;
  logic [CRC_W-1:0] header_out_sum;
  logic [CNT_W-1:0] header_in_count;
  logic [CRC_W-1:0] header_in_sum;
  logic [31:0] header_tiles;
  logic runform;
  logic [31:0] tile_runs;
  logic [LEVELS+1:0] tile_last;
  logic pair_valid;
  logic [MAX_RUN_W-1:0] pair_run;
  logic [KEY_W_DEF-1:0] pair_key;
  logic [LANES-1:0][31:0] tile_counts;
  logic [1:0] header_beat;
  logic [AXI_DATA_W-1:0] header_data[HEADER_BEATS];
  logic table_re;
  logic [READ_W-1:0] read_next;
  logic [1:0] reads_in_flight;
  logic table_bad;
  logic beat_push;
  logic [AXI_DATA_W-1:0] beat_data;
  logic beat_pop;
  logic [AXI_DATA_W-1:0] beat_head;
  logic [BEAT_CNT_W-1:0] beat_count;
  // Beat buffer flags kept for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic beat_full;
  logic beat_empty;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BURST_W-1:0] bursts_sent;
  logic [BURST_W-1:0] bursts_total;
  logic [BURST_W-1:0] bursts_answered;
  logic [1:0] burst_beat;
  logic burst_failed;
  logic [AXI_ADDR_W-1:0] burst_addr;

  // Register arrived-count updates
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrive_q_valid <= 1'b0;
    end else begin
      arrive_q_valid <= arrive_valid && !flush;
    end
    arrive_q_run   <= arrive_run;
    arrive_q_count <= arrive_count;
  end

  // Clear both tables after reset and after every job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweeping   <= 1'b1;
      sweep_line <= '0;
    end else if (flush) begin
      sweeping   <= 1'b1;
      sweep_line <= '0;
    end else if (sweeping) begin
      sweep_line <= sweep_line + 1'b1;
      if (sweep_line == LINE_W'(LINES - 1)) begin
        sweeping <= 1'b0;
      end
    end
  end

  // A committed count is the offset of the run's last committed entry plus one
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (sweeping) begin
        committed_we[lane] = 1'b1;
        committed_waddr[lane] = sweep_line;
        committed_wdata[lane] = '0;
        arrived_we[lane] = 1'b1;
        arrived_waddr[lane] = sweep_line;
        arrived_wdata[lane] = '0;
      end else if (load_we) begin
        committed_we[lane] = !load_arrived;
        committed_waddr[lane] = load_line;
        committed_wdata[lane] = load_data[lane];
        arrived_we[lane] = load_arrived;
        arrived_waddr[lane] = load_line;
        arrived_wdata[lane] = load_data[lane];
      end else begin
        committed_we[lane] = commit_we[lane];
        committed_waddr[lane] = commit_line[lane];
        committed_wdata[lane] = 32'(commit_offset[lane]) + 32'd1;
        arrived_we[lane] = arrive_q_valid && arrive_q_run[3:0] == 4'(lane);
        arrived_waddr[lane] = LINE_W'(arrive_q_run >> 4);
        arrived_wdata[lane] = 32'(arrive_q_count);
      end
    end
  end

  // A run-formation checkpoint ends at the last committed tile, whose run is the tile index
  assign pair_valid = runform ? header_tiles != '0 : last_valid;
  assign pair_run   = runform ? MAX_RUN_W'(header_tiles - 32'd1) : last_run;
  assign pair_key   = runform ? tile_key : last_key;

  // Header lines
  always_comb begin
    header_data[0] = header_desc;
    header_data[1] = '0;
    header_data[1][31:0] = CKPT_MAGIC;
    header_data[1][32] = !table_bad;
    header_data[2] = '0;
    header_data[3] = '0;
    if (!clear_mode) begin
      header_data[1][33] = pair_valid;
      header_data[1][127:64] = header_out_count;
      header_data[1][191:128] = header_out_sum;
      header_data[1][255:192] = header_in_count;
      header_data[1][319:256] = header_in_sum;
      header_data[1][351:320] = pair_valid ? 32'(pair_run) : '0;
      header_data[1][383:352] = header_tiles;
      header_data[1][511:384] = pair_valid ? pair_key[127:0] : '0;
      header_data[2][KEY_W_DEF-129:0] = pair_valid ? pair_key[KEY_W_DEF-1:128] : '0;
    end
  end

  // Read a line only when the buffer has room for it and every line in flight
  assign table_re = state == W_TABLES && read_next != READ_W'(TABLE_BEATS)
      && 32'(beat_count) + 32'(reads_in_flight) - 32'(beat_pop) < BEAT_DEPTH;
  assign committed_re = lookup_re || (table_re && read_next < READ_W'(LINES));
  assign arrived_re = lookup_re || (table_re && read_next >= READ_W'(LINES));
  assign table_raddr = state == W_IDLE ? lookup_line : LINE_W'(read_next);

  // Lookups share the writer's read port and happen only while it is idle
  assign lookup_valid = state == W_IDLE && committed_rvalid;
  assign lookup_rline = committed_rline;
  assign lookup_committed = committed_rdata;
  assign lookup_arrived = arrived_rdata;

  // Counts of a run-formation checkpoint are the lengths of the finished tiles
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [31:0] tile;
      tile = 32'({committed_rvalid ? committed_rline : arrived_rline, 4'(lane)});
      if (tile >= header_tiles) begin
        tile_counts[lane] = '0;
      end else if (tile == tile_runs - 32'd1) begin
        tile_counts[lane] = 32'(tile_last);
      end else begin
        tile_counts[lane] = 32'(2 ** (LEVELS + 1));
      end
    end
  end

  // Fill the beat buffer from the header, then from the tables
  always_comb begin
    beat_push = 1'b0;
    beat_data = '0;
    if (state == W_HEADER) begin
      beat_push = 32'(beat_count) < BEAT_DEPTH;
      beat_data = header_data[header_beat];
    end else if (state == W_FIX) begin
      beat_push = 1'b1;
      beat_data = header_data[1];
    end else if (committed_rvalid) begin
      beat_push = 1'b1;
      beat_data = clear_mode ? '0 : runform ? tile_counts : committed_rdata;
    end else if (arrived_rvalid) begin
      beat_push = 1'b1;
      beat_data = clear_mode ? '0 : runform ? tile_counts : arrived_rdata;
    end
  end

  ibs_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BEAT_DEPTH)
  ) u_beats (
      .clk  (clk),
      .rst_n(rst_n && state != W_IDLE),
      .push (beat_push),
      .wdata(beat_data),
      .pop  (beat_pop),
      .rdata(beat_head),
      .full (beat_full),
      .empty(beat_empty),
      .count(beat_count)
  );

  // Send a burst once all of its beats are buffered
  assign beat_pop = rec_valid && rec_ready;
  assign rec_addr = burst_addr;
  assign rec_data = beat_head;
  assign rec_strb = '1;
  assign rec_last = burst_beat == 2'(rec_beats - 3'd1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= W_IDLE;
      reads_in_flight <= '0;
      runform <= 1'b0;
      rec_valid <= 1'b0;
      write_done <= 1'b0;
      write_ok <= 1'b0;
    end else begin
      write_done <= 1'b0;

      unique case (state)
        W_IDLE: begin
          if (write_req) begin
            clear_mode <= write_clear;
            header_desc <= desc_line;
            runform <= opcode == OP_RUNFORM;
            if (opcode == OP_RUNFORM) begin
              header_out_count <= tile_out_count;
              header_out_sum <= tile_out_sum;
              header_in_count <= tile_in_count;
              header_in_sum <= tile_in_sum;
              header_tiles <= tiles_done;
            end else begin
              header_out_count <= out_count;
              header_out_sum <= out_sum;
              header_in_count <= in_count;
              header_in_sum <= in_sum;
              header_tiles <= seed_tiles_done;
            end
            tile_runs <= 32'(num_entries[39:LEVELS+1]) + 32'(num_entries[LEVELS:0] != '0);
            tile_last <= num_entries[LEVELS:0] == '0 ? (LEVELS + 2)'(2 ** (LEVELS + 1))
                : (LEVELS + 2)'(num_entries[LEVELS:0]);
            header_beat <= '0;
            read_next <= '0;
            table_bad <= 1'b0;
            bursts_sent <= '0;
            bursts_total <= BURST_W'(BURSTS);
            bursts_answered <= '0;
            burst_beat <= '0;
            burst_failed <= 1'b0;
            rec_beats <= 3'd4;
            burst_addr <= ckpt_addr;
            state <= W_DRAIN;
          end
        end

        // Every committed burst must reach the table before it is read
        W_DRAIN: begin
          if ((owed == '0 || queue_bad) && commit_we == '0 && !arrive_q_valid) begin
            clear_mode <= clear_mode || queue_bad;
            state <= W_HEADER;
          end
        end

        W_HEADER: begin
          if (beat_push) begin
            header_beat <= header_beat + 1'b1;
            if (header_beat == 2'(HEADER_BEATS - 1)) begin
              state <= W_TABLES;
            end
          end
        end

        W_TABLES: begin
          if (bursts_sent == bursts_total) begin
            if (table_bad) begin
              bursts_total <= bursts_total + 1'b1;
              burst_addr <= ckpt_addr + AXI_ADDR_W'(BEAT_BYTES);
              state <= W_FIX;
            end else begin
              state <= W_WAIT;
            end
          end
        end

        // Clear the valid flag after a count word that could not be read back
        W_FIX: begin
          if (beat_push) begin
            rec_beats <= 3'd1;
            state <= W_WAIT;
          end
        end

        W_WAIT: begin
          if (bursts_sent == bursts_total && bursts_answered == bursts_total) begin
            write_done <= 1'b1;
            write_ok <= !burst_failed && !table_bad;
            state <= W_IDLE;
          end
        end

        default: state <= W_IDLE;
      endcase

      if (table_re) begin
        read_next <= read_next + 1'b1;
      end
      if (state == W_IDLE) begin
        reads_in_flight <= '0;
      end else begin
        reads_in_flight <= reads_in_flight + 2'(table_re) - 2'(committed_rvalid || arrived_rvalid);
      end
      if ((committed_rvalid && committed_uncorrectable)
          || (arrived_rvalid && arrived_uncorrectable)) begin
        table_bad <= !clear_mode && !runform;
      end

      // Raise a burst when its beats are buffered
      if (!rec_valid && bursts_sent != bursts_total && state inside {W_HEADER, W_TABLES, W_FIX, W_WAIT}
          && 32'(beat_count) >= 32'(rec_beats)) begin
        rec_valid <= 1'b1;
      end
      if (beat_pop) begin
        burst_beat <= burst_beat + 1'b1;
        if (rec_last) begin
          rec_valid   <= 32'(beat_count) > 32'(rec_beats) && bursts_sent + 1'b1 != bursts_total;
          burst_beat  <= '0;
          bursts_sent <= bursts_sent + 1'b1;
          burst_addr  <= burst_addr + AXI_ADDR_W'(4 * BEAT_BYTES);
        end
      end
      if (rec_done || rec_err) begin
        bursts_answered <= bursts_answered + 1'b1;
      end
      if (rec_err) begin
        burst_failed <= 1'b1;
      end
    end
  end

  assign write_busy = state != W_IDLE;

  // Report an uncorrectable queue word as the fault of the job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err <= '0;
      evt <= '0;
    end else begin
      err <= '0;
      if (pop_first_bad) begin
        err.valid <= 1'b1;
        err.unit  <= UNIT_CKPT;
        err.code  <= ERR_CKPT_ECC;
      end else if (committed_rvalid && committed_uncorrectable && !clear_mode && !runform) begin
        err.valid <= 1'b1;
        err.unit  <= UNIT_CKPT;
        err.code  <= ERR_CKPT_ECC;
        err.run   <= 32'(committed_rline) << 4;
      end else if (arrived_rvalid && arrived_uncorrectable && !clear_mode && !runform) begin
        err.valid <= 1'b1;
        err.unit  <= UNIT_CKPT;
        err.code  <= ERR_CKPT_ECC;
        err.run   <= 32'(arrived_rline) << 4;
      end
      evt <= '0;
      evt.ckpt_corr <= pop_corrected
          || (committed_rvalid && committed_corrected)
          || (arrived_rvalid && arrived_corrected);
      evt.ckpt_uncorr <= pop_uncorrectable
          || (committed_rvalid && committed_uncorrectable)
          || (arrived_rvalid && arrived_uncorrectable);
      evt.ckpt_written <= state == W_WAIT && bursts_sent == bursts_total
          && bursts_answered == bursts_total && !burst_failed && !table_bad;
    end
  end

  assign ckpt_idle = !sweeping && state == W_IDLE;

endmodule
