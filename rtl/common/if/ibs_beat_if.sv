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
  logic seed;
  logic [1:0] seed_slot;
  logic seed_only;
  logic line_valid;
  logic [PTAG_LINE_W-1:0] line;
  logic [1:0] last_lane;

  modport rd(
      output valid,
      input ready,
      output run,
      output half,
      output beat,
      output data,
      output seed,
      output seed_slot,
      output seed_only,
      output line_valid,
      output line,
      output last_lane
  );

  modport stg(
      input valid,
      output ready,
      input run,
      input half,
      input beat,
      input data,
      input seed,
      input seed_slot,
      input seed_only,
      input line_valid,
      input line,
      input last_lane
  );
endinterface
