// Refill requests for released staging halves

interface ibs_refill_if #(
    parameter int unsigned RUN_W = 12
);
  logic valid;
  logic ready;
  logic [RUN_W-1:0] run;
  logic half;
  logic urgent;

  modport stg(output valid, input ready, output run, output half, output urgent);

  modport rd(input valid, output ready, input run, input half, input urgent);
endinterface
