// Commit queue and drain

module ibs_ckpt_queue
  import ibs_pkg::*;
#(
    parameter  int unsigned LEVELS = 12,
    parameter  int unsigned LANES  = 16,
    parameter  int unsigned OWED_W = 10,
    localparam int unsigned LINE_W = LEVELS - 4
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic flush,
    input logic seed_last_valid,
    input logic [39:0] seed_out_count,
    input logic [MAX_RUN_W-1:0] seed_last_run,
    input logic [KEY_W_DEF-1:0] seed_last_key,

    // Lines accepted by the write manager and their bursts
    input logic line_push,
    input logic [2:0] line_count,
    input logic [3:0][MAX_RUN_W-1:0] line_runs,
    input logic [3:0][RUN_LEN_W-1:0] line_offsets,
    input logic [KEY_W_DEF-1:0] line_key,
    input logic burst_close,
    input logic burst_commit,

    // Committed counts into the table lanes
    output logic [LANES-1:0] commit_we,
    output logic [LANES-1:0][LINE_W-1:0] commit_line,
    output logic [LANES-1:0][RUN_LEN_W-1:0] commit_offset,

    // Drain state and the last committed pair
    output logic [OWED_W-1:0] owed,
    output logic queue_full,
    output logic queue_bad,
    output logic last_valid,
    output logic [MAX_RUN_W-1:0] last_run,
    output logic [KEY_W_DEF-1:0] last_key,

    // Key of the last entry before the last tile boundary
    input logic [39:0] num_entries,
    output logic [KEY_W_DEF-1:0] tile_key,

    // Queue word corrections
    output logic pop_corrected,
    output logic pop_uncorrectable,
    output logic pop_first_bad
);

  localparam int unsigned QUEUE_DEPTH = 1024;

  // Entries of one line, SECDED in two words to stay inside the code table
  typedef struct packed {
    logic [3:0][MAX_RUN_W-1:0] runs;
    logic [3:0][RUN_LEN_W-1:0] offsets;
  } entries_t;

  typedef struct packed {
    logic close;
    logic [2:0] count;
    logic [KEY_W_DEF-1:0] key;
  } line_info_t;

  localparam int unsigned ENTRIES_W = $bits(entries_t);
  localparam int unsigned INFO_W = $bits(line_info_t);
  localparam int unsigned ENTRIES_CW = ENTRIES_W + ibs_secded_pkg::chk_bits(ENTRIES_W);
  localparam int unsigned INFO_CW = INFO_W + ibs_secded_pkg::chk_bits(INFO_W);

  entries_t push_entries;
  line_info_t push_info;
  logic [ENTRIES_CW-1:0] push_entries_cw;
  logic [INFO_CW-1:0] push_info_cw;
  logic queue_push;
  logic queue_pop;
  logic queue_valid;
  logic [ENTRIES_CW+INFO_CW-1:0] queue_head;
  // Flag kept for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_empty;
  logic queue_head_empty;
  /* verilator lint_on UNUSEDSIGNAL */
  entries_t head_entries;
  line_info_t head_info;
  logic [1:0] head_corrected;
  logic [1:0] head_uncorrectable;
  logic drain_valid;
  entries_t drain_entries;
  line_info_t drain_info;
  logic [3:0] drain_pending;
  logic [3:0] drain_live;
  logic [3:0] drain_pick;
  logic drain_go;
  logic drain_finish;

  // Encode each accepted line
  assign queue_push = line_push || burst_close;

  always_comb begin
    push_entries.runs = line_runs;
    push_entries.offsets = line_offsets;
    push_info.close = burst_close;
    push_info.count = line_push ? line_count : 3'd0;
    push_info.key = line_key;
  end

  ibs_secded_enc #(
      .DATA_W(ENTRIES_W)
  ) u_entries_enc (
      .data(push_entries),
      .cw  (push_entries_cw)
  );

  ibs_secded_enc #(
      .DATA_W(INFO_W)
  ) u_info_enc (
      .data(push_info),
      .cw  (push_info_cw)
  );

  // Register the codewords, so that the macro write data starts at a flip-flop
  logic queue_push_q;
  logic [ENTRIES_CW+INFO_CW-1:0] queue_wdata_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      queue_push_q <= 1'b0;
    end else begin
      queue_push_q <= queue_push;
    end
  end

  always_ff @(posedge clk) begin
    queue_wdata_q <= {push_entries_cw, push_info_cw};
  end

  ibs_ram_fifo #(
      .WIDTH(ENTRIES_CW + INFO_CW),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n && !(flush || start)),
      .push   (queue_push_q),
      .wdata  (queue_wdata_q),
      .pop    (queue_pop),
      .rdata  (queue_head),
      .full   (queue_full),
      .empty  (queue_head_empty),
      .drained(queue_empty)
  );

  assign queue_valid = !queue_head_empty;

  // Correct the queue head
  ibs_secded_dec #(
      .DATA_W(ENTRIES_W)
  ) u_entries_dec (
      .cw(queue_head[INFO_CW+:ENTRIES_CW]),
      .data(head_entries),
      .corrected(head_corrected[0]),
      .uncorrectable(head_uncorrectable[0])
  );

  ibs_secded_dec #(
      .DATA_W(INFO_W)
  ) u_info_dec (
      .cw(queue_head[INFO_CW-1:0]),
      .data(head_info),
      .corrected(head_corrected[1]),
      .uncorrectable(head_uncorrectable[1])
  );

  // Drop entries that a later entry of the same run overwrites
  always_comb begin
    for (int i = 0; i < 4; i++) begin
      drain_live[i] = 3'(i) < drain_info.count;
      for (int j = i + 1; j < 4; j++) begin
        if (3'(j) < drain_info.count && drain_entries.runs[j] == drain_entries.runs[i]) begin
          drain_live[i] = 1'b0;
        end
      end
    end
  end

  // Write the entries of distinct lanes together, later lane conflicts wait a cycle
  always_comb begin
    drain_pick = '0;
    for (int i = 0; i < 4; i++) begin
      drain_pick[i] = drain_pending[i] && drain_live[i];
      for (int k = 0; k < i; k++) begin
        if (drain_pending[k] && drain_live[k]
            && drain_entries.runs[k][3:0] == drain_entries.runs[i][3:0]) begin
          drain_pick[i] = 1'b0;
        end
      end
    end
  end

  // Only committed bursts drain, so the word at the drain stage waits for its B response
  assign drain_go = drain_valid && owed != '0;
  assign drain_finish = drain_go && (drain_pending & drain_live & ~drain_pick) == '0;
  assign queue_pop = queue_valid && (!drain_valid || drain_finish);

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      drain_valid <= 1'b0;
      owed <= '0;
      queue_bad <= 1'b0;
      last_valid <= !rst_n || flush ? 1'b0 : seed_last_valid;
      last_run <= seed_last_run;
      last_key <= seed_last_key;
      commit_we <= '0;
    end else begin
      owed <= owed + OWED_W'(burst_commit) - OWED_W'(drain_finish && drain_info.close);

      // Load the next word, which replaces a finished one
      if (drain_go) begin
        drain_pending <= drain_pending & ~drain_pick;
      end
      if (queue_pop) begin
        drain_valid <= 1'b1;
        drain_pending <= '1;
        drain_entries <= head_entries;
        drain_info <= head_info;
        if (head_uncorrectable != '0) begin
          queue_bad <= 1'b1;
        end
      end else if (drain_finish) begin
        drain_valid <= 1'b0;
      end

      // Keep the last committed pair
      if (drain_finish && drain_info.count != '0) begin
        last_valid <= 1'b1;
        last_run   <= drain_entries.runs[2'(drain_info.count-3'd1)];
        last_key   <= drain_info.key;
      end

      // Register lane writes
      for (int lane = 0; lane < LANES; lane++) begin
        commit_we[lane] <= 1'b0;
        for (int i = 0; i < 4; i++) begin
          if (drain_go && drain_pick[i] && drain_entries.runs[i][3:0] == 4'(lane)) begin
            commit_we[lane] <= 1'b1;
            commit_line[lane] <= LINE_W'(drain_entries.runs[i] >> 4);
            commit_offset[lane] <= drain_entries.offsets[i];
          end
        end
      end
    end
  end

  // Keep the key at each run-formation tile boundary. Lines never straddle a tile, so a
  // boundary always falls at the end of a queue word.
  logic word_done;
  logic [KEY_W_DEF-1:0] word_key;
  logic [39:0] drained;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      word_done <= 1'b0;
      drained   <= !rst_n || flush ? '0 : seed_out_count;
      tile_key  <= seed_last_key;
    end else begin
      word_done <= drain_finish && drain_info.count != '0;
      if (drain_finish) begin
        drained  <= drained + 40'(drain_info.count);
        word_key <= drain_info.key;
      end
      if (word_done && (drained[LEVELS:0] == '0 || drained == num_entries)) begin
        tile_key <= word_key;
      end
    end
  end

  assign pop_corrected = queue_pop && head_corrected != '0;
  assign pop_uncorrectable = queue_pop && head_uncorrectable != '0;
  assign pop_first_bad = pop_uncorrectable && !queue_bad;

endmodule
