// Control reads from the job engine

interface ibs_ctrl_rd_if;
  import ibs_pkg::*;

  logic req_valid;
  logic req_ready;
  logic [AXI_ADDR_W-1:0] req_addr;
  logic [2:0] req_beats;
  logic [CTRL_TAG_W-1:0] req_tag;

  logic rsp_valid;
  logic [AXI_DATA_W-1:0] rsp_data;
  logic rsp_last;
  logic rsp_err;
  logic [CTRL_TAG_W-1:0] rsp_tag;

  modport engine(
      output req_valid,
      input req_ready,
      output req_addr,
      output req_beats,
      output req_tag,
      input rsp_valid,
      input rsp_data,
      input rsp_last,
      input rsp_err,
      input rsp_tag
  );

  modport rd(
      input req_valid,
      output req_ready,
      input req_addr,
      input req_beats,
      input req_tag,
      output rsp_valid,
      output rsp_data,
      output rsp_last,
      output rsp_err,
      output rsp_tag
  );
endinterface
