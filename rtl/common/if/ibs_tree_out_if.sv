// Root output to the output assembler, one entry per request

interface ibs_tree_out_if #(
    parameter int unsigned RUN_W = 12,
    parameter int unsigned KEY_W = 132
);
  import ibs_pkg::*;

  logic req;
  logic valid;
  logic [KEY_W-1:0] key;
  logic [RUN_W-1:0] run;
  logic [TAG_W-1:0] tag;
  logic fin;
  logic eot;
  logic bad;

  modport tree(
      input req,
      output valid,
      output key,
      output run,
      output tag,
      output fin,
      output eot,
      output bad
  );

  modport out(
      output req,
      input valid,
      input key,
      input run,
      input tag,
      input fin,
      input eot,
      input bad
  );
endinterface
