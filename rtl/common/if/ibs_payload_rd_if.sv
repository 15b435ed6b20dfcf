// Payload reads from the output assembler

interface ibs_payload_rd_if #(
    parameter int unsigned RUN_W = 12
);
  import ibs_pkg::*;

  logic req_valid;
  logic [RUN_W-1:0] req_run;
  logic [TAG_W-1:0] req_tag;

  logic rsp_valid;
  logic [AXI_DATA_W-1:0] rsp_data;
  logic rsp_err;
  logic [RUN_LEN_W-1:0] rsp_offset;

  modport out(
      output req_valid,
      output req_run,
      output req_tag,
      input rsp_valid,
      input rsp_data,
      input rsp_err,
      input rsp_offset
  );

  modport stg(
      input req_valid,
      input req_run,
      input req_tag,
      output rsp_valid,
      output rsp_data,
      output rsp_err,
      output rsp_offset
  );
endinterface
