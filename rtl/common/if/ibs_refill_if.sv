// Refill requests for free key halves

interface ibs_refill_if #(
    parameter int unsigned RUN_W = 12
);
  logic valid;
  logic ready;
  logic [RUN_W-1:0] run;
  logic half;
  logic urgent;
  // Fetch the run's next chunk now if it lands in half and is still queued
  logic promote;

  // Admitted request dropped because its run had no chunk left
  logic drop_valid;
  logic [RUN_W-1:0] drop_run;

  modport stg(
      output valid,
      input ready,
      output run,
      output half,
      output urgent,
      output promote,
      input drop_valid,
      input drop_run
  );

  modport rd(
      input valid,
      output ready,
      input run,
      input half,
      input urgent,
      input promote,
      output drop_valid,
      output drop_run
  );
endinterface
