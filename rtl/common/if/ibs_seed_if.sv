// Seed keys of resumed runs for the input-order check

interface ibs_seed_if #(
    parameter int unsigned RUN_W = 12,
    parameter int unsigned KEY_W = 132
);
  logic valid;
  logic [RUN_W-1:0] run;
  logic [KEY_W-1:0] key;
  logic ready;

  modport stg(output valid, output run, output key, input ready);

  modport chk(input valid, input run, input key, output ready);
endinterface
