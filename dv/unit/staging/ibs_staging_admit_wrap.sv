// Staging admission with plain ports

module ibs_staging_admit_wrap #(
    parameter  int unsigned LEVELS   = 12,
    parameter  int unsigned LINES    = 32768,
    parameter  int unsigned E_LINES  = 9824,
    parameter  int unsigned PICK_LAT = 3,
    localparam int unsigned COUNT_W  = $clog2(LINES) + 2
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               start,
    input  logic               flush,
    input  logic               enable,
    input  logic [        1:0] esz,
    input  logic [       12:0] num_runs,
    input  logic               free_valid,
    input  logic [ LEVELS-1:0] free_run,
    input  logic               free_half,
    input  logic               free_last,
    input  logic [        2:0] free_left,
    input  logic [        2:0] free_credited,
    input  logic               credit_valid,
    input  logic               first_valid,
    input  logic [ LEVELS-1:0] first_run,
    input  logic               first_half,
    input  logic [        2:0] first_count,
    input  logic               first_last,
    input  logic               drop_valid,
    input  logic [ LEVELS-1:0] drop_run,
    input  logic               pick_credit,
    input  logic               pick_valid,
    input  logic [ LEVELS-1:0] pick_run,
    input  logic               pick_dry,
    output logic               pick_enable,
    output logic               pick_room,
    output logic               raise_push,
    output logic [ LEVELS-1:0] raise_run,
    output logic               raise_half,
    output logic               move_push,
    output logic               dry_push,
    output logic [COUNT_W-1:0] admit_count,
    output logic               admit_event,
    output logic               at_limit,
    output logic               overflow,
    output logic               idle
);

  ibs_refill_if #(.RUN_W(LEVELS)) refill ();

  // Dropped requests
  assign refill.drop_valid = drop_valid;
  assign refill.drop_run   = drop_run;

  ibs_staging_admit #(
      .LEVELS  (LEVELS),
      .LINES   (LINES),
      .E_LINES (E_LINES),
      .PICK_LAT(PICK_LAT)
  ) u_admit (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .flush        (flush),
      .enable       (enable),
      .esz          (esz),
      .num_runs     (num_runs),
      .free_valid   (free_valid),
      .free_run     (free_run),
      .free_half    (free_half),
      .free_last    (free_last),
      .free_left    (free_left),
      .free_credited(free_credited),
      .credit_valid (credit_valid),
      .first_valid  (first_valid),
      .first_run    (first_run),
      .first_half   (first_half),
      .first_count  (first_count),
      .first_last   (first_last),
      .refill       (refill.stg),
      .pick_credit  (pick_credit),
      .pick_valid   (pick_valid),
      .pick_run     (pick_run),
      .pick_dry     (pick_dry),
      .pick_enable  (pick_enable),
      .pick_room    (pick_room),
      .raise_push   (raise_push),
      .raise_run    (raise_run),
      .raise_half   (raise_half),
      .move_push    (move_push),
      .dry_push     (dry_push),
      .admit_count  (admit_count),
      .admit_event  (admit_event),
      .at_limit     (at_limit),
      .overflow     (overflow),
      .idle         (idle)
  );

endmodule
