// R beats routed into staging

interface ibs_beat_if #(
    parameter int unsigned RUN_W = 12
);
  import ibs_pkg::*;

  logic valid;
  logic ready;
  logic [RUN_W-1:0] run;
  logic half;
  logic [1:0] beat;
  logic [AXI_DATA_W-1:0] data;

  modport rd(output valid, input ready, output run, output half, output beat, output data);

  modport stg(input valid, output ready, input run, input half, input beat, input data);
endinterface
