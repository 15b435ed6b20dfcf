// Input-order check with plain ports

module ibs_integrity_in_wrap
  import ibs_pkg::*;
#(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned KEY_W  = 132
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 flush,
    input  logic                 check,
    input  logic                 pop_valid,
    input  logic [   LEVELS-1:0] pop_run,
    input  logic [          2:0] pop_pos,
    input  logic [    KEY_W-1:0] pop_key,
    input  logic [RUN_LEN_W-1:0] pop_offset,
    input  logic                 seed_valid,
    input  logic [   LEVELS-1:0] seed_run,
    input  logic [    KEY_W-1:0] seed_key,
    output logic                 seed_ready,
    output logic                 sweeping,
    output logic                 order_fault,
    output logic                 ecc_fault,
    output logic                 ecc_corrected,
    output logic [   LEVELS-1:0] fault_run,
    output logic [RUN_LEN_W-1:0] fault_offset
);

  ibs_pop_if #(
      .RUN_W(LEVELS),
      .KEY_W(KEY_W)
  ) pop ();
  ibs_seed_if #(
      .RUN_W(LEVELS),
      .KEY_W(KEY_W)
  ) seed ();

  // Pops and seeds
  assign pop.valid = pop_valid;
  assign pop.run = pop_run;
  assign pop.pos = pop_pos;
  assign pop.key = pop_key;
  assign pop.offset = pop_offset;
  assign seed.valid = seed_valid;
  assign seed.run = seed_run;
  assign seed.key = seed_key;
  assign seed_ready = seed.ready;

  ibs_integrity_in #(
      .LEVELS(LEVELS),
      .KEY_W (KEY_W)
  ) u_in (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .check        (check),
      .pop          (pop.chk),
      .seed         (seed.chk),
      .sweeping     (sweeping),
      .order_fault  (order_fault),
      .ecc_fault    (ecc_fault),
      .ecc_corrected(ecc_corrected),
      .fault_run    (fault_run),
      .fault_offset (fault_offset)
  );

endmodule
