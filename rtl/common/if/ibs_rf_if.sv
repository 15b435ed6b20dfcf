// Run formation between staging and the run former

interface ibs_rf_if #(
    parameter int unsigned RUN_W = 12,
    parameter int unsigned KEY_W = 132
);

  // Normalized keys of each R beat
  logic key_valid;
  logic [RUN_W-1:0] key_run;
  logic key_half;
  logic [1:0] key_beat;
  logic [3:0][KEY_W-1:0] key;

  // Chunk whose keys have all been passed on
  logic chunk_valid;
  logic [RUN_W-1:0] chunk_run;
  logic chunk_half;
  logic [2:0] chunk_count;

  // Sorted keys into the key half of one leaf
  logic wr_valid;
  logic [RUN_W-1:0] wr_run;
  logic wr_half;
  logic [3:0][KEY_W-1:0] wr_key;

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
      output key_half,
      output key_beat,
      output key,
      output chunk_valid,
      output chunk_run,
      output chunk_half,
      output chunk_count,
      input wr_valid,
      input wr_run,
      input wr_half,
      input wr_key,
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
      input key_half,
      input key_beat,
      input key,
      input chunk_valid,
      input chunk_run,
      input chunk_half,
      input chunk_count,
      output wr_valid,
      output wr_run,
      output wr_half,
      output wr_key,
      output avail_valid,
      output avail_run,
      output avail_first,
      output avail_count,
      output avail_last,
      output avail_eot
  );
endinterface
