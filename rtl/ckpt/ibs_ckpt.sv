// Checkpoint and error manager

module ibs_ckpt
  import ibs_pkg::*;
#(
    parameter int unsigned LEVELS = 12
) (
    input logic clk,
    input logic rst_n,
    ibs_job_if.ckpt job,
    ibs_arrive_if.ckpt arrive,

    // Lines accepted by the write manager and their bursts
    input logic line_push,
    input logic [2:0] line_count,
    input logic [3:0][MAX_RUN_W-1:0] line_runs,
    input logic [3:0][RUN_LEN_W-1:0] line_offsets,
    input logic [KEY_W_DEF-1:0] line_key,
    input logic burst_close,
    input logic burst_commit,

    // Counts of a loaded checkpoint and their lookup by line
    input logic load_we,
    input logic load_arrived,
    input logic [LEVELS-5:0] load_line,
    input logic [15:0][31:0] load_data,
    input logic lookup_re,
    input logic [LEVELS-5:0] lookup_line,
    output logic lookup_valid,
    output logic [LEVELS-5:0] lookup_rline,
    output logic [15:0][31:0] lookup_committed,
    output logic [15:0][31:0] lookup_arrived,

    // Checkpoint request from the job engine
    input logic write_req,
    input logic write_clear,
    input logic [AXI_DATA_W-1:0] desc_line,
    input logic [CNT_W-1:0] out_count,
    input logic [CRC_W-1:0] out_sum,
    input logic [CNT_W-1:0] in_count,
    input logic [CRC_W-1:0] in_sum,
    output logic write_done,
    output logic write_ok,
    ibs_rec_wr_if.src rec,
    ibs_err_if.src err,
    output evt_t evt
);

  localparam int unsigned LANES = 16;
  localparam int unsigned LINES = (1 << LEVELS) / LANES;
  localparam int unsigned LINE_W = $clog2(LINES);
  localparam int unsigned OWED_W = 10;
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

  // Commit queue, push and full kept for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_push;
  logic queue_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [OWED_W-1:0] owed;
  logic queue_bad;
  logic pop_corrected;
  logic pop_uncorrectable;
  logic pop_first_bad;

  // Last committed pair
  logic last_valid;
  logic [MAX_RUN_W-1:0] last_run;
  logic [KEY_W_DEF-1:0] last_key;

  // Table writes
  logic [LANES-1:0] commit_we;
  logic [LANES-1:0][LINE_W-1:0] commit_line;
  logic [LANES-1:0][RUN_LEN_W-1:0] commit_offset;
  logic [LANES-1:0] committed_we;
  logic [LANES-1:0][LINE_W-1:0] committed_waddr;
  logic [LANES-1:0][31:0] committed_wdata;
  logic arrive_valid;
  logic [LEVELS-1:0] arrive_run;
  logic [RUN_LEN_W-1:0] arrive_count;
  logic [LANES-1:0] arrived_we;
  logic [LANES-1:0][LINE_W-1:0] arrived_waddr;
  logic [LANES-1:0][31:0] arrived_wdata;
  logic sweeping;
  logic [LINE_W-1:0] sweep_line;

  // Table reads
  logic table_re;
  logic [LINE_W-1:0] table_raddr;
  logic committed_rvalid;
  logic [LINE_W-1:0] committed_rline;
  logic [LANES-1:0][31:0] committed_rdata;
  logic committed_corrected;
  logic committed_uncorrectable;
  logic arrived_rvalid;
  logic [LINE_W-1:0] arrived_rline;
  logic [LANES-1:0][31:0] arrived_rdata;
  logic arrived_corrected;
  logic arrived_uncorrectable;

  // Checkpoint writer
  write_state_e state;
  logic clear_mode;
  logic [AXI_DATA_W-1:0] header_desc;
  logic [CNT_W-1:0] header_out_count;
  logic [CRC_W-1:0] header_out_sum;
  logic [CNT_W-1:0] header_in_count;
  logic [CRC_W-1:0] header_in_sum;
  logic [1:0] header_beat;
  logic [AXI_DATA_W-1:0] header_data[HEADER_BEATS];
  logic [READ_W-1:0] read_next;
  logic [1:0] reads_in_flight;
  logic table_bad;
  logic beat_push;
  logic [AXI_DATA_W-1:0] beat_data;
  logic beat_pop;
  logic [AXI_DATA_W-1:0] beat_head;
  logic [BEAT_CNT_W-1:0] beat_count;
  /* verilator lint_off UNUSEDSIGNAL */
  logic beat_full;
  logic beat_empty;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BURST_W-1:0] bursts_sent;
  logic [BURST_W-1:0] bursts_total;
  logic [BURST_W-1:0] bursts_answered;
  logic [1:0] burst_beat;
  logic burst_failed;
  // Writer status kept for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic write_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rec_valid;
  logic [2:0] rec_beats;
  logic [AXI_ADDR_W-1:0] burst_addr;

  // Commit queue and drain
  assign queue_push = line_push || burst_close;

  ibs_ckpt_queue #(
      .LEVELS(LEVELS),
      .LANES (LANES),
      .OWED_W(OWED_W)
  ) u_commit (
      .clk(clk),
      .rst_n(rst_n),
      .start(job.start),
      .flush(job.flush),
      .seed_last_valid(job.seed.last_valid),
      .seed_last_run(job.seed.last_run),
      .seed_last_key(job.seed.last_key),
      .line_push(line_push),
      .line_count(line_count),
      .line_runs(line_runs),
      .line_offsets(line_offsets),
      .line_key(line_key),
      .burst_close(burst_close),
      .burst_commit(burst_commit),
      .commit_we(commit_we),
      .commit_line(commit_line),
      .commit_offset(commit_offset),
      .owed(owed),
      .queue_full(queue_full),
      .queue_bad(queue_bad),
      .last_valid(last_valid),
      .last_run(last_run),
      .last_key(last_key),
      .pop_corrected(pop_corrected),
      .pop_uncorrectable(pop_uncorrectable),
      .pop_first_bad(pop_first_bad)
  );

  // Register arrived-count updates
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrive_valid <= 1'b0;
    end else begin
      arrive_valid <= arrive.valid && !job.flush;
    end
    arrive_run   <= arrive.run;
    arrive_count <= arrive.count;
  end

  // Clear both tables after reset and after every job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweeping   <= 1'b1;
      sweep_line <= '0;
    end else if (job.flush) begin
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
        arrived_we[lane] = arrive_valid && arrive_run[3:0] == 4'(lane);
        arrived_waddr[lane] = LINE_W'(arrive_run >> 4);
        arrived_wdata[lane] = 32'(arrive_count);
      end
    end
  end

  ibs_ckpt_table #(
      .LINES(LINES),
      .LANES(LANES)
  ) u_committed (
      .clk(clk),
      .rst_n(rst_n),
      .we(committed_we),
      .waddr(committed_waddr),
      .wdata(committed_wdata),
      .re(lookup_re || (table_re && read_next < READ_W'(LINES))),
      .raddr(table_raddr),
      .rvalid(committed_rvalid),
      .rline(committed_rline),
      .rdata(committed_rdata),
      .corrected(committed_corrected),
      .uncorrectable(committed_uncorrectable)
  );

  ibs_ckpt_table #(
      .LINES(LINES),
      .LANES(LANES)
  ) u_arrived (
      .clk(clk),
      .rst_n(rst_n),
      .we(arrived_we),
      .waddr(arrived_waddr),
      .wdata(arrived_wdata),
      .re(lookup_re || (table_re && read_next >= READ_W'(LINES))),
      .raddr(table_raddr),
      .rvalid(arrived_rvalid),
      .rline(arrived_rline),
      .rdata(arrived_rdata),
      .corrected(arrived_corrected),
      .uncorrectable(arrived_uncorrectable)
  );

  // Header lines
  always_comb begin
    header_data[0] = header_desc;
    header_data[1] = '0;
    header_data[1][31:0] = CKPT_MAGIC;
    header_data[1][32] = !table_bad;
    header_data[2] = '0;
    header_data[3] = '0;
    if (!clear_mode) begin
      header_data[1][33] = last_valid;
      header_data[1][127:64] = header_out_count;
      header_data[1][191:128] = header_out_sum;
      header_data[1][255:192] = header_in_count;
      header_data[1][319:256] = header_in_sum;
      header_data[1][351:320] = last_valid ? 32'(last_run) : '0;
      header_data[1][383:352] = job.seed.tiles_done;
      header_data[1][511:384] = last_valid ? last_key[127:0] : '0;
      header_data[2][KEY_W_DEF-129:0] = last_valid ? last_key[KEY_W_DEF-1:128] : '0;
    end
  end

  // Read a line only when the buffer has room for it and every line in flight
  assign table_re = state == W_TABLES && read_next != READ_W'(TABLE_BEATS)
      && 32'(beat_count) + 32'(reads_in_flight) - 32'(beat_pop) < BEAT_DEPTH;
  assign table_raddr = state == W_IDLE ? lookup_line : LINE_W'(read_next);

  // Lookups share the writer's read port and happen only while it is idle
  assign lookup_valid = state == W_IDLE && committed_rvalid;
  assign lookup_rline = committed_rline;
  assign lookup_committed = committed_rdata;
  assign lookup_arrived = arrived_rdata;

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
      beat_data = clear_mode ? '0 : committed_rdata;
    end else if (arrived_rvalid) begin
      beat_push = 1'b1;
      beat_data = clear_mode ? '0 : arrived_rdata;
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
  assign beat_pop  = rec.valid && rec.ready;
  assign rec.valid = rec_valid;
  assign rec.addr  = burst_addr;
  assign rec.data  = beat_head;
  assign rec.strb  = '1;
  assign rec.beats = rec_beats;
  assign rec.last  = burst_beat == 2'(rec_beats - 3'd1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= W_IDLE;
      reads_in_flight <= '0;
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
            header_out_count <= out_count;
            header_out_sum <= out_sum;
            header_in_count <= in_count;
            header_in_sum <= in_sum;
            header_beat <= '0;
            read_next <= '0;
            table_bad <= 1'b0;
            bursts_sent <= '0;
            bursts_total <= BURST_W'(BURSTS);
            bursts_answered <= '0;
            burst_beat <= '0;
            burst_failed <= 1'b0;
            rec_beats <= 3'd4;
            burst_addr <= job.cfg.ckpt_addr;
            state <= W_DRAIN;
          end
        end

        // Every committed burst must reach the table before it is read
        W_DRAIN: begin
          if ((owed == '0 || queue_bad) && commit_we == '0 && !arrive_valid) begin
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
              burst_addr <= job.cfg.ckpt_addr + AXI_ADDR_W'(BEAT_BYTES);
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
        table_bad <= !clear_mode;
      end

      // Raise a burst when its beats are buffered
      if (!rec_valid && bursts_sent != bursts_total && state inside {W_HEADER, W_TABLES, W_FIX, W_WAIT}
          && 32'(beat_count) >= 32'(rec_beats)) begin
        rec_valid <= 1'b1;
      end
      if (beat_pop) begin
        burst_beat <= burst_beat + 1'b1;
        if (rec.last) begin
          rec_valid   <= 32'(beat_count) > 32'(rec_beats) && bursts_sent + 1'b1 != bursts_total;
          burst_beat  <= '0;
          bursts_sent <= bursts_sent + 1'b1;
          burst_addr  <= burst_addr + AXI_ADDR_W'(4 * BEAT_BYTES);
        end
      end
      if (rec.done || rec.err) begin
        bursts_answered <= bursts_answered + 1'b1;
      end
      if (rec.err) begin
        burst_failed <= 1'b1;
      end
    end
  end

  assign write_busy = state != W_IDLE;

  // Report an uncorrectable queue word as the fault of the job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.err <= '0;
      evt <= '0;
    end else begin
      err.err <= '0;
      if (pop_first_bad) begin
        err.err.valid <= 1'b1;
        err.err.unit  <= UNIT_CKPT;
        err.err.code  <= ERR_CKPT_ECC;
      end else if (committed_rvalid && committed_uncorrectable && !clear_mode) begin
        err.err.valid <= 1'b1;
        err.err.unit  <= UNIT_CKPT;
        err.err.code  <= ERR_CKPT_ECC;
        err.err.run   <= 32'(committed_rline) << 4;
      end else if (arrived_rvalid && arrived_uncorrectable && !clear_mode) begin
        err.err.valid <= 1'b1;
        err.err.unit  <= UNIT_CKPT;
        err.err.code  <= ERR_CKPT_ECC;
        err.err.run   <= 32'(arrived_rline) << 4;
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

  assign job.ckpt_idle = !sweeping && state == W_IDLE;

endmodule
