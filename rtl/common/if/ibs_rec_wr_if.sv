// Record and checkpoint writes through the write manager

interface ibs_rec_wr_if;
  import ibs_pkg::*;

  logic valid;
  logic ready;
  logic [AXI_ADDR_W-1:0] addr;
  logic [AXI_DATA_W-1:0] data;
  logic [AXI_STRB_W-1:0] strb;
  logic [2:0] beats;
  logic last;

  logic done;
  logic err;

  modport src(
      output valid,
      input ready,
      output addr,
      output data,
      output strb,
      output beats,
      output last,
      input done,
      input err
  );

  modport wr(
      input valid,
      output ready,
      input addr,
      input data,
      input strb,
      input beats,
      input last,
      output done,
      output err
  );
endinterface
