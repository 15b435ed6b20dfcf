// Chunk visibility, in run order per run

interface ibs_chunk_if #(
    parameter int unsigned RUN_W = 12
);
  logic valid;
  logic [RUN_W-1:0] run;
  logic half;
  logic [1:0] first;
  logic [2:0] count;
  logic last;
  logic [ibs_pkg::RUN_LEN_W-3:0] number;

  modport rd(
      output valid,
      output run,
      output half,
      output first,
      output count,
      output last,
      output number
  );

  modport stg(
      input valid,
      input run,
      input half,
      input first,
      input count,
      input last,
      input number
  );
endinterface
