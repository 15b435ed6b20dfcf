// Output assembler count table checker

module ibs_out_count_chk #(
    parameter int unsigned RUN_W = 12
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic start,
    input logic sweeping,
    input logic seed,
    input logic entry_write,
    input logic take,
    input logic fin,
    input logic [RUN_W-1:0] load_run,
    input logic [RUN_W-1:0] tree_run,
    input logic runform
);

  // A run load never meets an entry count write, whose count it would lose
  assert property (@(posedge clk) disable iff (!rst_n || flush) seed |-> !entry_write);

  // The table is clear before a job starts
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !sweeping);

  // In a merge job every run is loaded before its first entry leaves the tree
  logic [2**RUN_W-1:0] loaded;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      loaded <= '0;
    end else if (seed) begin
      loaded[load_run] <= 1'b1;
    end
  end

  logic [RUN_W-1:0] take_run;
  logic take_merge;

  always_ff @(posedge clk) begin
    take_merge <= take && !fin && !runform;
    take_run <= tree_run;
  end

  assert property (@(posedge clk) disable iff (!rst_n || flush) take_merge |-> loaded[take_run]);

endmodule

bind ibs_out_asm ibs_out_count_chk #(
    .RUN_W(RUN_W)
) u_out_count_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (job.flush),
    .start      (job.start),
    .sweeping   (sweeping),
    .seed       (seed),
    .entry_write(counted.valid && !counted.fin),
    .take       (take),
    .fin        (tree.fin),
    .load_run   (load.run),
    .tree_run   (tree.run),
    .runform    (runform)
);
