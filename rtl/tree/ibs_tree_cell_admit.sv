// Tree cell admission

module ibs_tree_cell_admit #(
    parameter int unsigned CH_W = 4,
    parameter bit ROOT = 1'b0,
    parameter int unsigned REQ_DEPTH = 8,
    parameter int unsigned COPIES = 1,
    localparam int unsigned NCH = 2 ** CH_W
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic run,
    input logic cred_ok,
    input logic local_mode,

    // Fill sweep
    input  logic            sweep_go,
    output logic            sweep_done,
    output logic            sweeping,
    output logic [CH_W-1:0] sweep_chan,

    // Requests from the cell above
    input  logic            req_valid,
    input  logic [CH_W-1:0] req_chan,
    input  logic [CH_W-1:0] req_next_chan,
    input  logic            req_ended,
    output logic            req_take,

    // Requests past the tile end, recorded without a slot
    output logic            skip_valid,
    output logic [CH_W-1:0] skip_chan,

    // Retries, each queued with its table tag
    input  logic            requeue,
    input  logic [CH_W-1:0] requeue_chan,
    input  logic            requeue_tag,
    input  logic            wake_enq,
    input  logic            wake_valid,
    input  logic [CH_W-1:0] wake_chan,
    input  logic [CH_W-1:0] wake_next_chan,
    input  logic            wake_tag,
    output logic            rq_take,
    output logic [CH_W-1:0] rq_chan,
    output logic            rq_tag,
    output logic            rq_empty,
    output logic            wq_take,
    output logic [CH_W-1:0] wq_chan,
    output logic            wq_tag,
    output logic            wq_empty,

    // Admitted item
    output logic            item_valid,
    output logic            item_retry,
    output logic [CH_W-1:0] item_chan,

    // Channel of the admitted item, one copy per group of read pins
    output logic [COPIES-1:0][CH_W-1:0] item_chan_copy
);

  localparam int unsigned PENDING_W = 16;

  logic sweep_take;
  logic in_avail;
  logic [CH_W-1:0] in_chan;
  logic in_ended;
  logic in_take;
  logic retry_avail;
  logic in_first;
  logic in_item;
  logic read_in;
  logic [COPIES-1:0][CH_W-1:0] in_copy;
  logic [COPIES-1:0][CH_W:0] rq_copy;
  logic [COPIES-1:0][CH_W:0] wq_copy;

  assign retry_avail = !rq_empty || !wq_empty;

  // In run formation requests go ahead of retries, which then fill the slots of skipped requests
  assign in_first = local_mode && !ROOT;

  // Pick the next item, sweep first
  always_comb begin
    sweep_take = 1'b0;
    rq_take = 1'b0;
    wq_take = 1'b0;
    in_take = 1'b0;
    in_item = 1'b0;
    skip_valid = 1'b0;
    item_valid = 1'b0;
    item_retry = 1'b0;
    item_chan = '0;
    if (run && !sweeping && in_avail && in_ended) begin
      in_take = 1'b1;
      skip_valid = 1'b1;
    end
    if (run && cred_ok) begin
      if (sweeping) begin
        sweep_take = 1'b1;
        item_valid = 1'b1;
        item_retry = 1'b1;
        item_chan  = sweep_chan;
      end else if (in_avail && !in_ended && (in_first || !retry_avail)) begin
        in_take    = 1'b1;
        in_item    = 1'b1;
        item_valid = 1'b1;
        item_chan  = in_chan;
      end else if (!rq_empty) begin
        rq_take    = 1'b1;
        item_valid = 1'b1;
        item_retry = 1'b1;
        item_chan  = rq_chan;
      end else if (!wq_empty) begin
        wq_take    = 1'b1;
        item_valid = 1'b1;
        item_retry = 1'b1;
        item_chan  = wq_chan;
      end
    end
  end

  assign skip_chan = in_chan;

  // Choose the read channel without the run and credit gates, which only decide whether an item
  // goes. It equals the item channel whenever an item is admitted.
  assign read_in   = !sweeping && in_avail && !in_ended && (in_first || !retry_avail);

  assign req_take  = in_take;

  // Form each copy from registers of its own, so that only the four selects are shared between
  // the groups of read pins. A single item channel would drive every bank address of the store.
  if (COPIES > 1) begin : g_copies
    (* keep *) logic [COPIES-1:0][CH_W-1:0] sweep_chan_r;

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        sweep_chan_r <= '0;
      end else if (sweep_go) begin
        sweep_chan_r <= '0;
      end else if (sweep_take) begin
        for (int unsigned g = 0; g < COPIES; g++) begin
          sweep_chan_r[g] <= sweep_chan_r[g] + 1'b1;
        end
      end
    end

    logic read_rq;
    logic read_wq;

    assign read_rq = !sweeping && !read_in && !rq_empty;
    assign read_wq = !sweeping && !read_in && rq_empty;

    for (genvar g = 0; g < COPIES; g++) begin : g_copy
      assign item_chan_copy[g] = {CH_W{sweeping}} & sweep_chan_r[g]
          | {CH_W{read_in}} & in_copy[g]
          | {CH_W{read_rq}} & rq_copy[g][CH_W-1:0]
          | {CH_W{read_wq}} & wq_copy[g][CH_W-1:0];
    end

    logic unused_tag;
    assign unused_tag = ^{rq_copy, wq_copy, in_item};
  end else begin : g_single
    assign item_chan_copy[0] = item_chan;

    logic unused_copy;
    assign unused_copy = ^{in_copy, rq_copy, wq_copy, in_item, read_in};
  end

  // Sweep every channel once per job
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      sweeping   <= 1'b0;
      sweep_chan <= '0;
      sweep_done <= 1'b0;
    end else begin
      sweep_done <= 1'b0;
      if (sweep_go) begin
        sweeping   <= 1'b1;
        sweep_chan <= '0;
      end else if (sweep_take) begin
        sweep_chan <= sweep_chan + 1'b1;
        if (sweep_chan == CH_W'(NCH - 1)) begin
          sweeping   <= 1'b0;
          sweep_done <= 1'b1;
        end
      end
    end
  end

  // Incoming requests, a count at the root and a queue elsewhere
  if (ROOT) begin : g_root_in
    logic [PENDING_W-1:0] pending;

    assign in_avail = pending != '0 || req_valid;
    assign in_chan  = '0;
    assign in_ended = 1'b0;
    assign in_copy  = '0;

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        pending <= '0;
      end else begin
        pending <= pending + PENDING_W'(req_valid) - PENDING_W'(in_take);
      end
    end

    logic unused_chan;
    assign unused_chan = ^{req_chan, req_next_chan, req_ended, wake_valid, wake_next_chan};
  end else begin : g_queue_in
    localparam int unsigned PTR_W = $clog2(REQ_DEPTH);
    localparam int unsigned CNT_W = $clog2(REQ_DEPTH + 1);

    logic [CH_W-1:0] q_chan[REQ_DEPTH];
    logic q_ended[REQ_DEPTH];
    logic [PTR_W-1:0] q_rd;
    logic [PTR_W-1:0] q_wr;
    logic [CNT_W-1:0] q_count;
    logic q_empty;
    logic q_push;
    logic q_pop;
    logic [CNT_W-1:0] count_next;
    logic [PTR_W-1:0] rd_next;
    logic [CH_W-1:0] head_next;
    logic woken;

    // A wake in this cycle clears the past-the-end mark of its channel
    assign q_empty = q_count == '0;
    assign in_avail = !q_empty || req_valid;
    assign in_chan = q_empty ? req_chan : q_chan[q_rd];
    assign in_ended = local_mode && !(wake_valid && woken) && (q_empty ? req_ended : q_ended[q_rd]);
    assign q_pop = in_take && !q_empty;
    assign q_push = req_valid && !(in_take && q_empty);

    // Form the channel that the queue head or the next request will carry
    assign count_next = q_count + CNT_W'(q_push) - CNT_W'(q_pop);
    assign rd_next = !q_pop ? q_rd : q_rd == PTR_W'(REQ_DEPTH - 1) ? '0 : q_rd + 1'b1;

    always_comb begin
      if (clear || count_next == '0) begin
        head_next = req_next_chan;
      end else if (q_push && q_wr == rd_next) begin
        head_next = req_chan;
      end else begin
        head_next = q_chan[rd_next];
      end
    end

    // Compare the next wake with the next head a cycle ahead, to keep the compare off the read
    // address. Both channels are exact a cycle ahead, and the wake valid still gates the match.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        woken <= 1'b0;
      end else begin
        woken <= wake_next_chan == head_next;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        q_rd <= '0;
        q_wr <= '0;
        q_count <= '0;
        for (int unsigned e = 0; e < REQ_DEPTH; e++) begin
          q_chan[e]  <= '0;
          q_ended[e] <= 1'b0;
        end
      end else begin
        for (int unsigned e = 0; e < REQ_DEPTH; e++) begin
          if (wake_valid && q_chan[e] == wake_chan) begin
            q_ended[e] <= 1'b0;
          end
        end
        if (q_push) begin
          q_chan[q_wr] <= req_chan;
          q_ended[q_wr] <= req_ended && !(wake_valid && wake_chan == req_chan);
          q_wr <= q_wr == PTR_W'(REQ_DEPTH - 1) ? '0 : q_wr + 1'b1;
        end
        if (q_pop) begin
          q_rd <= q_rd == PTR_W'(REQ_DEPTH - 1) ? '0 : q_rd + 1'b1;
        end
        q_count <= q_count + CNT_W'(q_push) - CNT_W'(q_pop);
      end
    end

    // Copy the next head
    if (COPIES > 1) begin : g_in_copies
      (* keep *) logic [COPIES-1:0][CH_W-1:0] in_chan_r;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          in_chan_r <= '0;
        end else begin
          in_chan_r <= {COPIES{head_next}};
        end
      end

      assign in_copy = in_chan_r;
    end else begin : g_in_single
      assign in_copy = '0;
    end
  end

  // Retry queues
  ibs_tree_retry_q #(
      .CH_W  (CH_W + 1),
      .NCH   (NCH),
      .COPIES(COPIES)
  ) u_requeue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (requeue),
      .push_ch  ({requeue_tag, requeue_chan}),
      .pop      (rq_take),
      .head_ch  ({rq_tag, rq_chan}),
      .head_copy(rq_copy),
      .empty    (rq_empty)
  );

  ibs_tree_retry_q #(
      .CH_W  (CH_W + 1),
      .NCH   (NCH),
      .COPIES(COPIES)
  ) u_wakeq (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (wake_enq),
      .push_ch  ({wake_tag, wake_chan}),
      .pop      (wq_take),
      .head_ch  ({wq_tag, wq_chan}),
      .head_copy(wq_copy),
      .empty    (wq_empty)
  );

endmodule
