// Run-table entries into the read scheduler

interface ibs_run_load_if #(
    parameter int unsigned RUN_W = 12
);
  import ibs_pkg::*;

  logic valid;
  logic ready;
  logic [RUN_W-1:0] run;
  logic [AXI_ADDR_W-1:0] base;
  logic [RUN_LEN_W-1:0] length;
  logic [RUN_LEN_W-1:0] first;
  logic [RUN_LEN_W-1:0] arrived;

  modport engine(
      output valid,
      input ready,
      output run,
      output base,
      output length,
      output first,
      output arrived
  );

  modport rd(
      input valid,
      output ready,
      input run,
      input base,
      input length,
      input first,
      input arrived
  );

  modport monitor(input valid, input ready, input run, input first);
endinterface
