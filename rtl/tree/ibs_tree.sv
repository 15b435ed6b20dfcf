// Merge tree sequencer

module ibs_tree #(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned DEEP_LEVELS = 7,
    parameter int unsigned KEY_W = 132
) (
    input logic clk,
    input logic rst_n,
    ibs_job_if.tree job,
    ibs_keyslot_if.tree keys,
    ibs_tree_out_if.tree out,
    ibs_pop_if.tree pop,
    ibs_err_if.src err,
    output ibs_pkg::evt_t evt
);

  import ibs_pkg::*;

  localparam int unsigned ENT_W = KEY_W + LEVELS + ibs_pkg::ENT_FIXED_W;
  localparam int unsigned DEEP_DEPTH = 8;
  localparam int unsigned SHALLOW_DEPTH = 2;
  localparam int unsigned REQ_DEPTH = 8;
  localparam int unsigned PRED_DEPTH = 16;
  localparam int unsigned LEAF_LAT = KEYSLOT_RD_LAT + 2;
  localparam int unsigned RUN_LSB = ENT_RUN_LSB;
  localparam int unsigned KEY_LSB = RUN_LSB + LEVELS;
  localparam int unsigned TABLE_MAX = 256;
  localparam int unsigned MAX_COPIES = 8;

  // Stores of this many inputs and more keep their banks in macros
  localparam int unsigned COPY_MIN = 32;

  // Width of the two-port macros, by which the banks of a register-file store are split
  localparam int unsigned MACRO_W = 64;

  // The last shallow cell sees a refill from the leaf 10 cycles after its own
  // request, so the window spans 9 cycles. With only the leaf below the
  // boundary it covers the leaf's five pops in flight.
  localparam int unsigned PRED_WINDOW = LEVELS > DEEP_LEVELS + 1 ? 9 : 5;

  // Job state, kept here for the bound checker, and per-level controls
  /* verilator lint_off UNUSEDSIGNAL */
  logic active;
  logic local_mode;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [12:0] num_runs;
  logic [LEVELS:1] cell_start;
  logic [LEVELS:1] cell_clear;
  logic [LEVELS:1] cell_run;
  logic [LEVELS:1] cell_local;
  logic leaf_sweep;
  logic leaf_clearing;
  logic root_req_valid;
  logic leaf_avail_valid;

  // Level-to-level wiring, sized for the widest level

  logic req_valid[LEVELS+1];
  logic [LEVELS-1:0] req_chan[LEVELS+1];
  logic req_take[LEVELS+1];
  logic ref_valid[LEVELS+1];
  logic [LEVELS-1:0] ref_chan[LEVELS+1];
  logic [LEVELS-1:0] ref_next_chan[LEVELS+1];
  logic [LEVELS-1:0] req_next_chan[LEVELS+1];
  logic ref_take[LEVELS+1];
  logic push_valid[LEVELS+2];
  logic [LEVELS-1:0] push_chan[LEVELS+2];
  logic [MAX_COPIES-1:0][LEVELS-1:0] push_copy[LEVELS+2];
  logic [ENT_W-1:0] push_ent[LEVELS+2];
  logic sweep_go[LEVELS+1];
  logic sweep_done[LEVELS+1];
  logic [LEVELS:1] busy;
  err_t [LEVELS:1] cell_err;
  logic [LEVELS:1] evt_defer;
  logic [LEVELS:1] evt_parity;
  logic [LEVELS:1] evt_corr;
  logic [LEVELS:1] evt_uncorr;
  logic [LEVELS-1:0] dec_chan[LEVELS+2];
  logic [LEVELS:1] cell_clearing;
  logic [LEVELS:1] store_clearing;
  logic [LEVELS:1] cell_table_bad;
  logic [LEVELS:1][LEVELS-1:0] cell_table_chan;
  logic [LEVELS:1] store_table_bad;
  logic [LEVELS:1][LEVELS-1:0] store_table_chan;
  logic pred_hold;
  logic leaf_table_bad;
  logic [LEVELS-1:0] leaf_table_run;

  for (genvar k = 1; k <= LEVELS; k++) begin : g_level
    localparam bit ROOT = k == 1;
    localparam bit LEAF = k == LEVELS;
    localparam bit DEEP = k <= DEEP_LEVELS;
    localparam int unsigned LOOK = DEEP && !LEAF ? 3 : 2;
    localparam int unsigned LOOK_W = $clog2(LOOK + 1);
    localparam int unsigned CH_W = k > 1 ? k - 1 : 1;
    localparam int unsigned OWED_INIT = k - 1 <= DEEP_LEVELS ? DEEP_DEPTH : SHALLOW_DEPTH;
    // A store with macro banks reads each bank and its tables from channel registers of their
    // own, and the cell below writes each bank of a register-file store in the same way
    localparam int unsigned PARTS = !LEAF && 2 ** k > TABLE_MAX ? (ENT_W + MACRO_W - 1) / MACRO_W : 1;
    // The leaf reads its arrival and pop tables, the key slots and the wake count from copies
    localparam int unsigned LEAF_COPIES = 4;
    localparam int unsigned READ_COPIES = LEAF ? LEAF_COPIES : 2 ** k >= COPY_MIN
        ? 2 * (LOOK > 2 ? 4 : 2) * PARTS + 1 : 1;
    localparam int unsigned PUSH_COPIES = k > 1 && 2 ** (k - 1) > TABLE_MAX
        ? 2 * (k - 1 <= DEEP_LEVELS ? 4 : 2) : 1;
    localparam int unsigned WAKE_COPIES = LEAF && 2 ** (k - 1) > TABLE_MAX ? 5 : 1;

    logic                              rd_valid;
    logic [       CH_W-1:0]            rd_chan;
    logic [READ_COPIES-1:0][ CH_W-1:0] rd_chan_copy;
    logic [       LOOK-1:0][ENT_W-1:0] snap_a;
    logic [       LOOK-1:0][ENT_W-1:0] snap_b;
    logic [     LOOK_W-1:0]            snap_cnt_a;
    logic [     LOOK_W-1:0]            snap_cnt_b;
    logic [       LOOK-1:0]            snap_corr_a;
    logic [       LOOK-1:0]            snap_corr_b;
    logic [       LOOK-1:0]            snap_bad_a;
    logic [       LOOK-1:0]            snap_bad_b;
    logic [       CH_W-1:0]            q_chan;
    logic [       CH_W-1:0]            q_next_chan;
    logic                              q_a_some;
    logic                              q_a_more;
    logic                              q_a_fin;
    logic                              q_b_some;
    logic                              q_b_more;
    logic                              q_b_fin;
    logic                              pop_valid;
    logic [         CH_W:0]            pop_idx;
    logic [      KEY_W-1:0]            pop_key;
    logic [  ENT_POS_W-1:0]            pop_pos;
    logic                              wake_valid;
    logic [       CH_W-1:0]            wake_chan;
    logic [WAKE_COPIES-1:0][ CH_W-1:0] wake_next_chan;
    logic                              wake_a_ok;
    logic                              wake_b_ok;
    logic                              wake_to_a;
    logic                              wake_to_b;
    logic [       CH_W-1:0]            cell_push_chan;
    logic [PUSH_COPIES-1:0][ CH_W-1:0] cell_push_copy;
    logic [         CH_W:0]            cell_ref_chan;
    logic [         CH_W:0]            cell_ref_next_chan;
    logic [       CH_W-1:0]            cell_table_chan_k;

    // Sweep bottom up
    assign sweep_go[k] = LEAF ? leaf_sweep : sweep_done[k+1];

    ibs_tree_cell #(
        .LEVELS     (LEVELS),
        .LEVEL      (k),
        .KEY_W      (KEY_W),
        .LOOK       (LOOK),
        .SRC_LAT    (LEAF ? LEAF_LAT : 1),
        .OWED_INIT  (ROOT ? 0 : OWED_INIT),
        .OWED_W     (ROOT ? 16 : 4),
        .REQ_DEPTH  (REQ_DEPTH),
        .CREDITS    (k == DEEP_LEVELS ? PRED_DEPTH : REQ_DEPTH),
        .TABLE_MAX  (TABLE_MAX),
        .READ_COPIES(READ_COPIES),
        .PUSH_COPIES(PUSH_COPIES),
        .WAKE_COPIES(WAKE_COPIES)
    ) u_cell (
        .clk           (clk),
        .rst_n         (rst_n),
        .start         (cell_start[k]),
        .clear         (cell_clear[k]),
        .run           (cell_run[k]),
        .local_mode    (cell_local[k]),
        .sweep_go      (sweep_go[k]),
        .sweep_done    (sweep_done[k]),
        .busy          (busy[k]),
        .req_valid     (req_valid[k]),
        .req_chan      (CH_W'(req_chan[k])),
        .req_next_chan (CH_W'(req_next_chan[k])),
        .req_take      (req_take[k]),
        .push_valid    (push_valid[k]),
        .push_chan     (cell_push_chan),
        .push_chan_copy(cell_push_copy),
        .push_ent      (push_ent[k]),
        .ref_valid     (ref_valid[k]),
        .ref_chan      (cell_ref_chan),
        .ref_next_chan (cell_ref_next_chan),
        .ref_take      (ref_take[k]),
        .rd_valid      (rd_valid),
        .rd_chan       (rd_chan),
        .rd_chan_copy  (rd_chan_copy),
        .snap_a        (snap_a),
        .snap_b        (snap_b),
        .snap_cnt_a    (snap_cnt_a),
        .snap_cnt_b    (snap_cnt_b),
        .snap_corr_a   (snap_corr_a),
        .snap_corr_b   (snap_corr_b),
        .snap_bad_a    (snap_bad_a),
        .snap_bad_b    (snap_bad_b),
        .q_chan        (q_chan),
        .q_next_chan   (q_next_chan),
        .q_a_some      (q_a_some),
        .q_a_more      (q_a_more),
        .q_a_fin       (q_a_fin),
        .q_b_some      (q_b_some),
        .q_b_more      (q_b_more),
        .q_b_fin       (q_b_fin),
        .pop_valid     (pop_valid),
        .pop_idx       (pop_idx),
        .pop_key       (pop_key),
        .pop_pos       (pop_pos),
        .wake_valid    (wake_valid),
        .wake_chan     (wake_chan),
        .wake_next_chan(wake_next_chan),
        .wake_a_ok     (wake_a_ok),
        .wake_b_ok     (wake_b_ok),
        .wake_to_a     (wake_to_a),
        .wake_to_b     (wake_to_b),
        .clearing      (cell_clearing[k]),
        .table_bad     (cell_table_bad[k]),
        .table_chan    (cell_table_chan_k),
        .err           (cell_err[k]),
        .evt_defer     (evt_defer[k]),
        .evt_parity    (evt_parity[k]),
        .evt_corr      (evt_corr[k]),
        .evt_uncorr    (evt_uncorr[k])
    );

    assign push_chan[k] = LEVELS'(cell_push_chan);

    for (genvar g = 0; g < MAX_COPIES; g++) begin : g_push_copy
      assign push_copy[k][g] = LEVELS'(cell_push_copy[g<PUSH_COPIES?g : 0]);
    end
    assign ref_chan[k] = LEVELS'(cell_ref_chan);
    assign ref_next_chan[k] = LEVELS'(cell_ref_next_chan);
    assign dec_chan[k] = LEVELS'(q_chan);
    assign cell_table_chan[k] = LEVELS'(cell_table_chan_k);

    if (LEAF) begin : g_leaf
      ibs_tree_leaf_src #(
          .LEVELS     (LEVELS),
          .KEY_W      (KEY_W),
          .ENT_W      (ENT_W),
          .READ_COPIES(READ_COPIES),
          .WAKE_COPIES(WAKE_COPIES)
      ) u_src (
          .clk            (clk),
          .rst_n          (rst_n),
          .clear          (cell_clear[k]),
          .num_runs       (num_runs),
          .clearing       (leaf_clearing),
          .rd_valid       (rd_valid),
          .rd_chan        (rd_chan),
          .rd_chan_copy   (rd_chan_copy),
          .snap_a         (snap_a),
          .snap_b         (snap_b),
          .snap_cnt_a     (snap_cnt_a),
          .snap_cnt_b     (snap_cnt_b),
          .snap_corr_a    (snap_corr_a),
          .snap_corr_b    (snap_corr_b),
          .snap_bad_a     (snap_bad_a),
          .snap_bad_b     (snap_bad_b),
          .q_next_chan    (q_next_chan),
          .q_a_some       (q_a_some),
          .q_a_more       (q_a_more),
          .q_a_fin        (q_a_fin),
          .q_b_some       (q_b_some),
          .q_b_more       (q_b_more),
          .q_b_fin        (q_b_fin),
          .pop_valid      (pop_valid),
          .pop_idx        (pop_idx),
          .pop_key        (pop_key),
          .pop_pos        (pop_pos),
          .wake_valid     (wake_valid),
          .wake_chan      (wake_chan),
          .wake_next_chan (wake_next_chan),
          .wake_a_ok      (wake_a_ok),
          .wake_b_ok      (wake_b_ok),
          .wake_to_a      (wake_to_a),
          .wake_to_b      (wake_to_b),
          .rd_next_chan   (keys.rd_next_chan),
          .rd_en          (keys.rd_en),
          .rd_chan_o      (keys.rd_chan),
          .rd_pos_a0      (keys.rd_pos_a0),
          .rd_pos_a1      (keys.rd_pos_a1),
          .rd_pos_b0      (keys.rd_pos_b0),
          .rd_pos_b1      (keys.rd_pos_b1),
          .rd_cw_a0       (keys.rd_cw_a0),
          .rd_cw_a1       (keys.rd_cw_a1),
          .rd_cw_b0       (keys.rd_cw_b0),
          .rd_cw_b1       (keys.rd_cw_b1),
          .slot_pop_valid (keys.pop_valid),
          .slot_pop_run   (keys.pop_run),
          .slot_pop_pos   (keys.pop_pos),
          .avail_valid    (leaf_avail_valid),
          .avail_run      (keys.avail_run),
          .avail_first    (keys.avail_first),
          .avail_count    (keys.avail_count),
          .avail_last     (keys.avail_last),
          .avail_eot      (keys.avail_eot),
          .avail_chunk    (keys.avail_chunk),
          .leaf_pop_valid (pop.valid),
          .leaf_pop_run   (pop.run),
          .leaf_pop_pos   (pop.pos),
          .leaf_pop_key   (pop.key),
          .leaf_pop_offset(pop.offset),
          .table_bad      (leaf_table_bad),
          .table_run      (leaf_table_run)
      );

      assign store_clearing[k]   = 1'b0;
      assign store_table_bad[k]  = 1'b0;
      assign store_table_chan[k] = '0;

      logic unused_leaf;
      assign unused_leaf = ^q_chan;
    end else begin : g_store
      localparam int unsigned STORE_COPIES = 2 ** k > TABLE_MAX ? 2 * (LOOK > 2 ? 4 : 2) : 1;

      logic [CH_W-1:0] store_table_chan_k;
      logic [STORE_COPIES-1:0][CH_W-1:0] store_push_copy;

      // The cell below sends its push channel, the input index, with the side bit dropped
      for (genvar g = 0; g < STORE_COPIES; g++) begin : g_copy
        assign store_push_copy[g] = push_copy[k+1][g][CH_W:1];
      end

      ibs_tree_store #(
          .LEVEL      (k),
          .ENT_W      (ENT_W),
          .FIN_BIT    (1),
          .DEPTH      (DEEP ? DEEP_DEPTH : SHALLOW_DEPTH),
          .LOOK       (LOOK),
          .TABLE_MAX  (TABLE_MAX),
          .PARTS      (PARTS),
          .READ_COPIES(READ_COPIES),
          .PUSH_COPIES(STORE_COPIES)
      ) u_store (
          .clk           (clk),
          .rst_n         (rst_n),
          .clear         (cell_clear[k]),
          .clearing      (store_clearing[k]),
          .rd_valid      (rd_valid),
          .rd_chan       (rd_chan),
          .rd_chan_copy  (rd_chan_copy),
          .snap_a        (snap_a),
          .snap_b        (snap_b),
          .snap_cnt_a    (snap_cnt_a),
          .snap_cnt_b    (snap_cnt_b),
          .q_chan        (q_chan),
          .q_next_chan   (q_next_chan),
          .q_a_some      (q_a_some),
          .q_a_more      (q_a_more),
          .q_a_fin       (q_a_fin),
          .q_b_some      (q_b_some),
          .q_b_more      (q_b_more),
          .q_b_fin       (q_b_fin),
          .pop_valid     (pop_valid),
          .pop_idx       (pop_idx),
          .push_valid    (push_valid[k+1]),
          .push_idx      ((CH_W + 1)'(push_chan[k+1])),
          .push_chan_copy(store_push_copy),
          .push_ent      (push_ent[k+1]),
          .push_next_idx ((CH_W + 1)'(dec_chan[k+1])),
          .wake_valid    (wake_valid),
          .wake_chan     (wake_chan),
          .wake_next_chan(wake_next_chan),
          .wake_a_ok     (wake_a_ok),
          .wake_b_ok     (wake_b_ok),
          .wake_to_a     (wake_to_a),
          .wake_to_b     (wake_to_b),
          .table_bad     (store_table_bad[k]),
          .table_chan    (store_table_chan_k)
      );

      assign store_table_chan[k] = LEVELS'(store_table_chan_k);

      assign snap_corr_a = '0;
      assign snap_corr_b = '0;
      assign snap_bad_a = '0;
      assign snap_bad_b = '0;

      logic unused_src;
      assign unused_src = ^{pop_key, pop_pos};
    end
  end

  // Requests between levels

  // Root requests, taken only inside a job
  assign req_valid[1] = root_req_valid;
  assign req_chan[1] = '0;
  assign req_next_chan[1] = '0;

  for (genvar k = 2; k <= LEVELS; k++) begin : g_link
    if (k == DEEP_LEVELS + 1) begin : g_pred
      logic [k-2:0] pred_chan;
      logic [k-2:0] pred_next_chan;

      ibs_stall_predictor #(
          .CH_W   (k - 1),
          .WINDOW (PRED_WINDOW),
          .COVER  (SHALLOW_DEPTH),
          .DEPTH  (PRED_DEPTH),
          .CREDITS(REQ_DEPTH)
      ) u_pred (
          .clk          (clk),
          .rst_n        (rst_n),
          .clear        (cell_clear[k]),
          .in_valid     (ref_valid[k-1]),
          .in_chan      ((k - 1)'(ref_chan[k-1])),
          .in_take      (ref_take[k-1]),
          .out_valid    (req_valid[k]),
          .out_chan     (pred_chan),
          .out_next_chan(pred_next_chan),
          .out_take     (req_take[k]),
          .hold         (pred_hold)
      );

      assign req_chan[k] = LEVELS'(pred_chan);
      assign req_next_chan[k] = LEVELS'(pred_next_chan);
    end else begin : g_direct
      assign req_valid[k] = ref_valid[k-1];
      assign req_chan[k] = ref_chan[k-1];
      assign req_next_chan[k] = ref_next_chan[k-1];
      assign ref_take[k-1] = req_take[k];
    end
  end

  if (DEEP_LEVELS >= LEVELS) begin : g_no_pred
    assign pred_hold = 1'b0;
  end

  assign ref_take[LEVELS] = 1'b0;
  assign push_valid[LEVELS+1] = 1'b0;
  assign push_chan[LEVELS+1] = '0;
  assign push_copy[LEVELS+1] = '0;
  assign push_ent[LEVELS+1] = '0;
  assign dec_chan[LEVELS+1] = '0;
  assign dec_chan[0] = '0;
  assign sweep_done[0] = 1'b0;

  // Job control
  ibs_tree_ctrl #(
      .LEVELS(LEVELS)
  ) u_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_start       (job.start),
      .job_stop        (job.stop),
      .job_flush       (job.flush),
      .job_opcode      (job.cfg.opcode),
      .job_num_runs    (job.cfg.num_runs),
      .tree_idle       (job.tree_idle),
      .root_req        (out.req),
      .root_req_valid  (root_req_valid),
      .avail_valid     (keys.avail_valid),
      .leaf_avail_valid(leaf_avail_valid),
      .root_valid      (push_valid[1]),
      .root_fin        (push_ent[1][1]),
      .active          (active),
      .local_mode      (local_mode),
      .num_runs        (num_runs),
      .cell_start      (cell_start),
      .cell_clear      (cell_clear),
      .cell_run        (cell_run),
      .cell_local      (cell_local),
      .leaf_sweep      (leaf_sweep),
      .busy            (busy),
      .cell_clearing   (cell_clearing),
      .store_clearing  (store_clearing),
      .leaf_clearing   (leaf_clearing)
  );

  // Tree output from the root push
  assign out.valid = push_valid[1];
  assign out.key   = push_ent[1][KEY_LSB+:KEY_W];
  assign out.run   = push_ent[1][RUN_LSB+:LEVELS];
  assign out.tag   = push_ent[1][ENT_TAG_LSB+:TAG_W];
  assign out.fin   = push_ent[1][1];
  assign out.eot   = push_ent[1][0];

  // Faults and events
  ibs_tree_report #(
      .LEVELS(LEVELS)
  ) u_report (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (job.flush),
      .start           (job.start),
      .cell_err        (cell_err),
      .cell_table_bad  (cell_table_bad),
      .cell_table_chan (cell_table_chan),
      .store_table_bad (store_table_bad),
      .store_table_chan(store_table_chan),
      .leaf_table_bad  (leaf_table_bad),
      .leaf_table_run  (leaf_table_run),
      .leaf_offset     (pop.offset),
      .evt_defer       (evt_defer),
      .evt_parity      (evt_parity),
      .evt_corr        (evt_corr),
      .evt_uncorr      (evt_uncorr),
      .pred_hold       (pred_hold),
      .out_bad         (out.bad),
      .err             (err.err),
      .evt             (evt)
  );

  logic unused;
  assign unused = ^{job.cfg, req_take[1], ref_valid[LEVELS], ref_chan[LEVELS],
                    ref_next_chan[LEVELS],
                    push_chan[1], sweep_done[1], dec_chan[0], dec_chan[1]};

endmodule
