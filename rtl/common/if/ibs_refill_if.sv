// Refill requests for free key halves

interface ibs_refill_if #(
    parameter int unsigned RUN_W = 12
);
  logic valid;
  logic ready;
  logic [RUN_W-1:0] run;
  logic half;
  logic urgent;

  // Admitted request dropped because its run had no chunk left
  logic drop_valid;
  logic [RUN_W-1:0] drop_run;

  modport stg(
      output valid,
      input ready,
      output run,
      output half,
      output urgent,
      input drop_valid,
      input drop_run
  );

  modport rd(
      input valid,
      output ready,
      input run,
      input half,
      input urgent,
      output drop_valid,
      output drop_run
  );
endinterface
