// Packed output lines into the write manager

interface ibs_wr_stream_if;
  import ibs_pkg::*;

  logic valid;
  logic ready;
  logic [AXI_DATA_W-1:0] data;
  logic [AXI_STRB_W-1:0] strb;
  logic [2:0] count;
  logic [CRC_W-1:0] sum;
  logic [3:0][MAX_RUN_W-1:0] runs;
  logic [KEY_W_DEF-1:0] key;
  logic [3:0][RUN_LEN_W-1:0] offsets;
  logic last;
  logic eot;
  logic eos;
  logic bad;

  modport src(
      output valid,
      input ready,
      output data,
      output strb,
      output count,
      output sum,
      output runs,
      output key,
      output offsets,
      output last,
      output eot,
      output eos,
      output bad
  );

  modport snk(
      input valid,
      output ready,
      input data,
      input strb,
      input count,
      input sum,
      input runs,
      input key,
      input offsets,
      input last,
      input eot,
      input eos,
      input bad
  );
endinterface
