// Job engine types

package ibs_job_pkg;
  import ibs_pkg::*;

  localparam int unsigned RUNS_PER_BEAT = 4;
  localparam int unsigned RING_IDX_W = 16;

  // Descriptor as laid out in memory, byte 0 in the low bits
  typedef struct packed {
    logic [63:0] table_out_addr;
    logic [63:0] num_entries;
    col_t [MAX_COLS-1:0] cols;
    logic [63:0] ckpt_addr;
    logic [63:0] out_addr;
    logic [63:0] src_addr;
    logic [7:0] flags;
    logic [7:0] num_cols;
    logic [15:0] num_runs;
    logic [15:0] tag;
    logic [7:0] entry_size;
    logic [7:0] opcode;
  } desc_t;

  // Run-table entry as laid out in memory
  typedef struct packed {
    logic [31:0] reserved;
    logic [31:0] length;
    logic [63:0] base;
  } table_entry_t;

  // Checked run-table entry as buffered
  typedef struct packed {
    logic bad;
    logic [AXI_ADDR_W-1:0] base;
    logic [RUN_LEN_W-1:0] length;
  } run_entry_t;

  typedef run_entry_t [RUNS_PER_BEAT-1:0] run_beat_t;

  // Completion and error record
  typedef struct packed {
    logic [63:0] reserved_hi;
    logic [63:0] cycles;
    logic [63:0] in_sum;
    logic [63:0] in_count;
    logic [63:0] out_sum;
    logic [63:0] out_count;
    logic [31:0] offset;
    logic [31:0] run;
    logic [7:0]  reserved_lo;
    logic [7:0]  flags;
    logic [7:0]  code;
    logic [7:0]  unit;
    logic [7:0]  status;
    logic [7:0]  opcode;
    logic [15:0] tag;
  } record_t;

  // Outcome of a job that did not end good
  typedef struct packed {
    logic valid;
    logic [7:0] status;
    logic [7:0] unit;
    logic [7:0] code;
    logic [31:0] run;
    logic [31:0] offset;
  } reason_t;

  // Engine sequence
  typedef enum logic [4:0] {
    S_IDLE,
    S_FETCH,
    S_FETCH_WAIT,
    S_CHECK,
    S_DECIDE,
    S_LOAD,
    S_VERIFY,
    S_START,
    S_RUN,
    S_DRAIN,
    S_COMPARE,
    S_VERDICT,
    S_CKPT,
    S_TABLE,
    S_RECORD,
    S_FLUSH
  } state_e;
endpackage
