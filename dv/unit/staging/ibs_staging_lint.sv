// Staging lint harness

module ibs_staging_lint #(
    parameter int unsigned LEVELS = 12
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        start,
    input  logic                                        stop,
    input  logic                                        flush,
    input  ibs_pkg::job_cfg_t                           cfg,
    output logic                                        stg_idle,
    input  logic                                        beat_valid,
    output logic                                        beat_ready,
    input  logic              [             LEVELS-1:0] beat_run,
    input  logic                                        beat_half,
    input  logic              [                    1:0] beat_beat,
    input  logic              [ibs_pkg::AXI_DATA_W-1:0] beat_data,
    input  logic                                        beat_seed,
    input  logic              [                    1:0] beat_seed_slot,
    input  logic                                        beat_seed_only,
    input  logic                                        beat_line_valid,
    input  logic              [ ibs_pkg::PTAG_LINE_W-1:0] beat_line,
    input  logic              [                    1:0] beat_last_lane,
    input  logic                                        chunk_valid,
    input  logic              [             LEVELS-1:0] chunk_run,
    input  logic                                        chunk_half,
    input  logic              [                    1:0] chunk_first,
    input  logic              [                    2:0] chunk_count,
    input  logic                                        chunk_last,
    input  logic              [ ibs_pkg::RUN_LEN_W-3:0] chunk_number,
    input  logic                                        pick_credit,
    output logic                                        pick_valid,
    output logic              [             LEVELS-1:0] pick_run,
    input  logic                                        drop_valid,
    input  logic              [             LEVELS-1:0] drop_run,
    output logic              [                    5:0] alloc_count,
    output logic              [                   59:0] alloc_line,
    input  logic                                        alloc_take,
    input  logic              [                    2:0] alloc_take_count,
    input  logic                                        tree_end,
    input  logic                                        rd_en,
    input  logic              [             LEVELS-2:0] rd_next_chan,
    input  logic              [             LEVELS-2:0] rd_chan,
    input  logic              [                   11:0] rd_pos,
    output logic              [                  635:0] rd_cw,
    input  logic                                        pop_valid,
    input  logic              [             LEVELS-1:0] pop_run,
    input  logic              [                    2:0] pop_pos,
    output logic                                        avail_valid,
    output logic              [             LEVELS-1:0] avail_run,
    output logic              [                    2:0] avail_first,
    output logic              [                    2:0] avail_count,
    output logic                                        avail_last,
    output logic                                        avail_eot,
    output logic              [ ibs_pkg::RUN_LEN_W-3:0] avail_chunk,
    input  logic                                        pay_req_valid,
    input  logic              [             LEVELS-1:0] pay_req_run,
    input  logic              [ ibs_pkg::PTAG_LINE_W-1:0] pay_req_line,
    input  logic              [  ibs_pkg::PTAG_POS_W-1:0] pay_req_pos,
    input  logic                                        pay_req_free,
    input  logic              [ ibs_pkg::RUN_LEN_W-1:0] pay_req_offset,
    output logic                                        pay_rsp_valid,
    output logic              [ibs_pkg::AXI_DATA_W-1:0] pay_rsp_data,
    output logic                                        pay_rsp_err,
    input  logic              [  4*ibs_pkg::TAG_W-1:0] rf_wr_tag,
    output logic              [  4*ibs_pkg::TAG_W-1:0] rf_key_tag,
    output logic                                        seed_valid,
    output logic              [             LEVELS-1:0] seed_run,
    output logic              [                  131:0] seed_key,
    input  logic                                        seed_ready,
    output ibs_pkg::err_t                               err_out,
    output ibs_pkg::evt_t                               evt
);

  ibs_job_if job ();
  ibs_beat_if #(.RUN_W(LEVELS)) beat_bus ();
  ibs_chunk_if #(.RUN_W(LEVELS)) chunk ();
  ibs_refill_if #(.RUN_W(LEVELS)) refill ();
  ibs_pick_if #(.RUN_W(LEVELS)) pick ();
  ibs_alloc_if alloc ();
  ibs_keyslot_if #(
      .RUN_W(LEVELS),
      .KEY_W(132)
  ) keys ();
  ibs_payload_rd_if #(.RUN_W(LEVELS)) pay ();
  ibs_err_if err_bus ();
  ibs_seed_if #(
      .RUN_W(LEVELS),
      .KEY_W(132)
  ) seed ();

  // Job control
  assign job.start = start;
  assign job.stop = stop;
  assign job.flush = flush;
  assign job.cfg = cfg;
  assign stg_idle = job.stg_idle;

  // Beats and chunks
  assign beat_bus.valid = beat_valid;
  assign beat_ready = beat_bus.ready;
  assign beat_bus.run = beat_run;
  assign beat_bus.half = beat_half;
  assign beat_bus.beat = beat_beat;
  assign beat_bus.data = beat_data;
  assign beat_bus.seed = beat_seed;
  assign beat_bus.seed_slot = beat_seed_slot;
  assign beat_bus.seed_only = beat_seed_only;
  assign beat_bus.line_valid = beat_line_valid;
  assign beat_bus.line = beat_line;
  assign beat_bus.last_lane = beat_last_lane;
  assign chunk.valid = chunk_valid;
  assign chunk.run = chunk_run;
  assign chunk.half = chunk_half;
  assign chunk.first = chunk_first;
  assign chunk.count = chunk_count;
  assign chunk.last = chunk_last;
  assign chunk.number = chunk_number;

  // Refill
  assign pick.credit = pick_credit;
  assign pick_valid = pick.valid;
  assign pick_run = pick.run;
  assign refill.drop_valid = drop_valid;
  assign refill.drop_run = drop_run;

  // Line allocation
  assign alloc_count = alloc.count;
  assign alloc_line = alloc.line;
  assign alloc.take = alloc_take;
  assign alloc.take_count = alloc_take_count;

  // Key slots
  assign keys.rd_en = rd_en;
  assign keys.rd_next_chan = rd_next_chan;
  assign keys.rd_chan = rd_chan;
  assign {keys.rd_pos_a0, keys.rd_pos_a1, keys.rd_pos_b0, keys.rd_pos_b1} = rd_pos;
  assign rd_cw = {keys.rd_cw_a0, keys.rd_cw_a1, keys.rd_cw_b0, keys.rd_cw_b1};
  assign keys.pop_valid = pop_valid;
  assign keys.pop_run = pop_run;
  assign keys.pop_pos = pop_pos;
  assign avail_valid = keys.avail_valid;
  assign avail_run = keys.avail_run;
  assign avail_first = keys.avail_first;
  assign avail_count = keys.avail_count;
  assign avail_last = keys.avail_last;
  assign avail_eot = keys.avail_eot;
  assign avail_chunk = keys.avail_chunk;

  // Payload reads and errors
  assign pay.req_valid = pay_req_valid;
  assign pay.req_run = pay_req_run;
  assign pay.req_line = pay_req_line;
  assign pay.req_pos = pay_req_pos;
  assign pay.req_free = pay_req_free;
  assign pay.req_offset = pay_req_offset;
  assign pay_rsp_valid = pay.rsp_valid;
  assign pay_rsp_data = pay.rsp_data;
  assign pay_rsp_err = pay.rsp_err;
  assign seed_valid = seed.valid;
  assign seed_run = seed.run;
  assign seed_key = seed.key;
  assign seed.ready = seed_ready;
  assign err_out = err_bus.err;

  // Run formation is not exercised here
  ibs_rf_if #(
      .RUN_W(LEVELS),
      .KEY_W(132)
  ) rf ();

  assign rf.wr_valid = 1'b0;
  assign rf.wr_run = '0;
  assign rf.wr_half = 1'b0;
  assign rf.wr_key = '0;
  assign rf.wr_tag = rf_wr_tag;
  assign rf_key_tag = rf.key_tag;
  assign rf.avail_valid = 1'b0;
  assign rf.avail_run = '0;
  assign rf.avail_first = '0;
  assign rf.avail_count = '0;
  assign rf.avail_last = 1'b0;
  assign rf.avail_eot = 1'b0;

  ibs_staging #(
      .LEVELS(LEVELS)
  ) u_staging (
      .clk   (clk),
      .rst_n (rst_n),
      .job   (job),
      .beat  (beat_bus),
      .chunk (chunk),
      .refill(refill),
      .pick(pick),
      .alloc (alloc),
      .keys  (keys),
      .rf    (rf),
      .pay   (pay),
      .seed  (seed),
      .tree_end(tree_end),
      .err   (err_bus),
      .evt   (evt)
  );

endmodule
