// Run former checkers

module ibs_runform_chk #(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned GROUPS = 64
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic stop,
    input logic rf_idle,
    input logic active,
    input logic halted,

    input logic               load_valid,
    input logic               load_ready,
    input logic [LEVELS+77:0] load_bits,

    input logic alloc_valid,
    input logic slot_free,
    input logic [$clog2(GROUPS):0] in_use,
    input logic chunk_valid,
    input logic chunk_expected,
    input logic feed_take,
    input logic launch,
    input logic net_valid,
    input logic placing,
    input logic sweeping,

    input logic wr_valid,
    input logic [LEVELS-1:0] wr_run,
    input logic avail_valid,
    input logic [LEVELS-1:0] avail_run,
    input logic [2:0] avail_count,
    input logic avail_eot,
    input logic avail_last,
    input logic err_valid
);

  // Loads are held until taken, and none starts after a stop
  assert property (@(posedge clk) disable iff (!rst_n || flush) load_valid && !load_ready |=>
      load_valid && $stable(
      load_bits
  ));
  assert property (@(posedge clk) disable iff (!rst_n || flush) stop && !load_valid |=>
      !load_valid);

  // Group slots are claimed only when free, and arrivals land in claimed groups
  assert property (@(posedge clk) disable iff (!rst_n || flush) alloc_valid |-> slot_free);
  assert property (@(posedge clk) disable iff (!rst_n) in_use <= ($clog2(GROUPS) + 1)'(GROUPS));
  assert property (@(posedge clk) disable iff (!rst_n || flush) chunk_valid && active |->
      chunk_expected);

  // One group at a time into the network, and none after an uncorrectable word
  assert property (@(posedge clk) disable iff (!rst_n || flush) launch |=> !launch);
  assert property (@(posedge clk) disable iff (!rst_n || flush) halted |-> !feed_take);

  // A sorted group arrives only after the one before it is placed, which is read from the
  // network's output
  assert property (@(posedge clk) disable iff (!rst_n || flush) net_valid |-> !placing);

  // Leaves are announced one cycle after their keys are written, and empty ones only finish
  assert property (@(posedge clk) disable iff (!rst_n || flush) avail_valid && avail_count != '0 |->
      $past(
      wr_valid
  ) && $past(
      wr_run
  ) == avail_run && avail_eot);
  assert property (@(posedge clk) disable iff (!rst_n || flush) avail_valid && avail_count == '0 |->
      avail_last && !avail_eot);
  assert property (@(posedge clk) disable iff (!rst_n || flush) sweeping |-> !wr_valid);

  // A fault is reported once per job
  assert property (@(posedge clk) disable iff (!rst_n || flush) $past(halted) |-> !err_valid);

  // Idle means nothing is issued
  assert property (@(posedge clk) disable iff (!rst_n) rf_idle |-> !load_valid && !wr_valid);

  // Outputs are quiet from the first cycle of reset on
  assert property (@(posedge clk) !rst_n |=> !load_valid && !avail_valid && !wr_valid && !err_valid);

endmodule

bind ibs_run_former ibs_runform_chk #(
    .LEVELS(LEVELS),
    .GROUPS(GROUPS)
) u_runform_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (job.flush),
    .stop          (job.stop),
    .rf_idle       (job.rf_idle),
    .active        (active),
    .halted        (halted),
    .load_valid    (load.valid),
    .load_ready    (load.ready),
    .load_bits     ({load.run, load.base, load.length}),
    .alloc_valid   (alloc_valid),
    .slot_free     (slot_free),
    .in_use        (in_use),
    .chunk_valid   (rf.chunk_valid),
    .chunk_expected(need[chunk_slot] != '0 && got[chunk_slot] < need[chunk_slot]),
    .feed_take     (feed_take),
    .launch        (launch),
    .net_valid     (net_valid),
    .placing       (u_place.placing),
    .sweeping      (sweeping),
    .wr_valid      (rf.wr_valid),
    .wr_run        (rf.wr_run),
    .avail_valid   (rf.avail_valid),
    .avail_run     (rf.avail_run),
    .avail_count   (rf.avail_count),
    .avail_eot     (rf.avail_eot),
    .avail_last    (rf.avail_last),
    .err_valid     (err.err.valid)
);

// Run-formation job checker

module ibs_job_runform_chk (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic commit,
    input logic exact,
    input logic snap_ready,
    input logic snap_push,
    input logic snap_full,
    input logic tile_commit,
    input logic sums_equal
);

  // A tile commits exactly at its boundary, with its input sum taken
  assert property (@(posedge clk) disable iff (!rst_n || flush) commit |-> exact && snap_ready);

  // Every tile is a permutation of its input, so the boundary sums agree
  assert property (@(posedge clk) disable iff (!rst_n || flush) tile_commit |-> sums_equal);

  // The boundary queue never overflows
  assert property (@(posedge clk) disable iff (!rst_n || flush) snap_push |-> !snap_full);

endmodule

bind ibs_job_runform ibs_job_runform_chk u_job_runform_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .commit     (commit),
    .exact      (out_count == out_end),
    .snap_ready (snap_count != '0),
    .snap_push  (snap_push),
    .snap_full  (snap_count == ($clog2(SNAPS) + 1)'(SNAPS)),
    .tile_commit(tile_commit),
    .sums_equal (boundary_in_sum == boundary_out_sum)
);
