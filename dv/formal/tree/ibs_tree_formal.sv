// Merge tree formal wrapper

module ibs_tree_formal #(
    parameter int unsigned LEVELS = 3,
    parameter int unsigned DEEP_LEVELS = 1,
    parameter int unsigned KEY_W = 4,
    localparam int unsigned CW_W = KEY_W + ibs_pkg::TAG_W + ibs_secded_pkg::chk_bits(KEY_W + ibs_pkg::TAG_W)
) (
    input logic clk,
    input logic rst_n,

    // Job control
    input  logic              job_start,
    input  logic              job_stop,
    input  logic              job_flush,
    input  ibs_pkg::job_cfg_t job_cfg,
    output logic              tree_idle,

    // Key slots
    output logic              rd_en,
    output logic [LEVELS-2:0] rd_chan,
    output logic [       2:0] rd_pos_a0,
    output logic [       2:0] rd_pos_a1,
    output logic [       2:0] rd_pos_b0,
    output logic [       2:0] rd_pos_b1,
    input  logic [  CW_W-1:0] rd_cw_a0,
    input  logic [  CW_W-1:0] rd_cw_a1,
    input  logic [  CW_W-1:0] rd_cw_b0,
    input  logic [  CW_W-1:0] rd_cw_b1,
    output logic              slot_pop_valid,
    output logic [LEVELS-1:0] slot_pop_run,
    output logic [       2:0] slot_pop_pos,
    input  logic              avail_valid,
    input  logic [LEVELS-1:0] avail_run,
    input  logic [       2:0] avail_first,
    input  logic [       2:0] avail_count,
    input  logic              avail_last,
    input  logic              avail_eot,

    // Tree output
    input  logic                      out_req,
    output logic                      out_valid,
    output logic [         KEY_W-1:0] out_key,
    output logic [        LEVELS-1:0] out_run,
    output logic [ibs_pkg::TAG_W-1:0] out_tag,
    output logic                      out_fin,
    output logic                      out_eot,

    // Leaf pops, faults and events
    output logic                       pop_valid,
    output logic          [LEVELS-1:0] pop_run,
    output logic          [       2:0] pop_pos,
    output logic          [ KEY_W-1:0] pop_key,
    output ibs_pkg::err_t              err,
    output ibs_pkg::evt_t              evt
);

  ibs_job_if job ();
  ibs_keyslot_if #(
      .RUN_W(LEVELS),
      .KEY_W(KEY_W)
  ) keys ();
  ibs_tree_out_if #(
      .RUN_W(LEVELS),
      .KEY_W(KEY_W)
  ) tout ();
  ibs_pop_if #(
      .RUN_W(LEVELS),
      .KEY_W(KEY_W)
  ) tpop ();
  ibs_err_if terr ();

  // Flatten the interfaces
  assign job.start = job_start;
  assign job.stop = job_stop;
  assign job.flush = job_flush;
  // Tie the opcode to merge, which the environment only starts, so that the run-formation state
  // folds away in synthesis instead of being pruned by an assumption in every step
  ibs_pkg::job_cfg_t f_cfg;

  always_comb begin
    f_cfg = job_cfg;
    f_cfg.opcode = ibs_pkg::OP_MERGE;
  end

  assign job.cfg = f_cfg;
  assign tree_idle = job.tree_idle;

  assign rd_en = keys.rd_en;
  assign rd_chan = keys.rd_chan;
  assign rd_pos_a0 = keys.rd_pos_a0;
  assign rd_pos_a1 = keys.rd_pos_a1;
  assign rd_pos_b0 = keys.rd_pos_b0;
  assign rd_pos_b1 = keys.rd_pos_b1;
  assign keys.rd_cw_a0 = rd_cw_a0;
  assign keys.rd_cw_a1 = rd_cw_a1;
  assign keys.rd_cw_b0 = rd_cw_b0;
  assign keys.rd_cw_b1 = rd_cw_b1;
  assign slot_pop_valid = keys.pop_valid;
  assign slot_pop_run = keys.pop_run;
  assign slot_pop_pos = keys.pop_pos;
  assign keys.avail_valid = avail_valid;
  assign keys.avail_run = avail_run;
  assign keys.avail_first = avail_first;
  assign keys.avail_count = avail_count;
  assign keys.avail_last = avail_last;
  assign keys.avail_eot = avail_eot;
  assign keys.avail_chunk = '0;

  assign tout.req = out_req;
  assign out_valid = tout.valid;
  assign out_key = tout.key;
  assign out_run = tout.run;
  assign out_tag = tout.tag;

  // Key slot position of the root output, which the order checks follow
  logic [2:0] out_pos;
  logic unused_pos;
  assign out_pos = u_tree.push_ent[1][ibs_pkg::ENT_POS_LSB+:ibs_pkg::ENT_POS_W];
  assign unused_pos = ^out_pos;
  assign out_fin = tout.fin;
  assign out_eot = tout.eot;

  assign pop_valid = tpop.valid;
  assign pop_run = tpop.run;
  assign pop_pos = tpop.pos;
  assign pop_key = tpop.key;
  assign err = terr.err;

  ibs_tree #(
      .LEVELS     (LEVELS),
      .DEEP_LEVELS(DEEP_LEVELS),
      .KEY_W      (KEY_W)
  ) u_tree (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job),
      .keys (keys),
      .out  (tout),
      .pop  (tpop),
      .err  (terr),
      .evt  (evt)
  );

