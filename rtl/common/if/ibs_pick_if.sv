// Forecast picks pulled by the read scheduler

interface ibs_pick_if #(
    parameter int unsigned RUN_W = 12
);
  // One pick-ahead slot freed and offered to staging
  logic credit;

  // Admitted pick, charged and taken off the forecast tree
  logic valid;
  logic [RUN_W-1:0] run;

  modport stg(input credit, output valid, output run);

  modport rd(output credit, input valid, input run);
endinterface
