// Control reads from the job engine

interface ibs_ctrl_rd_if;
  import ibs_pkg::*;

  logic req_valid;
  logic req_ready;
  logic [AXI_ADDR_W-1:0] req_addr;
  logic [2:0] req_beats;

  logic rsp_valid;
  logic [AXI_DATA_W-1:0] rsp_data;
  logic rsp_last;
  logic rsp_err;

  modport engine(
      output req_valid,
      input req_ready,
      output req_addr,
      output req_beats,
      input rsp_valid,
      input rsp_data,
      input rsp_last,
      input rsp_err
  );

  modport rd(
      input req_valid,
      output req_ready,
      input req_addr,
      input req_beats,
      output rsp_valid,
      output rsp_data,
      output rsp_last,
      output rsp_err
  );
endinterface
