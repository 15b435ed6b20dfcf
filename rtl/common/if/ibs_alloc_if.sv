// Payload line allocation for chunk bursts

interface ibs_alloc_if;
  import ibs_pkg::*;

  // Free lines held ready, the oldest first
  logic [5:0] count;
  logic [3:0][PTAG_LINE_W-1:0] line;

  // Lines taken from the front in this cycle
  logic take;
  logic [2:0] take_count;

  modport stg(output count, output line, input take, input take_count);

  modport rd(input count, input line, output take, output take_count);
endinterface
