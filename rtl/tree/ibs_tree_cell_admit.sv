// Tree cell admission

module ibs_tree_cell_admit #(
    parameter int unsigned CH_W = 4,
    parameter bit ROOT = 1'b0,
    parameter int unsigned REQ_DEPTH = 8,
    localparam int unsigned NCH = 2 ** CH_W
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic run,
    input logic cred_ok,

    // Fill sweep
    input  logic sweep_go,
    output logic sweep_done,
    output logic sweeping,

    // Requests from the cell above
    input  logic            req_valid,
    input  logic [CH_W-1:0] req_chan,
    output logic            req_take,

    // Retries, each queued with its table tag
    input  logic            requeue,
    input  logic [CH_W-1:0] requeue_chan,
    input  logic            requeue_tag,
    input  logic            wake_enq,
    input  logic [CH_W-1:0] wake_chan,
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
    output logic [CH_W-1:0] item_chan
);

  localparam int unsigned PENDING_W = 16;

  logic [CH_W-1:0] sweep_chan;
  logic sweep_take;
  logic in_avail;
  logic [CH_W-1:0] in_chan;
  logic in_take;

  // Pick the next item, sweep and retries ahead of requests
  always_comb begin
    sweep_take = 1'b0;
    rq_take = 1'b0;
    wq_take = 1'b0;
    in_take = 1'b0;
    item_valid = 1'b0;
    item_retry = 1'b0;
    item_chan = '0;
    if (run && cred_ok) begin
      item_valid = sweeping || !rq_empty || !wq_empty || in_avail;
      item_retry = sweeping || !rq_empty || !wq_empty;
      if (sweeping) begin
        sweep_take = 1'b1;
        item_chan  = sweep_chan;
      end else if (!rq_empty) begin
        rq_take   = 1'b1;
        item_chan = rq_chan;
      end else if (!wq_empty) begin
        wq_take   = 1'b1;
        item_chan = wq_chan;
      end else if (in_avail) begin
        in_take   = 1'b1;
        item_chan = in_chan;
      end
    end
  end

  assign req_take = in_take;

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

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        pending <= '0;
      end else begin
        pending <= pending + PENDING_W'(req_valid) - PENDING_W'(in_take);
      end
    end

    logic unused_chan;
    assign unused_chan = ^req_chan;
  end else begin : g_queue_in
    logic q_empty;
    logic [CH_W-1:0] q_head;
    logic q_push;
    logic q_pop;
    logic q_full;
    logic [$clog2(REQ_DEPTH+1)-1:0] q_count;

    assign in_avail = !q_empty || req_valid;
    assign in_chan = q_empty ? req_chan : q_head;
    assign q_pop = in_take && !q_empty;
    assign q_push = req_valid && !(in_take && q_empty);

    ibs_fifo #(
        .WIDTH(CH_W),
        .DEPTH(REQ_DEPTH)
    ) u_req_q (
        .clk  (clk),
        .rst_n(rst_n && !clear),
        .push (q_push),
        .wdata(req_chan),
        .pop  (q_pop),
        .rdata(q_head),
        .full (q_full),
        .empty(q_empty),
        .count(q_count)
    );

    logic unused_q;
    assign unused_q = q_full ^ ^q_count;
  end

  // Retry queues
  ibs_tree_retry_q #(
      .CH_W(CH_W + 1),
      .NCH (NCH)
  ) u_requeue (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .push   (requeue),
      .push_ch({requeue_tag, requeue_chan}),
      .pop    (rq_take),
      .head_ch({rq_tag, rq_chan}),
      .empty  (rq_empty)
  );

  ibs_tree_retry_q #(
      .CH_W(CH_W + 1),
      .NCH (NCH)
  ) u_wakeq (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .push   (wake_enq),
      .push_ch({wake_tag, wake_chan}),
      .pop    (wq_take),
      .head_ch({wq_tag, wq_chan}),
      .empty  (wq_empty)
  );

endmodule
