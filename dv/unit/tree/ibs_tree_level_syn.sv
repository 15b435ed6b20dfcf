// Tree level synthesis wrapper

module ibs_tree_level_syn
  import ibs_pkg::*;
#(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned LEVEL = 11,
    parameter int unsigned DEEP_LEVELS = 7,
    parameter int unsigned KEY_W = 132,
    localparam int unsigned ENT_W = KEY_W + LEVELS + ENT_FIXED_W,
    localparam int unsigned CH_W = LEVEL > 1 ? LEVEL - 1 : 1,
    localparam int unsigned IN_W = CH_W + 1,
    localparam int unsigned SLOT_W = KEY_W + TAG_W,
    localparam int unsigned CW_W = SLOT_W + ibs_secded_pkg::chk_bits(SLOT_W)
) (
    input logic clk,
    input logic rst_n,

    // Job control and the fill sweep
    input  logic        start,
    input  logic        clear,
    input  logic        run_en,
    input  logic        local_mode,
    input  logic        sweep_go,
    input  logic [12:0] num_runs,
    output logic        sweep_done,
    output logic        busy,
    output logic        clearing,

    // Requests from the cell above
    input  logic            req_valid,
    input  logic [CH_W-1:0] req_chan,
    input  logic [CH_W-1:0] req_next_chan,
    output logic            req_take,

    // Pushes and refill requests of this cell
    output logic             push_valid,
    output logic [ CH_W-1:0] push_chan,
    output logic [ENT_W-1:0] push_ent,
    output logic             ref_valid,
    output logic [ IN_W-1:0] ref_chan,
    output logic [ IN_W-1:0] ref_next_chan,
    input  logic             ref_take,
    output logic [ CH_W-1:0] q_chan,

    // Pushes from the cell below
    input logic             below_valid,
    input logic [ IN_W-1:0] below_idx,
    input logic [ENT_W-1:0] below_ent,
    input logic [ IN_W-1:0] below_next_idx,

    // Key slots, used at the leaf only
    output logic [CH_W-1:0] key_rd_next_chan,
    output logic key_rd_en,
    output logic [CH_W-1:0] key_rd_chan,
    output logic [3:0][2:0] key_rd_pos,
    input logic [3:0][CW_W-1:0] key_rd_cw,
    output logic key_pop_valid,
    output logic [LEVELS-1:0] key_pop_run,
    output logic [2:0] key_pop_pos,
    input logic avail_valid,
    input logic [LEVELS-1:0] avail_run,
    input logic [2:0] avail_first,
    input logic [2:0] avail_count,
    input logic avail_last,
    input logic avail_eot,
    input logic [RUN_LEN_W-3:0] avail_chunk,
    output logic leaf_pop_valid,
    output logic [LEVELS-1:0] leaf_pop_run,
    output logic [2:0] leaf_pop_pos,
    output logic [KEY_W-1:0] leaf_pop_key,
    output logic [RUN_LEN_W-1:0] leaf_pop_offset,

    // Faults and events
    output logic table_bad,
    output logic [LEVELS-1:0] table_chan,
    output logic store_bad,
    output logic [CH_W-1:0] store_chan,
    output err_t err,
    output logic [3:0] evt
);

  localparam bit ROOT = LEVEL == 1;
  localparam bit LEAF = LEVEL == LEVELS;
  localparam bit DEEP = LEVEL <= DEEP_LEVELS;
  localparam int unsigned LOOK = DEEP && !LEAF ? 3 : 2;
  localparam int unsigned LOOK_W = $clog2(LOOK + 1);
  localparam int unsigned OWED_INIT = LEVEL - 1 <= DEEP_LEVELS ? 8 : 2;
  localparam int unsigned PARTS = !LEAF && 2 ** LEVEL > 256 ? (ENT_W + 63) / 64 : 1;
  localparam int unsigned READ_COPIES = LEAF ? 4 : 2 ** LEVEL >= 32
      ? 2 * (LOOK > 2 ? 4 : 2) * PARTS + 1 : 1;
  localparam int unsigned PUSH_COPIES = LEVEL > 1 && 2 ** (LEVEL - 1) > 256
      ? 2 * (LEVEL - 1 <= DEEP_LEVELS ? 4 : 2) : 1;
  localparam int unsigned STORE_COPIES = !LEAF && 2 ** LEVEL > 256 ? 2 * (LOOK > 2 ? 4 : 2) : 1;
  localparam int unsigned WAKE_COPIES = LEAF && 2 ** (LEVEL - 1) > 256 ? 5 : 1;

  // Launch every input from a register, as the neighbouring cells do, so that the paths into
  // the macro pins of this level are timed from registers. The refill channel sent a cycle
  // ahead comes from the decision logic of the cell above in the whole tree.
  logic start_q;
  logic clear_q;
  logic run_q;
  logic local_q;
  logic sweep_go_q;
  logic [12:0] num_runs_q;
  logic req_valid_q;
  logic [CH_W-1:0] req_chan_q;
  logic [CH_W-1:0] req_next_chan_q;
  logic ref_take_q;
  logic below_valid_q;
  logic [IN_W-1:0] below_idx_q;
  (* keep *) logic [STORE_COPIES-1:0][CH_W-1:0] below_copy_q;
  logic [ENT_W-1:0] below_ent_q;
  logic [IN_W-1:0] below_next_idx_q;
  logic avail_valid_q;
  logic [LEVELS-1:0] avail_run_q;
  logic [2:0] avail_first_q;
  logic [2:0] avail_count_q;
  logic avail_last_q;
  logic avail_eot_q;
  logic [RUN_LEN_W-3:0] avail_chunk_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q <= 1'b0;
      clear_q <= 1'b0;
      run_q <= 1'b0;
      local_q <= 1'b0;
      sweep_go_q <= 1'b0;
      num_runs_q <= '0;
      req_valid_q <= 1'b0;
      req_chan_q <= '0;
      req_next_chan_q <= '0;
      ref_take_q <= 1'b0;
      below_valid_q <= 1'b0;
      below_idx_q <= '0;
      below_copy_q <= '0;
      below_ent_q <= '0;
      below_next_idx_q <= '0;
      avail_valid_q <= 1'b0;
      avail_run_q <= '0;
      avail_first_q <= '0;
      avail_count_q <= '0;
      avail_last_q <= 1'b0;
      avail_eot_q <= 1'b0;
      avail_chunk_q <= '0;
    end else begin
      start_q <= start;
      clear_q <= clear;
      run_q <= run_en;
      local_q <= local_mode;
      sweep_go_q <= sweep_go;
      num_runs_q <= num_runs;
      req_valid_q <= req_valid;
      req_chan_q <= req_chan;
      req_next_chan_q <= req_next_chan;
      ref_take_q <= ref_take;
      below_valid_q <= below_valid;
      below_idx_q <= below_idx;
      below_copy_q <= {STORE_COPIES{below_idx[IN_W-1:1]}};
      below_ent_q <= below_ent;
      below_next_idx_q <= below_next_idx;
      avail_valid_q <= avail_valid;
      avail_run_q <= avail_run;
      avail_first_q <= avail_first;
      avail_count_q <= avail_count;
      avail_last_q <= avail_last;
      avail_eot_q <= avail_eot;
      avail_chunk_q <= avail_chunk;
    end
  end

  // Cell
  logic rd_valid;
  logic [CH_W-1:0] rd_chan;
  logic [PUSH_COPIES-1:0][CH_W-1:0] push_chan_copy;
  logic [READ_COPIES-1:0][CH_W-1:0] rd_chan_copy;
  logic [LOOK-1:0][ENT_W-1:0] snap_a;
  logic [LOOK-1:0][ENT_W-1:0] snap_b;
  logic [LOOK_W-1:0] snap_cnt_a;
  logic [LOOK_W-1:0] snap_cnt_b;
  logic [LOOK-1:0] snap_corr_a;
  logic [LOOK-1:0] snap_corr_b;
  logic [LOOK-1:0] snap_bad_a;
  logic [LOOK-1:0] snap_bad_b;
  logic [CH_W-1:0] q_next_chan;
  logic q_a_some;
  logic q_a_more;
  logic q_a_fin;
  logic q_b_some;
  logic q_b_more;
  logic q_b_fin;
  logic pop_valid;
  logic [IN_W-1:0] pop_idx;
  logic [KEY_W-1:0] pop_key;
  logic [ENT_POS_W-1:0] pop_pos;
  logic wake_valid;
  logic [CH_W-1:0] wake_chan;
  logic [WAKE_COPIES-1:0][CH_W-1:0] wake_next_chan;
  logic wake_a_ok;
  logic wake_b_ok;
  logic wake_to_a;
  logic wake_to_b;
  logic cell_clearing;
  logic source_clearing;
  logic cell_bad;
  logic [CH_W-1:0] cell_chan;
  logic cell_ref_valid;
  logic [IN_W-1:0] cell_ref_chan;
  logic [IN_W-1:0] cell_ref_next_chan;
  logic cell_ref_take;
  logic [CH_W-1:0] cell_q_chan;

  // Leave the refill outputs and the decision channel of the leaf open and hold its refill take
  // low, as the whole tree does, so that no path ends at them
  if (LEAF) begin : g_leaf_refill
    assign ref_valid = 1'b0;
    assign ref_chan = '0;
    assign ref_next_chan = '0;
    assign q_chan = '0;
    assign cell_ref_take = 1'b0;

    logic unused_refill;
    assign unused_refill = ^{cell_ref_valid, cell_ref_chan, cell_ref_next_chan, cell_q_chan,
                             ref_take_q};
  end else begin : g_refill
    assign ref_valid = cell_ref_valid;
    assign ref_chan = cell_ref_chan;
    assign ref_next_chan = cell_ref_next_chan;
    assign q_chan = cell_q_chan;
    assign cell_ref_take = ref_take_q;
  end

  // Requests, through the stall predictor below the deep levels
  logic cell_req_valid;
  logic [CH_W-1:0] cell_req_chan;
  logic [CH_W-1:0] cell_req_next_chan;
  logic cell_req_take;

  if (LEVEL == DEEP_LEVELS + 1) begin : g_pred
    logic pred_hold;

    ibs_stall_predictor #(
        .CH_W   (CH_W),
        .WINDOW (LEVELS > DEEP_LEVELS + 1 ? 9 : 5),
        .COVER  (2),
        .DEPTH  (16),
        .CREDITS(8)
    ) u_pred (
        .clk          (clk),
        .rst_n        (rst_n),
        .clear        (clear_q),
        .in_valid     (req_valid_q),
        .in_chan      (req_chan_q),
        .in_take      (req_take),
        .out_valid    (cell_req_valid),
        .out_chan     (cell_req_chan),
        .out_next_chan(cell_req_next_chan),
        .out_take     (cell_req_take),
        .hold         (pred_hold)
    );

    logic unused_pred;
    assign unused_pred = ^{pred_hold, req_next_chan_q};
  end else begin : g_direct
    assign cell_req_valid = req_valid_q;
    assign cell_req_chan = req_chan_q;
    assign cell_req_next_chan = req_next_chan_q;
    assign req_take = cell_req_take;
  end

  ibs_tree_cell #(
      .LEVELS     (LEVELS),
      .LEVEL      (LEVEL),
      .KEY_W      (KEY_W),
      .LOOK       (LOOK),
      .SRC_LAT    (LEAF ? KEYSLOT_RD_LAT + 2 : 1),
      .OWED_INIT  (ROOT ? 0 : OWED_INIT),
      .OWED_W     (ROOT ? 16 : 4),
      .REQ_DEPTH  (8),
      .CREDITS    (LEVEL == DEEP_LEVELS ? 16 : 8),
      .TABLE_MAX  (256),
      .READ_COPIES(READ_COPIES),
      .PUSH_COPIES(PUSH_COPIES),
      .WAKE_COPIES(WAKE_COPIES)
  ) u_cell (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start_q),
      .clear         (clear_q),
      .run           (run_q),
      .local_mode    (local_q),
      .sweep_go      (sweep_go_q),
      .sweep_done    (sweep_done),
      .busy          (busy),
      .req_valid     (cell_req_valid),
      .req_chan      (cell_req_chan),
      .req_next_chan (cell_req_next_chan),
      .req_take      (cell_req_take),
      .push_valid    (push_valid),
      .push_chan     (push_chan),
      .push_chan_copy(push_chan_copy),
      .push_ent      (push_ent),
      .ref_valid     (cell_ref_valid),
      .ref_chan      (cell_ref_chan),
      .ref_next_chan (cell_ref_next_chan),
      .ref_take      (cell_ref_take),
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
      .q_chan        (cell_q_chan),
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
      .clearing      (cell_clearing),
      .table_bad     (cell_bad),
      .table_chan    (cell_chan),
      .err           (err),
      .evt_defer     (evt[0]),
      .evt_parity    (evt[1]),
      .evt_corr      (evt[2]),
      .evt_uncorr    (evt[3])
  );

  assign clearing = cell_clearing || source_clearing;

  // Store, or the leaf source over the key slots
  if (LEAF) begin : g_leaf
    logic [LEVELS-1:0] leaf_run;

    ibs_tree_leaf_src #(
        .LEVELS     (LEVELS),
        .KEY_W      (KEY_W),
        .ENT_W      (ENT_W),
        .READ_COPIES(READ_COPIES),
        .WAKE_COPIES(WAKE_COPIES)
    ) u_src (
        .clk            (clk),
        .rst_n          (rst_n),
        .clear          (clear_q),
        .num_runs       (num_runs_q),
        .clearing       (source_clearing),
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
        .rd_next_chan   (key_rd_next_chan),
        .rd_en          (key_rd_en),
        .rd_chan_o      (key_rd_chan),
        .rd_pos_a0      (key_rd_pos[0]),
        .rd_pos_a1      (key_rd_pos[1]),
        .rd_pos_b0      (key_rd_pos[2]),
        .rd_pos_b1      (key_rd_pos[3]),
        .rd_cw_a0       (key_rd_cw[0]),
        .rd_cw_a1       (key_rd_cw[1]),
        .rd_cw_b0       (key_rd_cw[2]),
        .rd_cw_b1       (key_rd_cw[3]),
        .slot_pop_valid (key_pop_valid),
        .slot_pop_run   (key_pop_run),
        .slot_pop_pos   (key_pop_pos),
        .avail_valid    (avail_valid_q),
        .avail_run      (avail_run_q),
        .avail_first    (avail_first_q),
        .avail_count    (avail_count_q),
        .avail_last     (avail_last_q),
        .avail_eot      (avail_eot_q),
        .avail_chunk    (avail_chunk_q),
        .leaf_pop_valid (leaf_pop_valid),
        .leaf_pop_run   (leaf_pop_run),
        .leaf_pop_pos   (leaf_pop_pos),
        .leaf_pop_key   (leaf_pop_key),
        .leaf_pop_offset(leaf_pop_offset),
        .table_bad      (store_bad),
        .table_run      (leaf_run)
    );

    assign store_chan = leaf_run[LEVELS-1:1];

    logic unused_leaf;
    assign unused_leaf = ^{below_valid_q, below_idx_q, below_ent_q, below_next_idx_q, leaf_run[0],
                           below_copy_q};
  end else begin : g_store
    ibs_tree_store #(
        .LEVEL      (LEVEL),
        .ENT_W      (ENT_W),
        .FIN_BIT    (1),
        .DEPTH      (DEEP ? 8 : 2),
        .LOOK       (LOOK),
        .TABLE_MAX  (256),
        .PARTS      (PARTS),
        .READ_COPIES(READ_COPIES),
        .PUSH_COPIES(STORE_COPIES)
    ) u_store (
        .clk           (clk),
        .rst_n         (rst_n),
        .clear         (clear_q),
        .clearing      (source_clearing),
        .rd_valid      (rd_valid),
        .rd_chan       (rd_chan),
        .rd_chan_copy  (rd_chan_copy),
        .snap_a        (snap_a),
        .snap_b        (snap_b),
        .snap_cnt_a    (snap_cnt_a),
        .snap_cnt_b    (snap_cnt_b),
        .q_chan        (cell_q_chan),
        .q_next_chan   (q_next_chan),
        .q_a_some      (q_a_some),
        .q_a_more      (q_a_more),
        .q_a_fin       (q_a_fin),
        .q_b_some      (q_b_some),
        .q_b_more      (q_b_more),
        .q_b_fin       (q_b_fin),
        .pop_valid     (pop_valid),
        .pop_idx       (pop_idx),
        .push_valid    (below_valid_q),
        .push_idx      (below_idx_q),
        .push_chan_copy(below_copy_q),
        .push_ent      (below_ent_q),
        .push_next_idx (below_next_idx_q),
        .wake_valid    (wake_valid),
        .wake_chan     (wake_chan),
        .wake_next_chan(wake_next_chan),
        .wake_a_ok     (wake_a_ok),
        .wake_b_ok     (wake_b_ok),
        .wake_to_a     (wake_to_a),
        .wake_to_b     (wake_to_b),
        .table_bad     (store_bad),
        .table_chan    (store_chan)
    );

    assign snap_corr_a = '0;
    assign snap_corr_b = '0;
    assign snap_bad_a = '0;
    assign snap_bad_b = '0;
    assign key_rd_next_chan = '0;
    assign key_rd_en = 1'b0;
    assign key_rd_chan = '0;
    assign key_rd_pos = '0;
    assign key_pop_valid = 1'b0;
    assign key_pop_run = '0;
    assign key_pop_pos = '0;
    assign leaf_pop_valid = 1'b0;
    assign leaf_pop_run = '0;
    assign leaf_pop_pos = '0;
    assign leaf_pop_key = '0;
    assign leaf_pop_offset = '0;

    logic unused_store;
    assign unused_store = ^{pop_key, pop_pos, num_runs_q, key_rd_cw, avail_valid_q, avail_run_q,
                            avail_first_q, avail_count_q, avail_last_q, avail_eot_q,
                            avail_chunk_q};
  end

  logic unused_copy;
  assign unused_copy = ^push_chan_copy;

  assign table_bad   = cell_bad;
  assign table_chan  = LEVELS'(cell_chan);

endmodule
