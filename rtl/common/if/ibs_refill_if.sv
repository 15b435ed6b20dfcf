// Urgent chunk requests and dropped requests

interface ibs_refill_if #(
    parameter int unsigned RUN_W = 12
);
  // Run that holds no line, always admitted
  logic valid;
  logic ready;
  logic [RUN_W-1:0] run;

  // Charged request dropped because its run had no chunk left
  logic drop_valid;
  logic [RUN_W-1:0] drop_run;

  modport stg(output valid, input ready, output run, input drop_valid, input drop_run);

  modport rd(input valid, output ready, input run, output drop_valid, output drop_run);
endinterface
