// Chunk request queues and issue pipeline

module ibs_read_issue
  import ibs_pkg::*;
  import ibs_read_pkg::*;
#(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned AR_DEPTH = 4,
    parameter int unsigned PICK_AHEAD = 4,
    localparam int unsigned RUNS = 2 ** LEVELS,
    localparam int unsigned AR_CNT_W = $clog2(AR_DEPTH + 1)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        start,
    input  logic                        stop,
    input  logic                        flush,
    input  logic        [         12:0] num_runs,
    input  logic        [          1:0] esz,
    input  logic                        load_valid,
    output logic                        load_ready,
    input  logic        [   LEVELS-1:0] load_run,
    input  logic        [   LINE_W-1:0] load_line,
    input  logic        [RUN_LEN_W-1:0] load_length,
    input  logic        [RUN_LEN_W-1:0] load_first,
    input  logic        [RUN_LEN_W-1:0] load_arrived,
    output logic                        pick_credit,
    input  logic                        pick_valid,
    input  logic        [   LEVELS-1:0] pick_run,
    input  logic                        tag_free,
    input  logic        [TAG_IDX_W-1:0] tag_next,
    output logic                        tag_take,
    input  logic        [          5:0] alloc_count,
    input  logic        [          3:0][PTAG_LINE_W-1:0] alloc_line,
    output logic                        alloc_take,
    output logic        [          2:0] alloc_take_count,
    output logic                        drop_valid,
    output logic        [   LEVELS-1:0] drop_run,
    output logic                        name_valid,
    output logic        [TAG_IDX_W-1:0] name_tag,
    output logic        [   LEVELS-1:0] name_run,
    input  logic        [ AR_CNT_W-1:0] ar_count,
    input  logic        [ AR_CNT_W-1:0] ar_urgent_count,
    input  logic        [ AR_CNT_W-1:0] zero_count,
    output logic                        burst_valid,
    output logic        [TAG_IDX_W-1:0] burst_tag,
    output logic                        burst_urgent,
    output burst_info_t                 burst_info,
    output logic                        burst_prev_valid,
    output logic        [TAG_IDX_W-1:0] burst_prev_tag,
    output logic        [TAG_IDX_W-1:0] prev_early,
    output logic                        release_valid,
    output logic        [TAG_IDX_W-1:0] release_tag,
    output logic                        zero_valid,
    output logic        [   LEVELS-1:0] zero_run,
    output logic        [  CHUNK_W-1:0] zero_chunk,
    output logic                        ecc_corr,
    output logic                        ecc_uncorr,
    output logic        [   LEVELS-1:0] ecc_run,
    output logic                        idle
);

  localparam int unsigned AHEAD_W = $clog2(PICK_AHEAD + 1);

  // Beats holding at least one slot in [first, limit)
  function automatic logic [3:0] merge_beats(logic [1:0] size, logic [1:0] first, logic [2:0] limit);
    logic [3:0] beats;
    beats = '0;
    for (int s = 0; s < 4; s++) begin
      if (3'(s) >= {1'b0, first} && 3'(s) < limit) begin
        case (size)
          ESZ_16:  beats[0] = 1'b1;
          ESZ_32:  beats[s/2] = 1'b1;
          default: beats[s] = 1'b1;
        endcase
      end
    end
    return beats;
  endfunction

  typedef enum logic [1:0] {
    KIND_BURST = 2'd0,
    KIND_ZERO  = 2'd1,
    KIND_DROP  = 2'd2
  } kind_e;

  // Urgent queue entry, a first chunk. A resumed run that needs a seed read sends it from the
  // same entry.
  typedef struct packed {
    logic parity;
    logic seed;
    logic [LEVELS-1:0] run;
  } urgent_t;

  logic queue_rst_n;

  logic load_hold;
  logic [LEVELS-1:0] load_hold_run;
  fetch_state_t load_hold_state;
  logic load_seed;
  logic load_go;

  logic urgent_push;
  urgent_t urgent_wdata;
  logic urgent_pop;
  urgent_t urgent_head;
  logic urgent_full;
  logic urgent_empty;
  logic urgent_drained;
  logic urgent_bad;
  logic seed_sent;

  logic picked_pop;
  logic pick_bypass;
  logic pick_direct;
  logic [LEVELS-1:0] picked_head;
  logic picked_empty;
  logic [AHEAD_W-1:0] picked_count;
  logic [AHEAD_W-1:0] credits_out;
  logic credit_next;
  logic [3:0] slots_used;

  logic [12:0] first_done;
  logic [12:0] first_done_next;
  logic firsts_issued;

  logic cand_valid;
  logic [LEVELS-1:0] cand_run;
  logic cand_seed;
  logic cand_first;
  logic [2:0] inflight;
  logic [3:0] bursts;
  logic hazard;
  logic room;
  logic go;

  logic lines_ready;

  logic s0_valid;
  logic s0_urgent;
  logic s0_refill;
  logic s0_seed;
  logic [LEVELS-1:0] s0_run;
  logic [TAG_IDX_W-1:0] s0_tag;

  logic s1_valid;
  logic s1_urgent;
  logic s1_refill;
  logic s1_seed;
  logic [LEVELS-1:0] s1_run;
  logic [TAG_IDX_W-1:0] s1_tag;
  logic [STATE_CW_W-1:0] state_rdata;
  fetch_state_t state_dec;
  logic state_corr;
  logic state_uncorr;

  logic s2_valid;
  logic s2_urgent;
  logic s2_refill;
  logic s2_seed;
  logic [LEVELS-1:0] s2_run;
  logic [TAG_IDX_W-1:0] s2_tag;
  fetch_state_t s2_state;
  logic s2_corr;
  logic s2_uncorr;

  logic [1:0] first_slot;
  logic [CHUNK_W-1:0] seed_chunk;
  logic [RUN_LEN_W-1:0] entry0;
  logic [RUN_LEN_W-1:0] remaining;
  logic chunk_empty;
  logic chunk_last;
  logic [2:0] arrived_slot;
  burst_info_t info_next;
  fetch_state_t state_next;
  kind_e kind_next;

  logic s3_valid;
  logic s3_urgent;
  logic s3_refill;
  logic s3_uncorr;
  kind_e s3_kind;
  logic [LEVELS-1:0] s3_run;
  logic [TAG_IDX_W-1:0] s3_tag;
  burst_info_t s3_info;
  fetch_state_t s3_state;
  logic s3_prev_valid;
  logic [TAG_IDX_W-1:0] s3_prev_tag;
  logic s3_write;

  logic write_next;
  logic [LEVELS-1:0] waddr_next;
  fetch_state_t wfields_next;
  logic [STATE_CW_W-1:0] wdata_next;
  logic state_we;
  logic [LEVELS-1:0] state_waddr;
  logic [STATE_CW_W-1:0] state_wdata;

  assign queue_rst_n = rst_n && !start && !stop && !flush;
  assign load_ready = !load_hold;

  // Hold one load for the urgent queue
  assign s3_write = s3_valid && s3_kind != KIND_DROP;
  assign load_go = load_hold && !s3_write && !urgent_full;

  always_ff @(posedge clk) begin
    if (!rst_n || start || stop || flush) begin
      load_hold <= 1'b0;
    end else begin
      if (load_valid && load_ready) begin
        load_hold <= 1'b1;
      end else if (load_go) begin
        load_hold <= 1'b0;
      end
    end
  end

  // A resumed run whose first entry opens a chunk reads the chunk before it for the seed entry
  always_ff @(posedge clk) begin
    if (load_valid && load_ready) begin
      load_hold_run <= load_run;
      load_seed <= load_first != '0 && load_first[1:0] == 2'd0 && load_first < load_length;
      load_hold_state.line <= load_line;
      load_hold_state.length <= load_length;
      load_hold_state.arrived <= load_arrived;
      load_hold_state.next_chunk <= load_first[RUN_LEN_W-1:2];
      load_hold_state.first_slot <= load_first[1:0];
      load_hold_state.started <= 1'b0;
      load_hold_state.prev_valid <= 1'b0;
      load_hold_state.prev_tag <= '0;
    end
  end

  // Queue first chunks, one entry per run at most
  assign urgent_push = load_go;

  always_comb begin
    urgent_wdata.seed = load_seed;
    urgent_wdata.run = load_hold_run;
    urgent_wdata.parity = ^{urgent_wdata.seed, urgent_wdata.run};
  end

  ibs_ram_fifo #(
      .WIDTH($bits(urgent_t)),
      .DEPTH(RUNS)
  ) u_urgent (
      .clk    (clk),
      .rst_n  (queue_rst_n),
      .push   (urgent_push),
      .wdata  (urgent_wdata),
      .pop    (urgent_pop),
      .rdata  (urgent_head),
      .full   (urgent_full),
      .empty  (urgent_empty),
      .drained(urgent_drained)
  );

  assign urgent_bad = ^urgent_head;

  // Hold forecast picks until they enter the issue pipeline. The credits bound them.
  /* verilator lint_off PINCONNECTEMPTY */
  ibs_fifo #(
      .WIDTH(LEVELS),
      .DEPTH(PICK_AHEAD)
  ) u_picked (
      .clk  (clk),
      .rst_n(queue_rst_n),
      .push (pick_valid && !pick_direct),
      .wdata(pick_run),
      .pop  (picked_pop),
      .rdata(picked_head),
      .full (),
      .empty(picked_empty),
      .count(picked_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Take the urgent head first, then picks. A pick that finds its queue empty is taken in its
  // own cycle. The seed read of a resumed run leaves its entry at the head for the first chunk.
  assign pick_bypass = urgent_empty && picked_empty && pick_valid;
  assign pick_direct = pick_bypass && go;

  always_comb begin
    cand_valid = !picked_empty || pick_bypass;
    cand_run   = picked_empty ? pick_run : picked_head;
    cand_seed  = 1'b0;
    cand_first = 1'b0;
    if (!urgent_empty) begin
      cand_valid = !urgent_bad;
      cand_run   = urgent_head.run;
      cand_seed  = urgent_head.seed && !seed_sent;
      cand_first = !cand_seed;
    end
  end

  // Hold a run while an older request for it is between read and write-back
  assign inflight = 3'(s0_valid) + 3'(s1_valid) + 3'(s2_valid) + 3'(s3_valid);
  assign hazard = (s0_valid && s0_run == cand_run) || (s1_valid && s1_run == cand_run) ||
      (s2_valid && s2_run == cand_run) ||
      (s3_valid && s3_run == cand_run);

  // Count the pick-ahead: requests in the pipeline and bursts waiting for an ARID
  assign bursts = 4'(inflight) + 4'(ar_count) + 4'(ar_urgent_count);
  assign room = 32'(bursts) < PICK_AHEAD && 32'(zero_count) + 32'(inflight) < AR_DEPTH;

  // Every request in the pipeline may take a chunk's lines at the end of it. Asking for no more
  // keeps a run that holds no chunk from waiting on lines that admission does not promise.
  assign lines_ready = 32'(alloc_count) >= (32'(inflight) + 1) << esz;
  assign go = !stop && !flush && tag_free && cand_valid && !hazard && room && lines_ready;

  assign tag_take = go;
  assign name_valid = s0_valid;
  assign name_tag = s0_tag;
  assign name_run = s0_run;
  assign urgent_pop = !urgent_empty && ((go && !cand_seed) || (!stop && !flush && urgent_bad));
  assign picked_pop = go && urgent_empty && !picked_empty;

  always_ff @(posedge clk) begin
    if (!queue_rst_n) begin
      seed_sent <= 1'b0;
    end else if (urgent_pop) begin
      seed_sent <= 1'b0;
    end else if (go && cand_seed) begin
      seed_sent <= 1'b1;
    end
  end

  // Offer a freed slot to staging only while no urgent request waits. Credits already out count
  // as taken, so every pick finds its slot in the picked queue.
  assign slots_used = bursts + 4'(picked_count) + 4'(credits_out);
  assign credit_next = queue_rst_n && firsts_issued && urgent_empty &&
      32'(slots_used) < PICK_AHEAD;

  // Staging keeps its credits through a stop and drops them at start and flush, like this count.
  // A pick that comes during a stop is counted and dropped.
  always_ff @(posedge clk) begin
    if (!rst_n || start || flush) begin
      pick_credit <= 1'b0;
      credits_out <= '0;
    end else begin
      pick_credit <= credit_next;
      credits_out <= credits_out + AHEAD_W'(credit_next) - AHEAD_W'(pick_valid);
    end
  end

  // Count first chunks, so that no pick goes ahead of a first chunk
  always_comb begin
    first_done_next = first_done;
    // Count first loads only, so reloads leave the count alone
    if (go && !urgent_empty && cand_first && first_done != num_runs) begin
      first_done_next = first_done + 1'b1;
    end
  end

  // Compare with num_runs ahead of the register, to keep the compare out of
  // the path from the queue heads to the fetch-state read address
  always_ff @(posedge clk) begin
    if (!rst_n || start || flush) begin
      first_done    <= '0;
      firsts_issued <= 1'b0;
    end else begin
      first_done    <= first_done_next;
      firsts_issued <= first_done_next == num_runs;
    end
  end

  // Register the request ahead of the fetch-state read. Its address fans out
  // to every macro of the RAM, so it must come straight from a flop.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s0_valid <= 1'b0;
    end else begin
      s0_valid <= go;
    end
  end

  always_ff @(posedge clk) begin
    s0_urgent <= !urgent_empty;
    s0_refill <= urgent_empty;
    s0_seed <= cand_seed;
    s0_run <= cand_run;
    s0_tag <= tag_next;
  end

  // Read the fetch state
  ibs_ram_1r1w #(
      .WIDTH(STATE_CW_W),
      .DEPTH(RUNS)
  ) u_state (
      .clk  (clk),
      .we   (state_we),
      .waddr(state_waddr),
      .wdata(state_wdata),
      .re   (s0_valid),
      .raddr(s0_run),
      .rdata(state_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
    end else begin
      s1_valid <= s0_valid;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_urgent <= s0_urgent;
    s1_refill <= s0_refill;
    s1_seed <= s0_seed;
    s1_run <= s0_run;
    s1_tag <= s0_tag;
  end

  // Correct the fetch state
  ibs_secded_dec #(
      .DATA_W(STATE_W)
  ) u_state_dec (
      .cw           (state_rdata),
      .data         (state_dec),
      .corrected    (state_corr),
      .uncorrectable(state_uncorr)
  );

  always_ff @(posedge clk) begin
    s2_urgent <= s1_urgent;
    s2_refill <= s1_refill;
    s2_seed <= s1_seed;
    s2_run <= s1_run;
    s2_tag <= s1_tag;
    s2_state <= state_dec;
    s2_corr <= state_corr;
    s2_uncorr <= state_uncorr;
  end

  // Place the next chunk within the run
  assign first_slot = s2_state.started ? 2'd0 : s2_state.first_slot;
  assign entry0 = {s2_state.next_chunk, 2'b00};
  assign remaining = s2_state.length - entry0;
  assign chunk_empty = s2_state.length <= (entry0 | RUN_LEN_W'(first_slot));
  assign chunk_last = remaining <= RUN_LEN_W'(4);

  always_comb begin
    if (s2_state.arrived[RUN_LEN_W-1:2] < s2_state.next_chunk) begin
      arrived_slot = 3'd0;
    end else if (s2_state.arrived[RUN_LEN_W-1:2] == s2_state.next_chunk) begin
      arrived_slot = {1'b0, s2_state.arrived[1:0]};
    end else begin
      arrived_slot = 3'd4;
    end
  end

  assign seed_chunk = s2_state.next_chunk - 1'b1;

  always_comb begin
    info_next.run = MAX_RUN_W'(s2_run);
    info_next.half = s2_state.next_chunk[0];
    info_next.offset = entry0 | RUN_LEN_W'(first_slot);
    info_next.first = first_slot;
    info_next.limit = chunk_last ? remaining[2:0] : 3'd4;
    info_next.count_from = arrived_slot > {1'b0, first_slot} ? arrived_slot : {1'b0, first_slot};
    info_next.last = chunk_last;
    info_next.seed = !s2_state.started && first_slot != 2'd0;
    info_next.seed_slot = first_slot - 2'd1;
    info_next.seed_only = 1'b0;
    info_next.line = s2_state.line + (LINE_W'(s2_state.next_chunk) << esz);
    info_next.len = 2'((3'd1 << esz) - 3'd1);
    info_next.line_valid = merge_beats(esz, first_slot, info_next.limit);
    info_next.pool_line = '0;
    if (s2_seed) begin
      info_next.half = seed_chunk[0];
      info_next.offset = {seed_chunk, 2'd3};
      info_next.first = 2'd3;
      info_next.limit = 3'd4;
      info_next.count_from = 3'd4;
      info_next.last = 1'b0;
      info_next.seed = 1'b1;
      info_next.seed_slot = 2'd3;
      info_next.seed_only = 1'b1;
      info_next.line = s2_state.line + (LINE_W'(seed_chunk) << esz);
      info_next.line_valid = '0;
    end
  end

  // A seed read links the first chunk behind it and leaves the run unstarted
  always_comb begin
    state_next = s2_state;
    state_next.started = 1'b1;
    kind_next = KIND_DROP;
    if (s2_seed) begin
      state_next.started = s2_state.started;
      if (!s2_uncorr && !s2_state.started) begin
        kind_next = KIND_BURST;
        state_next.prev_valid = 1'b1;
        state_next.prev_tag = s2_tag;
      end
    end else if (!s2_uncorr && !chunk_empty) begin
      kind_next = KIND_BURST;
      state_next.next_chunk = s2_state.next_chunk + 1'b1;
      state_next.prev_valid = 1'b1;
      state_next.prev_tag = s2_tag;
    end else if (!s2_uncorr && !s2_state.started) begin
      kind_next = KIND_ZERO;
      state_next.next_chunk = s2_state.next_chunk + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    s3_urgent <= s2_urgent;
    s3_refill <= s2_refill;
    s3_uncorr <= s2_uncorr;
    s3_kind <= kind_next;
    s3_run <= s2_run;
    s3_tag <= s2_tag;
    s3_info <= info_next;
    s3_state <= state_next;
    s3_prev_valid <= s2_state.prev_valid;
    s3_prev_tag <= s2_state.prev_tag;
  end

  // Write back the fetch state or a newly loaded run, from flops for the same
  // reason as the read address. A request reads the RAM a cycle after it is
  // picked, so the write lands before any later read of the run.
  assign write_next   = s3_write || load_go;
  assign waddr_next   = s3_write ? s3_run : load_hold_run;
  assign wfields_next = s3_write ? s3_state : load_hold_state;

  ibs_secded_enc #(
      .DATA_W(STATE_W)
  ) u_state_enc (
      .data(wfields_next),
      .cw  (wdata_next)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_we <= 1'b0;
    end else begin
      state_we <= write_next;
    end
  end

  always_ff @(posedge clk) begin
    state_waddr <= waddr_next;
    state_wdata <= wdata_next;
  end

  // Take a payload line for every beat that carries an entry to merge
  always_comb begin
    logic [2:0] taken;
    taken = '0;
    burst_info = s3_info;
    for (int b = 0; b < 4; b++) begin
      burst_info.pool_line[b] = alloc_line[taken[1:0]];
      taken = taken + 3'(s3_info.line_valid[b]);
    end
    alloc_take_count = taken;
  end

  assign burst_valid = s3_valid && s3_kind == KIND_BURST;
  assign burst_tag = s3_tag;
  assign burst_urgent = s3_urgent;
  assign alloc_take = burst_valid && alloc_take_count != '0;

  // Tell staging of a refill that found no chunk left
  assign drop_valid = s3_valid && s3_kind == KIND_DROP && s3_refill && !s3_uncorr;
  assign drop_run = s3_run;
  assign burst_prev_valid = s3_prev_valid;
  assign burst_prev_tag = s3_prev_tag;
  assign prev_early = s2_state.prev_tag;
  assign release_valid = s3_valid && s3_kind != KIND_BURST;
  assign release_tag = s3_tag;
  assign zero_valid = s3_valid && s3_kind == KIND_ZERO;
  assign zero_run = s3_run;
  assign zero_chunk = s3_info.offset[RUN_LEN_W-1:2];

  // Report state errors
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ecc_corr   <= 1'b0;
      ecc_uncorr <= 1'b0;
    end else begin
      ecc_corr   <= s2_valid && s2_corr;
      ecc_uncorr <= (s2_valid && s2_uncorr) || (urgent_pop && urgent_bad);
    end
  end

  always_ff @(posedge clk) begin
    ecc_run <= s2_valid ? s2_run : urgent_head.run;
  end

  assign idle = !load_hold && urgent_drained && picked_empty && !s0_valid &&
      !s1_valid && !s2_valid && !s3_valid && !state_we;

endmodule
