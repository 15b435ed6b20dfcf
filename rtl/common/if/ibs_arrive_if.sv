// Arrived-count updates, one per chunk added to the input totals

interface ibs_arrive_if #(
    parameter int unsigned RUN_W = 12
);
  import ibs_pkg::*;

  logic valid;
  logic [RUN_W-1:0] run;
  logic [RUN_LEN_W-1:0] count;

  modport rd(output valid, output run, output count);

  modport ckpt(input valid, input run, input count);
endinterface
