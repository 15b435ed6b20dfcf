// Payload lookup of a run-formation key slot

interface ibs_rf_tag_if #(
    parameter int unsigned RUN_W = 12
);

  // Key slot of a tree entry
  logic req_valid;
  logic [RUN_W-1:0] req_run;
  logic [2:0] req_pos;

  // Payload entry of that key, RF_TAG_LAT cycles later
  logic rsp_valid;
  logic [RUN_W-1:0] rsp_run;
  logic rsp_half;
  logic [1:0] rsp_slot;
  logic rsp_err;

  modport out(
      output req_valid,
      output req_run,
      output req_pos,
      input rsp_valid,
      input rsp_run,
      input rsp_half,
      input rsp_slot,
      input rsp_err
  );

  modport rf(
      input req_valid,
      input req_run,
      input req_pos,
      output rsp_valid,
      output rsp_run,
      output rsp_half,
      output rsp_slot,
      output rsp_err
  );
endinterface
