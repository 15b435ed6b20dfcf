// Checkpoint manager checker

module ibs_ckpt_chk (
    input logic clk,
    input logic rst_n,
    input logic queue_push,
    input logic queue_full,
    input logic burst_commit,
    input logic [9:0] owed,
    input logic rec_valid,
    input logic rec_ready,
    input logic [ibs_pkg::AXI_ADDR_W-1:0] rec_addr,
    input logic [2:0] rec_beats,
    input logic write_req,
    input logic write_busy,
    input logic write_done,
    input logic ckpt_idle,
    input logic start
);

  // Commit queue
  queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> !queue_full);
  owed_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) burst_commit |-> owed != '1);

  // Checkpoint bursts
  rec_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && !rec_ready |=> rec_valid && $stable(
      rec_addr
  ) && $stable(
      rec_beats
  ));
  rec_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid |-> (rec_beats == 3'd4 && rec_addr[7:0] == '0)
      || (rec_beats == 3'd1 && rec_addr[7:0] == 8'h40));
  rec_in_write :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |-> write_busy);

  // Requests and completion
  req_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) write_req |-> !write_busy);
  done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) write_done |=> !write_done);
  done_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) write_done |-> $past(write_busy));
  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> ckpt_idle);

endmodule

bind ibs_ckpt ibs_ckpt_chk u_ckpt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .queue_push(queue_push),
    .queue_full(queue_full),
    .burst_commit(burst_commit),
    .owed(owed),
    .rec_valid(rec.valid),
    .rec_ready(rec.ready),
    .rec_addr(rec.addr),
    .rec_beats(rec.beats),
    .write_req(write_req),
    .write_busy(write_busy),
    .write_done(write_done),
    .ckpt_idle(job.ckpt_idle),
    .start(job.start)
);
