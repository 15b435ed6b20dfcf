// Dropped chunk requests

interface ibs_refill_if #(
    parameter int unsigned RUN_W = 12
);
  // Charged request dropped because its run had no chunk left
  logic drop_valid;
  logic [RUN_W-1:0] drop_run;

  modport stg(input drop_valid, input drop_run);

  modport rd(output drop_valid, output drop_run);
endinterface
