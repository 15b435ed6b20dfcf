// Merge tree cell

module ibs_tree_cell #(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned LEVEL = 1,
    parameter int unsigned KEY_W = 132,
    parameter int unsigned LOOK = 3,
    parameter int unsigned SRC_LAT = 1,
    parameter int unsigned OWED_INIT = 8,
    parameter int unsigned OWED_W = 4,
    parameter int unsigned REQ_DEPTH = 8,
    parameter int unsigned CREDITS = 8,
    parameter int unsigned TABLE_MAX = 256,
    parameter int unsigned READ_COPIES = 1,
    parameter int unsigned PUSH_COPIES = 1,
    parameter int unsigned WAKE_COPIES = 1,
    localparam bit ROOT = LEVEL == 1,
    localparam bit LEAF = LEVEL == LEVELS,
    localparam int unsigned ENT_W = KEY_W + LEVELS + ibs_pkg::ENT_FIXED_W,
    localparam int unsigned CH_W = LEVEL > 1 ? LEVEL - 1 : 1,
    localparam int unsigned IN_W = CH_W + 1,
    localparam int unsigned LOOK_W = $clog2(LOOK + 1)
) (
    input logic clk,
    input logic rst_n,

    // Job control
    input  logic start,
    input  logic clear,
    input  logic run,
    input  logic local_mode,
    input  logic sweep_go,
    output logic sweep_done,
    output logic busy,

    // Requests from the cell above, or out.req pulses at the root
    input  logic            req_valid,
    input  logic [CH_W-1:0] req_chan,
    input  logic [CH_W-1:0] req_next_chan,
    output logic            req_take,

    // Pushes into the cell above, or the tree output at the root
    output logic                             push_valid,
    output logic [       CH_W-1:0]           push_chan,
    output logic [PUSH_COPIES-1:0][CH_W-1:0] push_chan_copy,
    output logic [      ENT_W-1:0]           push_ent,

    // Refill requests to the cell below
    output logic            ref_valid,
    output logic [IN_W-1:0] ref_chan,
    output logic [IN_W-1:0] ref_next_chan,
    input  logic            ref_take,

    // Input source read
    output logic                              rd_valid,
    output logic [       CH_W-1:0]            rd_chan,
    output logic [READ_COPIES-1:0][ CH_W-1:0] rd_chan_copy,
    input  logic [       LOOK-1:0][ENT_W-1:0] snap_a,
    input  logic [       LOOK-1:0][ENT_W-1:0] snap_b,
    input  logic [     LOOK_W-1:0]            snap_cnt_a,
    input  logic [     LOOK_W-1:0]            snap_cnt_b,
    input  logic [       LOOK-1:0]            snap_corr_a,
    input  logic [       LOOK-1:0]            snap_corr_b,
    input  logic [       LOOK-1:0]            snap_bad_a,
    input  logic [       LOOK-1:0]            snap_bad_b,

    // Input source live state, now and for the next cycle
    output logic [CH_W-1:0] q_chan,
    output logic [CH_W-1:0] q_next_chan,
    input  logic            q_a_some,
    input  logic            q_a_more,
    input  logic            q_a_fin,
    input  logic            q_b_some,
    input  logic            q_b_more,
    input  logic            q_b_fin,

    // Input source pop
    output logic                          pop_valid,
    output logic [              IN_W-1:0] pop_idx,
    output logic [             KEY_W-1:0] pop_key,
    output logic [ibs_pkg::ENT_POS_W-1:0] pop_pos,

    // Input source wake
    input logic                             wake_valid,
    input logic [       CH_W-1:0]           wake_chan,
    input logic [WAKE_COPIES-1:0][CH_W-1:0] wake_next_chan,
    input logic                             wake_a_ok,
    input logic                             wake_b_ok,
    input logic                             wake_to_a,
    input logic                             wake_to_b,

    // Faults and events
    output logic                     clearing,
    output logic                     table_bad,
    output logic          [CH_W-1:0] table_chan,
    output ibs_pkg::err_t            err,
    output logic                     evt_defer,
    output logic                     evt_parity,
    output logic                     evt_corr,
    output logic                     evt_uncorr
);

  import ibs_pkg::*;

  localparam int unsigned PEND = SRC_LAT + 1;
  localparam int unsigned PEND_W = $clog2(PEND + 1);
  localparam int unsigned EOT_BIT = 0;
  localparam int unsigned RUN_LSB = ENT_RUN_LSB;
  localparam int unsigned CRED_W = $clog2(CREDITS + 1);
  localparam int unsigned FLIGHT_W = $clog2(SRC_LAT + 3);

  typedef struct packed {
    logic valid;
    logic retry;
    logic [CH_W-1:0] chan;
  } item_t;

  // Channel state

  logic [OWED_W-1:0] owed;
  logic queued;
  logic exh_a;
  logic exh_b;
  logic requeue_tag;
  logic [OWED_W-1:0] wake_owed;
  logic wake_queued;
  logic wake_exh_a;
  logic wake_exh_b;
  logic wake_tag;
  logic [OWED_W-1:0] owed_new;
  logic exh_a_new;
  logic exh_b_new;
  logic cur_half;
  logic fin_sent;

  // Admission

  logic [CRED_W-1:0] credits;
  logic cred_ok;
  logic sweeping;
  logic [CH_W-1:0] sweep_chan;
  logic rq_empty;
  logic rq_take;
  logic [CH_W-1:0] rq_chan;
  logic rq_tag;
  logic wq_empty;
  logic wq_take;
  logic [CH_W-1:0] wq_chan;
  logic wq_tag;
  logic requeue;
  logic wake_enq;
  logic req_ended;
  logic skip_valid;
  logic [CH_W-1:0] skip_chan;
  item_t r_item;
  item_t pipe[SRC_LAT];
  item_t c1;
  item_t c2;

  assign cred_ok = LEAF || credits != '0;

  ibs_tree_cell_admit #(
      .CH_W     (CH_W),
      .ROOT     (ROOT),
      .REQ_DEPTH(REQ_DEPTH),
      .COPIES   (READ_COPIES)
  ) u_admit (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .run           (run),
      .cred_ok       (cred_ok),
      .local_mode    (local_mode),
      .sweep_go      (sweep_go),
      .sweep_done    (sweep_done),
      .sweeping      (sweeping),
      .sweep_chan    (sweep_chan),
      .req_valid     (req_valid),
      .req_chan      (req_chan),
      .req_next_chan (req_next_chan),
      .req_ended     (req_ended),
      .req_take      (req_take),
      .skip_valid    (skip_valid),
      .skip_chan     (skip_chan),
      .requeue       (requeue),
      .requeue_chan  (c2.chan),
      .requeue_tag   (requeue_tag),
      .wake_enq      (wake_enq),
      .wake_valid    (wake_valid),
      .wake_chan     (wake_chan),
      .wake_next_chan(wake_next_chan[0]),
      .wake_tag      (wake_tag),
      .rq_take       (rq_take),
      .rq_chan       (rq_chan),
      .rq_tag        (rq_tag),
      .rq_empty      (rq_empty),
      .wq_take       (wq_take),
      .wq_chan       (wq_chan),
      .wq_tag        (wq_tag),
      .wq_empty      (wq_empty),
      .item_valid    (r_item.valid),
      .item_retry    (r_item.retry),
      .item_chan     (r_item.chan),
      .item_chan_copy(rd_chan_copy)
  );

  assign rd_valid = r_item.valid;
  assign rd_chan  = r_item.chan;

  // Kept for the bound checker
  logic unused_admit;
  assign unused_admit = ^{rq_empty, wq_empty};

  // Pipeline from read to compare

  assign c1 = pipe[SRC_LAT-1];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int unsigned s = 0; s < SRC_LAT; s++) begin
        pipe[s] <= '0;
      end
      c2 <= '0;
    end else begin
      pipe[0] <= r_item;
      for (int unsigned s = 1; s < SRC_LAT; s++) begin
        pipe[s] <= pipe[s-1];
      end
      c2 <= c1;
    end
  end

  // Compare stage and head selection
  logic [PEND_W-1:0] pend_a;
  logic [PEND_W-1:0] pend_b;
  logic [LOOK_W-1:0] cnt_a_q;
  logic [LOOK_W-1:0] cnt_b_q;
  logic a_lt_b;
  logic [ENT_W-1:0] head_a;
  logic [ENT_W-1:0] head_b;
  logic head_a_dpar;
  logic head_b_dpar;
  logic head_a_pbad;
  logic head_b_pbad;
  logic head_a_corr;
  logic head_b_corr;
  logic head_a_ebad;
  logic head_b_ebad;

  ibs_tree_cell_cmp #(
      .LEVELS(LEVELS),
      .KEY_W (KEY_W),
      .LOOK  (LOOK),
      .LEAF  (LEAF),
      .PEND_W(PEND_W)
  ) u_cmp (
      .clk        (clk),
      .rst_n      (rst_n),
      .snap_a     (snap_a),
      .snap_b     (snap_b),
      .snap_cnt_a (snap_cnt_a),
      .snap_cnt_b (snap_cnt_b),
      .snap_corr_a(snap_corr_a),
      .snap_corr_b(snap_corr_b),
      .snap_bad_a (snap_bad_a),
      .snap_bad_b (snap_bad_b),
      .pend_a     (pend_a),
      .pend_b     (pend_b),
      .head_a     (head_a),
      .head_b     (head_b),
      .cnt_a_q    (cnt_a_q),
      .cnt_b_q    (cnt_b_q),
      .a_lt_b     (a_lt_b),
      .head_a_dpar(head_a_dpar),
      .head_b_dpar(head_b_dpar),
      .head_a_pbad(head_a_pbad),
      .head_b_pbad(head_b_pbad),
      .head_a_corr(head_a_corr),
      .head_b_corr(head_b_corr),
      .head_a_ebad(head_a_ebad),
      .head_b_ebad(head_b_ebad)
  );

  // Decision

  logic head_a_ok;
  logic head_b_ok;
  logic pair_ok;
  logic done_a;
  logic done_b;

  logic stale;
  logic both_fin;
  logic take_a;
  logic can_serve;
  logic serve;
  logic fin_push;
  logic defer;
  logic recover;
  logic [ENT_W-1:0] win_ent;
  logic win_dpar;
  logic win_eot;
  logic other_done;
  logic pass_eot;
  logic need_a;
  logic need_b;
  logic ready_a_now;
  logic ready_b_now;
  logic wake_here;
  logic wake_ready;
  logic [FLIGHT_W-1:0] behind;
  logic [FLIGHT_W-1:0] wake_flight;
  logic end_set;

  assign q_chan = c2.chan;
  assign q_next_chan = c1.chan;

  // Count pops still in flight on this channel
  ibs_tree_cell_pend #(
      .CH_W   (CH_W),
      .SRC_LAT(SRC_LAT)
  ) u_pend (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .c1_chan (c1.chan),
      .c2_valid(c2.valid),
      .c2_chan (c2.chan),
      .pop_a   (serve && take_a),
      .pop_b   (serve && !take_a),
      .pend_a  (pend_a),
      .pend_b  (pend_b)
  );

  assign head_a_ok = PEND_W'(pend_a) < PEND_W'(cnt_a_q);
  assign head_b_ok = PEND_W'(pend_b) < PEND_W'(cnt_b_q);
  assign pair_ok = (PEND_W + 1)'(pend_a) + (PEND_W + 1)'(pend_b) < (PEND_W + 1)'(LOOK);
  assign done_a = q_a_fin || exh_a;
  assign done_b = q_b_fin || exh_b;
  assign both_fin = q_a_fin && q_b_fin;
  assign stale = c2.retry && owed == '0 || ROOT && fin_sent;

  // Pick the winner side and check that its data is here
  always_comb begin
    take_a = 1'b0;
    can_serve = 1'b0;
    recover = 1'b0;
    if (ROOT && local_mode) begin
      take_a = !cur_half;
      if (cur_half ? q_b_fin : q_a_fin) begin
        take_a = cur_half;
      end
      can_serve = take_a ? head_a_ok : head_b_ok;
    end else if (done_a && done_b) begin
      recover = 1'b1;
    end else if (done_b) begin
      take_a = 1'b1;
      can_serve = head_a_ok;
    end else if (done_a) begin
      take_a = 1'b0;
      can_serve = head_b_ok;
    end else begin
      take_a = a_lt_b;
      can_serve = head_a_ok && head_b_ok && pair_ok;
    end
  end

  assign fin_push = c2.valid && !stale && both_fin;
  assign serve = c2.valid && !stale && !both_fin && can_serve;
  assign defer = c2.valid && !stale && !both_fin && !can_serve;

  assign win_ent = take_a ? head_a : head_b;
  assign win_dpar = take_a ? head_a_dpar : head_b_dpar;
  assign win_eot = win_ent[EOT_BIT];
  assign other_done = take_a ? done_b : done_a;
  assign pass_eot = ROOT && local_mode ? win_eot : win_eot && other_done;

  // Pop the winner
  assign pop_valid = serve;
  assign pop_idx = {c2.chan, !take_a};
  assign pop_key = win_ent[RUN_LSB+LEVELS+:KEY_W];
  assign pop_pos = win_ent[ENT_POS_LSB+:ENT_POS_W];
  assign ref_next_chan = pop_idx;

  // Mark the channel past its tile end until the next push wakes it. A finished input gets no
  // later push, so a tile end that finishes the channel is left unmarked and its next request
  // pushes the finished entry.
  assign end_set = serve && pass_eot && local_mode && !ROOT && !(take_a ? q_b_fin : q_a_fin)
      && !(wake_valid && wake_chan == c2.chan);

  // In run formation the root drains one half, and the other half must not hold back its retries
  assign need_a = !(ROOT && local_mode) || (cur_half ? q_b_fin : !q_a_fin);
  assign need_b = !(ROOT && local_mode) || (cur_half ? !q_b_fin : q_a_fin);

  // Inputs showing a head after this decision, counting its pop and a push landing now
  assign wake_here = wake_valid && c2.valid && wake_chan == c2.chan;
  assign ready_a_now = (serve && take_a ? q_a_more : q_a_some) || q_a_fin || exh_a_new
      || !need_a || wake_here && wake_to_a;
  assign ready_b_now = (serve && !take_a ? q_b_more : q_b_some) || q_b_fin || exh_b_new
      || !need_b || wake_here && wake_to_b;

  // Retries on their way
  logic [SRC_LAT-1:0][CH_W+1:0] pipe_bits;
  logic sweep_c2;
  logic sweep_wake;

  for (genvar s = 0; s < SRC_LAT; s++) begin : g_pipe_bits
    assign pipe_bits[s] = pipe[s];
  end

  // Compare the wake against a read copy of the item channel at the leaf, which is exact while
  // the item is valid, to keep the compare off the loaded item channel
  item_t flight_item;

  assign flight_item.valid = r_item.valid;
  assign flight_item.retry = r_item.retry;
  assign flight_item.chan  = LEAF && READ_COPIES > 1 ? rd_chan_copy[READ_COPIES-1] : r_item.chan;

  ibs_tree_cell_flight #(
      .CH_W   (CH_W),
      .SRC_LAT(SRC_LAT)
  ) u_flight (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .start         (start),
      .sweep_go      (sweep_go),
      .sweeping      (sweeping),
      .sweep_chan    (sweep_chan),
      .pipe          (pipe_bits),
      .item          (flight_item),
      .c1_chan       (c1.chan),
      .c2_chan       (c2.chan),
      .wake_chan     (wake_chan),
      .wake_next_chan(wake_next_chan[0]),
      .behind        (behind),
      .wake_flight   (wake_flight),
      .sweep_c2      (sweep_c2),
      .sweep_wake    (sweep_wake)
  );

  // Queue a channel only while it owes more than the retries already on their way, so that no
  // retry reaches the compare with nothing owed
  assign requeue = !queued && (c2.retry && serve || defer)
      && 32'(owed_new) > 32'(behind) + 32'(sweep_c2) && ready_a_now && ready_b_now;
  assign wake_ready = wake_here
      ? 32'(owed_new) > 32'(behind) + 32'(sweep_c2) && ready_a_now && ready_b_now
      : 32'(wake_owed) > 32'(wake_flight) + 32'(sweep_wake)
        && (wake_a_ok || wake_exh_a || !need_a) && (wake_b_ok || wake_exh_b || !need_b);
  assign wake_enq = wake_valid && !wake_queued && wake_ready
      && !(requeue && wake_here) && !clearing;

  // Next channel state
  always_comb begin
    owed_new  = owed;
    exh_a_new = exh_a;
    exh_b_new = exh_b;

    // Clear the owed count when both inputs are finished, one finished entry serves them all
    if (c2.valid && !stale) begin
      if (fin_push) begin
        owed_new = '0;
      end else if (c2.retry && serve) begin
        owed_new = owed - 1'b1;
      end else if (!c2.retry && defer) begin
        owed_new = owed + 1'b1;
      end
    end

    if (defer && recover) begin
      exh_a_new = 1'b0;
      exh_b_new = 1'b0;
    end
    if (serve && win_eot && !(ROOT && local_mode)) begin
      if (other_done) begin
        exh_a_new = 1'b0;
        exh_b_new = 1'b0;
      end else if (take_a) begin
        exh_a_new = 1'b1;
      end else begin
        exh_b_new = 1'b1;
      end
    end
  end

  ibs_tree_cell_table #(
      .CH_W       (CH_W),
      .OWED_W     (OWED_W),
      .OWED_INIT  (OWED_INIT),
      .TABLE_MAX  (TABLE_MAX),
      .WAKE_COPIES(WAKE_COPIES)
  ) u_table (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .start         (start),
      .clearing      (clearing),
      .next_chan     (c1.chan),
      .chan          (c2.chan),
      .owed          (owed),
      .queued        (queued),
      .exh_a         (exh_a),
      .exh_b         (exh_b),
      .requeue_tag   (requeue_tag),
      .write         (c2.valid),
      .owed_new      (owed_new),
      .exh_a_new     (exh_a_new),
      .exh_b_new     (exh_b_new),
      .end_set       (end_set),
      .requeue       (requeue),
      .req_next_chan (req_next_chan),
      .req_valid     (req_valid),
      .req_chan      (req_chan),
      .req_ended     (req_ended),
      .skip_valid    (skip_valid),
      .skip_chan     (skip_chan),
      .wake_next_chan(wake_next_chan),
      .wake_valid    (wake_valid),
      .wake_chan     (wake_chan),
      .wake_owed     (wake_owed),
      .wake_queued   (wake_queued),
      .wake_exh_a    (wake_exh_a),
      .wake_exh_b    (wake_exh_b),
      .wake_tag      (wake_tag),
      .wake_enq      (wake_enq),
      .deq           (rq_take || wq_take),
      .deq_chan      (rq_take ? rq_chan : wq_chan),
      .deq_tag       (rq_take ? rq_tag : wq_tag),
      .table_bad     (table_bad),
      .table_chan    (table_chan)
  );

  // Run formation half and root finish
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      cur_half <= 1'b0;
      fin_sent <= 1'b0;
    end else if (!start) begin
      if (ROOT && local_mode && serve && win_eot) begin
        cur_half <= take_a;
      end
      if (ROOT && fin_push) begin
        fin_sent <= 1'b1;
      end
    end
  end

  // Credits for the queue of the cell below
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      credits <= CRED_W'(CREDITS);
    end else begin
      credits <= credits - CRED_W'(r_item.valid && !LEAF)
          + CRED_W'(c2.valid && !serve && !LEAF) + CRED_W'(ref_take && !LEAF);
    end
  end

  // Push, refill and fault registers
  ibs_tree_cell_out #(
      .LEVELS     (LEVELS),
      .KEY_W      (KEY_W),
      .CH_W       (CH_W),
      .LEAF       (LEAF),
      .PUSH_COPIES(PUSH_COPIES)
  ) u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .serve         (serve),
      .fin_push      (fin_push),
      .defer         (defer),
      .retry         (c2.retry),
      .chan          (c2.chan),
      .take_a        (take_a),
      .win_ent       (win_ent),
      .win_dpar      (win_dpar),
      .pass_eot      (pass_eot),
      .pop_idx       (pop_idx),
      .head_a_pbad   (head_a_pbad),
      .head_b_pbad   (head_b_pbad),
      .head_a_ebad   (head_a_ebad),
      .head_b_ebad   (head_b_ebad),
      .head_a_corr   (head_a_corr),
      .head_b_corr   (head_b_corr),
      .push_valid    (push_valid),
      .push_chan     (push_chan),
      .push_chan_copy(push_chan_copy),
      .push_ent      (push_ent),
      .ref_valid     (ref_valid),
      .ref_chan      (ref_chan),
      .err           (err),
      .evt_defer     (evt_defer),
      .evt_parity    (evt_parity),
      .evt_corr      (evt_corr),
      .evt_uncorr    (evt_uncorr)
  );

  // Work in flight
  always_comb begin
    busy = c2.valid || push_valid || ref_valid;
    for (int unsigned s = 0; s < SRC_LAT; s++) begin
      busy = busy || pipe[s].valid;
    end
  end

endmodule
