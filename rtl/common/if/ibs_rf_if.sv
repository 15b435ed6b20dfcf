// Run formation between staging and the run former

interface ibs_rf_if #(
    parameter int unsigned RUN_W = 12,
    parameter int unsigned KEY_W = 132
);
  import ibs_pkg::*;

  // Normalized keys of each R beat
  logic key_valid;
  logic [RUN_W-1:0] key_run;
  logic [1:0] key_beat;
  logic [3:0][KEY_W-1:0] key;
  logic [3:0][TAG_W-1:0] key_tag;

  // Chunk whose keys have all been passed on
  logic chunk_valid;
  logic [RUN_W-1:0] chunk_run;
  logic [2:0] chunk_count;

  // Sorted keys into the key half of one leaf
  logic wr_valid;
  logic [RUN_W-1:0] wr_run;
  logic wr_half;
  logic [3:0][KEY_W-1:0] wr_key;
  logic [3:0][TAG_W-1:0] wr_tag;

  // Leaf chunks for the tree
  logic avail_valid;
  logic [RUN_W-1:0] avail_run;
  logic [2:0] avail_first;
  logic [2:0] avail_count;
  logic avail_last;
  logic avail_eot;

  modport stg(
      output key_valid,
      output key_run,
      output key_beat,
      output key,
      output key_tag,
      output chunk_valid,
      output chunk_run,
      output chunk_count,
      input wr_valid,
      input wr_run,
      input wr_half,
      input wr_key,
      input wr_tag,
      input avail_valid,
      input avail_run,
      input avail_first,
      input avail_count,
      input avail_last,
      input avail_eot
  );

  modport rf(
      input key_valid,
      input key_run,
      input key_beat,
      input key,
      input key_tag,
      input chunk_valid,
      input chunk_run,
      input chunk_count,
      output wr_valid,
      output wr_run,
      output wr_half,
      output wr_key,
      output wr_tag,
      output avail_valid,
      output avail_run,
      output avail_first,
      output avail_count,
      output avail_last,
      output avail_eot
  );
endinterface