`ifdef FORMAL
  import ibs_pkg::*;

  localparam int unsigned NRUN = 2 ** LEVELS;
  localparam int unsigned SETTLE = 3 * (LEVELS - DEEP_LEVELS) + 7;

  // Start once the leaf has swept its run tables after reset
  localparam logic [5:0] F_START = 6'(2 ** (LEVELS - 1) + 1);
  localparam int unsigned ROOT_LAT = 3;

  // Count steps and reset in the first one
  logic f_first = 1'b1;
  logic [5:0] f_step = '0;

  always_ff @(posedge clk) begin
    f_first <= 1'b0;
    if (f_step != 6'h3F) begin
      f_step <= f_step + 1'b1;
    end
  end

  // Choose up to four runs of one chunk each
  localparam int unsigned F_RUNS = 4;
  logic [3:0] f_runs;
  logic [NRUN-1:0][3:0] f_len;
  logic [F_RUNS-1:0][3:0][KEY_W-1:0] f_key;

  function automatic logic [KEY_W-1:0] f_key_at(logic [LEVELS-1:0] run, logic [2:0] pos);
    if (32'(run) >= F_RUNS || pos[2]) return '0;
    return f_key[2'(run)][pos[1:0]];
  endfunction

  // Capture the undriven choices in the reset step. Yosys drops a register that
  // only holds itself, which would let the choices change every step.
  logic [3:0] f_runs_any;
  logic [NRUN-1:0][3:0] f_len_any;
  logic [F_RUNS-1:0][3:0][KEY_W-1:0] f_key_any;

  always_ff @(posedge clk) begin
    if (f_first) begin
      f_runs <= f_runs_any;
      f_len  <= f_len_any;
      f_key  <= f_key_any;
    end
  end

  // Count chunks sent per run
  logic [NRUN-1:0][1:0] f_sent;
  logic [1:0] f_chunks[NRUN];

  always_comb begin
    for (int unsigned r = 0; r < NRUN; r++) begin
      f_chunks[r] = f_len[r] == 4'd0 ? 2'd1 : f_len[r] > 4'd4 ? 2'd2 : 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f_sent <= '0;
    end else if (avail_valid) begin
      f_sent[avail_run] <= f_sent[avail_run] + 1'b1;
    end
  end

  // Return the stored key two cycles after a read
  logic [3:0][KEY_W-1:0] f_rd_q1;
  logic [3:0][KEY_W-1:0] f_rd_q2;
  logic [3:0][2:0] f_pos_q1;
  logic [3:0][2:0] f_pos_q2;
  logic [3:0][ CW_W-1:0] f_cw;

  // Tag each key with its slot position, which the output checks below read back
  always_ff @(posedge clk) begin
    f_rd_q1[0] <= f_key_at({rd_chan, 1'b0}, rd_pos_a0);
    f_rd_q1[1] <= f_key_at({rd_chan, 1'b0}, rd_pos_a1);
    f_rd_q1[2] <= f_key_at({rd_chan, 1'b1}, rd_pos_b0);
    f_rd_q1[3] <= f_key_at({rd_chan, 1'b1}, rd_pos_b1);
    f_pos_q1 <= {rd_pos_b1, rd_pos_b0, rd_pos_a1, rd_pos_a0};
    f_rd_q2 <= f_rd_q1;
    f_pos_q2 <= f_pos_q1;
  end

  for (genvar w = 0; w < 4; w++) begin : g_f_enc
    ibs_secded_enc #(
        .DATA_W(KEY_W + ibs_pkg::TAG_W)
    ) u_enc (
        .data({ibs_pkg::TAG_W'(f_pos_q2[w]), f_rd_q2[w]}),
        .cw  (f_cw[w])
    );
  end

  // Constrain the environment
  always @(posedge clk) begin
    assume (f_first ? !rst_n : rst_n);
    assume (job_start == (f_step == F_START));
    assume (!job_stop);
    assume (!job_flush);
    assume (job_cfg.num_runs == 13'(f_runs));
    assume (f_runs <= 4'(F_RUNS));
    assume (rd_cw_a0 == f_cw[0]);
    assume (rd_cw_a1 == f_cw[1]);
    assume (rd_cw_b0 == f_cw[2]);
    assume (rd_cw_b1 == f_cw[3]);
    for (int unsigned r = 0; r < NRUN; r++) begin
      assume (f_len[r] <= 4'd4);
    end
`ifdef FULL_JOB
    // Send four runs of four keys, one run per step after the start, so that a settled tree
    // with keys left in the shallow cell comes within reach of a bounded proof
    assume (f_runs == 4'(F_RUNS));
    for (int unsigned r = 0; r < F_RUNS; r++) begin
      assume (f_len[r] == 4'd4);
    end
    assume (avail_valid == (f_step > F_START && f_step <= F_START + 6'(F_RUNS)));
    if (avail_valid) begin
      assume (avail_run == LEVELS'(f_step - F_START - 6'd1));
    end
`endif
    for (int unsigned r = 0; r < F_RUNS; r++) begin
      for (int unsigned p = 0; p < 3; p++) begin
        assume (f_key[r][p] <= f_key[r][p+1]);
      end
    end
    if (avail_valid) begin
      assume (f_step > F_START);
      assume (4'(avail_run) < f_runs);
      assume (f_sent[avail_run] < f_chunks[avail_run]);
      assume (avail_first == (f_sent[avail_run] == 2'd0 ? 3'd0 : 3'd4));
      assume (4'(avail_count) == (f_sent[avail_run] == 2'd0 ?
          (f_len[avail_run] > 4'd4 ? 4'd4 : f_len[avail_run]) : f_len[avail_run] - 4'd4));
      assume (avail_last == (f_sent[avail_run] + 1'b1 == f_chunks[avail_run]));
      assume (!avail_eot);
    end
  end

  // Track the output
  logic [15:0] f_granted;
  logic f_fin;
  logic f_have_prev;
  logic [KEY_W+LEVELS-1:0] f_prev;
  logic [NRUN-1:0][3:0] f_out_cnt;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f_granted <= '0;
      f_fin <= 1'b0;
      f_have_prev <= 1'b0;
      f_prev <= '0;
      f_out_cnt <= '0;
    end else begin
      f_granted <= f_granted + 16'(out_req) - 16'(out_valid);
      if (out_valid && out_fin) begin
        f_fin <= 1'b1;
      end
      if (out_valid && !out_fin) begin
        f_have_prev <= 1'b1;
        f_prev <= {out_key, out_run};
        f_out_cnt[out_run] <= f_out_cnt[out_run] + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!f_first && rst_n) begin
      assume (f_granted != 16'hFFFF);
    end
  end

`ifdef PROOF_SORTED
  // Check the (key, run) order and the order within every run
  always @(posedge clk) begin
    if (!f_first && out_valid && !out_fin && f_have_prev) begin
      assert ({out_key, out_run} >= f_prev);
    end
    if (!f_first && out_valid && !out_fin) begin
      assert ({1'b0, out_pos} == f_out_cnt[out_run]);
    end
  end
`endif

`ifdef PROOF_CONSERVE
  // Check every entry once with its own key and the end after all of them
  always @(posedge clk) begin
    if (!f_first && out_valid) begin
      assert (f_granted != '0);
      assert (!f_fin);
    end
    if (!f_first && out_valid && !out_fin) begin
      assert (4'(out_run) < f_runs);
      assert (f_out_cnt[out_run] < f_len[out_run]);
      assert (out_key == f_key_at(out_run, out_pos));
      assert ({1'b0, out_pos} == f_out_cnt[out_run]);
    end
    if (!f_first && out_valid && out_fin) begin
      for (int unsigned r = 0; r < NRUN; r++) begin
        assert (4'(r) >= f_runs || f_out_cnt[r] == f_len[r]);
      end
    end
  end
`endif

  // Mirror the leaf run state from arrivals and pops, which the FIFO and settled-tree proofs read
  logic [NRUN-1:0][3:0] f_avail;
  logic [NRUN-1:0] f_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f_avail <= '0;
      f_last  <= '0;
    end else begin
      for (int unsigned r = 0; r < NRUN; r++) begin
        f_avail[r] <= f_avail[r]
            + (avail_valid && avail_run == LEVELS'(r) ? 4'(avail_count) : 4'd0)
            - 4'(u_tree.g_level[LEVELS].g_leaf.u_src.pop_valid
            && u_tree.g_level[LEVELS].g_leaf.u_src.pop_idx == LEVELS'(r));
        if (avail_valid && avail_run == LEVELS'(r) && avail_last) begin
          f_last[r] <= 1'b1;
        end
      end
    end
  end

`ifdef PROOF_FIFO
  // Check FIFO bounds
  for (genvar k = 1; k < LEVELS; k++) begin : g_f_fifo
    localparam int unsigned DEPTH = k <= DEEP_LEVELS ? 8 : 2;
    always @(posedge clk) begin
      if (!f_first) begin
        for (int unsigned i = 0; i < 2 ** ((k > 1 ? k - 1 : 1) + 1); i++) begin
          assert (4'(u_tree.g_level[k].g_store.u_store.g_flop.count[i]) <= 4'(DEPTH));
        end
        if (u_tree.g_level[k].g_store.u_store.pop_valid) begin
          assert (u_tree.g_level[k].g_store.u_store.g_flop.count[
              u_tree.g_level[k].g_store.u_store.pop_idx] != '0);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!f_first && u_tree.g_level[LEVELS].g_leaf.u_src.pop_valid) begin
      assert (f_avail[u_tree.g_level[LEVELS].g_leaf.u_src.pop_idx] != '0);
    end
  end
`endif

`ifdef PROOF_SHALLOW
  // Settle once every leaf is ready and nothing is owed or queued below the boundary
  logic f_leaf_ready;
  logic f_lower_quiet;
  logic [5:0] f_settled_for;

  always_comb begin
    f_leaf_ready = 1'b1;
    for (int unsigned r = 0; r < NRUN; r++) begin
      if (f_avail[r] < 4'd2 && 4'(r) < f_runs && !(f_last[r] && f_avail[r] == '0)) begin
        f_leaf_ready = 1'b0;
      end
    end
    f_lower_quiet = 1'b1;
    for (int unsigned c = 0; c < 2 ** (LEVELS - 1); c++) begin
      if (u_tree.g_level[LEVELS].u_cell.u_table.g_flop.owed_q[c] != '0) begin
        f_lower_quiet = 1'b0;
      end
    end
    for (int unsigned c = 0; c < 2 ** (DEEP_LEVELS); c++) begin
      if (u_tree.g_level[DEEP_LEVELS+1].u_cell.u_table.g_flop.owed_q[c] != '0) begin
        f_lower_quiet = 1'b0;
      end
    end
    if (!u_tree.g_level[LEVELS].u_cell.rq_empty || !u_tree.g_level[LEVELS].u_cell.wq_empty
        || u_tree.g_level[LEVELS].u_cell.sweeping
        || !u_tree.g_level[LEVELS].u_cell.u_admit.g_queue_in.q_empty
        || !u_tree.g_level[DEEP_LEVELS+1].u_cell.rq_empty
        || !u_tree.g_level[DEEP_LEVELS+1].u_cell.wq_empty
        || u_tree.g_level[DEEP_LEVELS+1].u_cell.sweeping
        || !u_tree.g_level[DEEP_LEVELS+1].u_cell.u_admit.g_queue_in.q_empty) begin
      f_lower_quiet = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !(f_leaf_ready && f_lower_quiet)) begin
      f_settled_for <= '0;
    end else if (f_settled_for != 6'h3F) begin
      f_settled_for <= f_settled_for + 1'b1;
    end
  end

  // Defer no request in a shallow cell once settled
  for (genvar k = DEEP_LEVELS + 1; k < LEVELS; k++) begin : g_shallow
    always @(posedge clk) begin
      if (!f_first && f_settled_for >= 6'(SETTLE)) begin
        a_shallow :
        assert (!(u_tree.g_level[k].u_cell.defer && !u_tree.g_level[k].u_cell.c2.retry));
      end
    end
  end

  // Reach the settled tree and a request decided in the first shallow cell after it
  logic f_settled;
  logic f_shallow_req;

  assign f_settled = f_settled_for >= 6'(SETTLE);
  assign f_shallow_req = (u_tree.g_level[DEEP_LEVELS+1].u_cell.serve
      || u_tree.g_level[DEEP_LEVELS+1].u_cell.defer)
      && !u_tree.g_level[DEEP_LEVELS+1].u_cell.c2.retry;

  always @(posedge clk) begin
    if (!f_first) begin
      c_settled : cover (f_settled);
      c_shallow_req : cover (f_settled && f_shallow_req);
    end
  end
`endif

`ifdef PROOF_LATENCY
  // Return a root request in ROOT_LAT cycles when both root heads are present
  logic f_root_ready;
  logic [ROOT_LAT-1:0] f_lat;

  assign f_root_ready = (u_tree.g_level[1].g_store.u_store.g_flop.count[0] != '0
      || u_tree.g_level[1].g_store.u_store.g_flop.fin[0])
      && (u_tree.g_level[1].g_store.u_store.g_flop.count[1] != '0
      || u_tree.g_level[1].g_store.u_store.g_flop.fin[1])
      && u_tree.g_level[1].u_cell.u_table.g_flop.owed_q[0] == '0
      && u_tree.g_level[1].u_cell.rq_empty
      && u_tree.g_level[1].u_cell.wq_empty && !u_tree.g_level[1].u_cell.sweeping
      && u_tree.g_level[1].u_cell.credits != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f_lat <= '0;
    end else begin
      f_lat <= {f_lat[ROOT_LAT-2:0], out_req && f_granted == '0 && f_root_ready && !f_fin};
    end
  end

  always @(posedge clk) begin
    if (!f_first && f_lat[ROOT_LAT-1]) begin
      assert (out_valid);
    end
  end
`endif
`endif

endmodule
