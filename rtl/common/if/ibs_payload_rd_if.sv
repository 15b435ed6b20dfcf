// Payload reads from the output assembler

interface ibs_payload_rd_if #(
    parameter int unsigned RUN_W = 12
);
  import ibs_pkg::*;

  logic req_valid;
  logic [PTAG_LINE_W-1:0] req_line;
  logic [PTAG_POS_W-1:0] req_pos;
  logic req_free;
  logic [RUN_W-1:0] req_run;
  logic [RUN_LEN_W-1:0] req_offset;

  logic rsp_valid;
  logic [AXI_DATA_W-1:0] rsp_data;
  logic rsp_err;

  modport out(
      output req_valid,
      output req_line,
      output req_pos,
      output req_free,
      output req_run,
      output req_offset,
      input rsp_valid,
      input rsp_data,
      input rsp_err
  );

  modport stg(
      input req_valid,
      input req_line,
      input req_pos,
      input req_free,
      input req_run,
      input req_offset,
      output rsp_valid,
      output rsp_data,
      output rsp_err
  );
endinterface
