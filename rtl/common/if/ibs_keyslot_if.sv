// Key slot reads, pops and arrivals between staging and the leaf cell

interface ibs_keyslot_if #(
    parameter int unsigned RUN_W = 12,
    parameter int unsigned KEY_W = 132,
    localparam int unsigned SLOT_W = KEY_W + ibs_pkg::TAG_W,
    localparam int unsigned CW_W = SLOT_W + ibs_secded_pkg::chk_bits(SLOT_W)
);

  // Channel of the next cycle's read, so that staging can register it beside every bank
  logic [RUN_W-2:0] rd_next_chan;

  // Read of head and second of an even and an odd run
  logic rd_en;
  logic [RUN_W-2:0] rd_chan;
  logic [2:0] rd_pos_a0;
  logic [2:0] rd_pos_a1;
  logic [2:0] rd_pos_b0;
  logic [2:0] rd_pos_b1;
  logic [CW_W-1:0] rd_cw_a0;
  logic [CW_W-1:0] rd_cw_a1;
  logic [CW_W-1:0] rd_cw_b0;
  logic [CW_W-1:0] rd_cw_b1;

  // Key slot freed by a pop
  logic pop_valid;
  logic [RUN_W-1:0] pop_run;
  logic [2:0] pop_pos;

  // Chunk of keys made visible
  logic avail_valid;
  logic [RUN_W-1:0] avail_run;
  logic [2:0] avail_first;
  logic [2:0] avail_count;
  logic avail_last;
  logic avail_eot;
  logic [ibs_pkg::RUN_LEN_W-3:0] avail_chunk;

  modport tree(
      output rd_next_chan,
      output rd_en,
      output rd_chan,
      output rd_pos_a0,
      output rd_pos_a1,
      output rd_pos_b0,
      output rd_pos_b1,
      input rd_cw_a0,
      input rd_cw_a1,
      input rd_cw_b0,
      input rd_cw_b1,
      output pop_valid,
      output pop_run,
      output pop_pos,
      input avail_valid,
      input avail_run,
      input avail_first,
      input avail_count,
      input avail_last,
      input avail_eot,
      input avail_chunk
  );

  modport stg(
      input rd_next_chan,
      input rd_en,
      input rd_chan,
      input rd_pos_a0,
      input rd_pos_a1,
      input rd_pos_b0,
      input rd_pos_b1,
      output rd_cw_a0,
      output rd_cw_a1,
      output rd_cw_b0,
      output rd_cw_b1,
      input pop_valid,
      input pop_run,
      input pop_pos,
      output avail_valid,
      output avail_run,
      output avail_first,
      output avail_count,
      output avail_last,
      output avail_eot,
      output avail_chunk
  );
endinterface
