// Leaf pops reported for the input-order check

interface ibs_pop_if #(
    parameter int unsigned RUN_W = 12,
    parameter int unsigned KEY_W = 132
);
  logic valid;
  logic [RUN_W-1:0] run;
  logic [2:0] pos;
  logic [KEY_W-1:0] key;
  logic [ibs_pkg::RUN_LEN_W-1:0] offset;

  modport tree(output valid, output run, output pos, output key, output offset);

  modport chk(input valid, input run, input pos, input key, input offset);
endinterface
