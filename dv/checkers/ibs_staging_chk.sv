// Staging checker

module ibs_staging_chk #(
    parameter int unsigned LEVELS = 12
) (
    input logic              clk,
    input logic              rst_n,
    input logic              flush,
    input logic              beat_valid,
    input logic              beat_ready,
    input logic              bank_ready,
    input logic              beat_seed,
    input logic              seed_ready,
    input logic              seed_valid,
    input logic              runform,
    input logic              chunk_valid,
    input logic [       2:0] chunk_count,
    input logic              chunk_last,
    input logic              avail_valid,
    input logic              pay_req_valid,
    input logic              pay_rsp_valid,
    input logic              pay_rel_valid,
    input logic              pay_q_full,
    input logic              key_rel_valid,
    input logic              key_q_full,
    input logic              refill_valid,
    input logic              refill_ready,
    input logic [LEVELS+1:0] refill_bits,

    input logic sweeping,
    input logic stg_idle
);
  import ibs_pkg::*;

  // Beats stall only on a full bank queue or a seed the checker cannot take
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && !beat_ready |->
      !bank_ready || (beat_seed && !seed_ready));

  // A seed leaves a fixed time after its beat, and only then
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      beat_valid && beat_ready && beat_seed |-> ##KEYNORM_LAT seed_valid);
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      !(beat_valid && beat_ready && beat_seed) |-> ##KEYNORM_LAT !seed_valid);

  // Chunk events
  assert property (@(posedge clk) disable iff (!rst_n) chunk_valid |-> chunk_count <= 3'd4);
  assert property (@(posedge clk) disable iff (!rst_n) chunk_valid && chunk_count == 3'd0 |->
      chunk_last);

  // Keys become visible a fixed time after the chunk event
  assert property (@(posedge clk) disable iff (!rst_n || flush) chunk_valid && !runform |->
      ##(KEYNORM_LAT + 2) avail_valid);

  // Payload read latency
  assert property (@(posedge clk) disable iff (!rst_n) pay_req_valid |->
      ##PAYLOAD_RD_LAT pay_rsp_valid);
  assert property (@(posedge clk) disable iff (!rst_n) !pay_req_valid |->
      ##PAYLOAD_RD_LAT !pay_rsp_valid);

  // Refill queues never overflow, and a request is held until taken
  assert property (@(posedge clk) disable iff (!rst_n || flush) pay_rel_valid |-> !pay_q_full);
  assert property (@(posedge clk) disable iff (!rst_n || flush) key_rel_valid |-> !key_q_full);
  assert property (@(posedge clk) disable iff (!rst_n || flush) refill_valid && !refill_ready |=>
      refill_valid && $stable(
      refill_bits
  ));

  // Not idle during the clearing sweep
  assert property (@(posedge clk) disable iff (!rst_n) sweeping |-> !stg_idle);

endmodule

bind ibs_staging ibs_staging_chk #(
    .LEVELS(LEVELS)
) u_staging_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (job.flush),
    .beat_valid   (beat.valid),
    .beat_ready   (beat.ready),
    .bank_ready   (pay_wr_ready),
    .beat_seed    (beat.seed),
    .seed_ready   (seed.ready),
    .seed_valid   (seed.valid),
    .chunk_valid  (chunk.valid),
    .chunk_count  (chunk.count),
    .chunk_last   (chunk.last),
    .runform      (runform),
    .avail_valid  (keys.avail_valid),
    .pay_req_valid(pay.req_valid),
    .pay_rsp_valid(pay.rsp_valid),
    .pay_rel_valid(pay_rel_valid),
    .pay_q_full   (pay_q_full),
    .key_rel_valid(key_rel_valid),
    .key_q_full   (key_q_full),
    .refill_valid (refill.valid),
    .refill_ready (refill.ready),
    .refill_bits  ({refill.run, refill.half, refill.urgent}),

    .sweeping(sweeping),
    .stg_idle(job.stg_idle)
);
