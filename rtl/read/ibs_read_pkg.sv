// Read scheduler types

package ibs_read_pkg;
  import ibs_pkg::*;

  localparam int unsigned LINE_W = AXI_ADDR_W - 6;
  localparam int unsigned CHUNK_W = RUN_LEN_W - 2;
  localparam int unsigned TIME_W = 33;
  localparam int unsigned TAG_IDX_W = 8;

  // Per-run fetch state, one SECDED word per run
  typedef struct packed {
    logic [LINE_W-1:0] line;
    logic [RUN_LEN_W-1:0] length;
    logic [RUN_LEN_W-1:0] arrived;
    logic [CHUNK_W-1:0] next_chunk;
    logic [1:0] first_slot;
    logic started;
    logic prev_valid;
    logic [TAG_IDX_W-1:0] prev_tag;
  } fetch_state_t;

  // Static part of an ID-table entry
  typedef struct packed {
    logic [MAX_RUN_W-1:0] run;
    logic half;
    logic [RUN_LEN_W-1:0] offset;
    logic [1:0] first;
    logic [2:0] limit;
    logic [2:0] count_from;
    logic last;
    logic seed;
    logic [1:0] seed_slot;
    logic seed_only;
    logic [LINE_W-1:0] line;
    logic [1:0] len;
    logic [3:0] line_valid;
    logic [3:0][PTAG_LINE_W-1:0] pool_line;
  } burst_info_t;

  // Chunk burst waiting for the AR channel
  typedef struct packed {
    logic [TAG_IDX_W-1:0] tag;
    logic [LINE_W-1:0] line;
    logic [1:0] len;
  } request_t;

  // Running total of one attempt
  typedef struct packed {
    logic parity;
    logic [2:0] count;
    logic [CRC_W-1:0] sum;
  } partial_t;

  // End of an attempt as seen at RLAST
  typedef enum logic [1:0] {
    OUT_OKAY   = 2'd0,
    OUT_SLVERR = 2'd1,
    OUT_DECERR = 2'd2,
    OUT_BROKEN = 2'd3
  } outcome_e;

  localparam int unsigned STATE_W = $bits(fetch_state_t);
  localparam int unsigned STATE_CW_W = STATE_W + ibs_secded_pkg::chk_bits(STATE_W);
  localparam int unsigned INFO_W = $bits(burst_info_t);
  localparam int unsigned INFO_CW_W = INFO_W + ibs_secded_pkg::chk_bits(INFO_W);
  localparam int unsigned PARTIAL_W = $bits(partial_t);

endpackage
