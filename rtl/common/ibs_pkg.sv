// Ironbridge-Sort shared definitions

package ibs_pkg;

  // Bus widths
  localparam int unsigned AXI_DATA_W = 512;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ADDR_W = 48;
  localparam int unsigned AXI_ID_W = 7;
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;

  // Product sizes
  localparam int unsigned LEVELS_DEF = 12;
  localparam int unsigned DEEP_LEVELS_DEF = 7;
  localparam int unsigned KEY_W_DEF = 132;
  localparam int unsigned MAX_RUN_W = 12;
  localparam int unsigned PTAG_LINE_W = 15;
  localparam int unsigned PTAG_POS_W = 2;
  localparam int unsigned TAG_W = PTAG_LINE_W + PTAG_POS_W + 1;
  localparam int unsigned KEY_CW_W = 141;
  localparam int unsigned PAY_QW_W = 137;
  localparam int unsigned PAY_CW_W = 4 * PAY_QW_W;
  localparam int unsigned RUN_LEN_W = 30;
  localparam int unsigned CNT_W = 64;
  localparam int unsigned CRC_W = 64;

  // Fixed read latencies between units
  localparam int unsigned KEYSLOT_RD_LAT = 2;
  localparam int unsigned PAYLOAD_RD_LAT = 4;
  localparam int unsigned KEYNORM_LAT = 3;
  localparam int unsigned RF_TAG_LAT = 2;

  // AXI constants
  localparam logic [2:0] AXSIZE_64B = 3'd6;
  localparam logic [1:0] AXBURST_INCR = 2'b01;
  localparam logic [3:0] AXCACHE_NORMAL = 4'b0011;
  localparam logic [2:0] AXPROT_DATA = 3'b000;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam int unsigned WR_IDS = 4;
  localparam int unsigned WR_ID_W = $clog2(WR_IDS);
  localparam int unsigned RD_IDS = 128;
  localparam int unsigned WR_OUTSTANDING = 128;
  localparam int unsigned RD_RETRIES = 2;
  localparam int unsigned CTRL_TAGS = 16;
  localparam int unsigned CTRL_TAG_W = $clog2(CTRL_TAGS);

  // Entry sizes
  typedef enum logic [1:0] {
    ESZ_16 = 2'd0,
    ESZ_32 = 2'd1,
    ESZ_64 = 2'd2
  } esz_e;

  // Job opcodes
  typedef enum logic [7:0] {
    OP_NONE = 8'd0,
    OP_MERGE = 8'd1,
    OP_RUNFORM = 8'd2,
    OP_RESUME = 8'd3
  } opcode_e;

  // Key column types
  typedef enum logic [2:0] {
    COL_UINT = 3'd0,
    COL_SINT = 3'd1,
    COL_F32 = 3'd2,
    COL_F64 = 3'd3,
    COL_BYTES = 3'd4
  } col_type_e;

  // Key column descriptor, bit-exact with the memory format
  typedef struct packed {
    logic [7:0] reserved;
    logic [2:0] null_bit;
    logic [5:0] null_offset;
    logic nulls_last;
    logic null_en;
    logic desc;
    logic [2:0] width_m1;
    logic [2:0] ctype;
    logic [5:0] offset;
  } col_t;

  localparam int unsigned MAX_COLS = 4;

  // Job configuration as held by every unit for the active job
  typedef struct packed {
    logic [7:0] opcode;
    logic [1:0] esz;
    logic [15:0] tag;
    logic [12:0] num_runs;
    logic [2:0] num_cols;
    col_t [MAX_COLS-1:0] cols;
    logic [AXI_ADDR_W-1:0] src_addr;
    logic [AXI_ADDR_W-1:0] out_addr;
    logic [AXI_ADDR_W-1:0] ckpt_addr;
    logic [39:0] num_entries;
    logic [AXI_ADDR_W-1:0] table_out_addr;
    logic [31:0] timeout;
  } job_cfg_t;

  // Payload tag carried by every key and tree entry
  typedef struct packed {
    logic last;
    logic [PTAG_LINE_W-1:0] line;
    logic [PTAG_POS_W-1:0] pos;
  } ptag_t;

  // Tree entry fields above the key: {parity, key, run, payload tag, key slot position, fin, eot}
  localparam int unsigned ENT_EOT_BIT = 0;
  localparam int unsigned ENT_FIN_BIT = 1;
  localparam int unsigned ENT_POS_LSB = 2;
  localparam int unsigned ENT_POS_W = 3;
  localparam int unsigned ENT_TAG_LSB = ENT_POS_LSB + ENT_POS_W;
  localparam int unsigned ENT_RUN_LSB = ENT_TAG_LSB + TAG_W;
  localparam int unsigned ENT_FIXED_W = ENT_RUN_LSB + 1;

  // Totals and last committed pair that a resumed job starts from, zero otherwise
  typedef struct packed {
    logic valid;
    logic [CNT_W-1:0] out_count;
    logic [CRC_W-1:0] out_sum;
    logic [CNT_W-1:0] in_count;
    logic [CRC_W-1:0] in_sum;
    logic last_valid;
    logic [MAX_RUN_W-1:0] last_run;
    logic [KEY_W_DEF-1:0] last_key;
    logic [31:0] tiles_done;
  } job_seed_t;

  // Record status
  typedef enum logic [7:0] {
    ST_GOOD = 8'd0,
    ST_FAILED = 8'd1,
    ST_ABORTED = 8'd2,
    ST_PREEMPTED = 8'd3
  } status_e;

  // Error units
  typedef enum logic [7:0] {
    UNIT_NONE = 8'd0,
    UNIT_JOB = 8'd1,
    UNIT_READ = 8'd2,
    UNIT_STAGING = 8'd3,
    UNIT_TREE = 8'd4,
    UNIT_OUT = 8'd5,
    UNIT_WRITE = 8'd6,
    UNIT_INTEGRITY = 8'd7,
    UNIT_CKPT = 8'd8,
    UNIT_RUNFORM = 8'd9,
    UNIT_CSR = 8'd10
  } unit_e;

  // Error codes
  typedef enum logic [7:0] {
    ERR_NONE = 8'h00,
    ERR_DESC_BAD = 8'h01,
    ERR_RUN_BAD = 8'h02,
    ERR_CKPT_BAD = 8'h03,
    ERR_UNSUPPORTED = 8'h04,
    ERR_ABORTED = 8'h05,
    ERR_PREEMPTED = 8'h06,
    ERR_RD_SLVERR = 8'h10,
    ERR_RD_DECERR = 8'h11,
    ERR_RD_TIMEOUT = 8'h12,
    ERR_STATE_ECC = 8'h13,
    ERR_PAY_ECC = 8'h20,
    ERR_KEY_ECC = 8'h21,
    ERR_FREE_ECC = 8'h22,
    ERR_LINE_LOST = 8'h23,
    ERR_FCST_PARITY = 8'h24,
    ERR_FCST_PICK = 8'h25,
    ERR_TREE_PARITY = 8'h30,
    ERR_TREE_TABLE = 8'h31,
    ERR_WR_RESP = 8'h40,
    ERR_WR_TIMEOUT = 8'h41,
    ERR_IN_ORDER = 8'h50,
    ERR_OUT_ORDER = 8'h51,
    ERR_COUNT = 8'h52,
    ERR_CHECKSUM = 8'h53,
    ERR_ORDER_ECC = 8'h54,
    ERR_OUT_ECC = 8'h55,
    ERR_OFFSET_ECC = 8'h56,
    ERR_CKPT_ECC = 8'h60,
    ERR_RF_ECC = 8'h70
  } err_code_e;

  // Fatal error report
  typedef struct packed {
    logic valid;
    logic [7:0] unit;
    logic [7:0] code;
    logic [31:0] run;
    logic [31:0] offset;
  } err_t;

  // Counter events, one pulse per event, each bit driven by one unit
  typedef struct packed {
    logic offset_corr;
    logic out_corr;
    logic order_corr;
    logic free_corr;
    logic rf_tile;
    logic ckpt_written;
    logic tree_table;
    logic ckpt_uncorr;
    logic ckpt_corr;
    logic first_aw;
    logic tree_defer;
    logic rd_beat;
    logic pred_hold;
    logic out_entry;
    logic tree_parity;
    logic state_uncorr;
    logic state_corr;
    logic err_dropped;
    logic out_order;
    logic in_order;
    logic wr_stray;
    logic wr_timeout;
    logic wr_err;
    logic rd_stray;
    logic rd_timeout;
    logic rd_decerr;
    logic rd_slverr;
    logic rd_retry;
    logic ecc_key_uncorr;
    logic ecc_key_corr;
    logic ecc_pay_uncorr;
    logic ecc_pay_corr;
  } evt_t;

  // Descriptor, completion record and checkpoint constants
  localparam logic [31:0] REG_ID_VALUE = 32'h4942_5331;
  localparam logic [31:0] CKPT_MAGIC = 32'h4942_5343;
  localparam int unsigned RECORD_BYTES = 64;
  localparam int unsigned CKPT_HDR_BYTES = 256;
  localparam logic [63:0] CRC64_POLY_REFL = 64'hC96C_5795_D787_0F42;
  localparam logic [63:0] CRC64_INIT = 64'hFFFF_FFFF_FFFF_FFFF;
  localparam logic [63:0] CRC64_XOROUT = 64'hFFFF_FFFF_FFFF_FFFF;

  // Register addresses
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CONFIG = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] REG_TIMEOUT = 12'h018;
  localparam logic [11:0] REG_SQ_BASE_LO = 12'h020;
  localparam logic [11:0] REG_SQ_BASE_HI = 12'h024;
  localparam logic [11:0] REG_SQ_SIZE = 12'h028;
  localparam logic [11:0] REG_SQ_HEAD = 12'h02C;
  localparam logic [11:0] REG_SQ_TAIL = 12'h030;
  localparam logic [11:0] REG_CQ_BASE_LO = 12'h040;
  localparam logic [11:0] REG_CQ_BASE_HI = 12'h044;
  localparam logic [11:0] REG_CQ_SIZE = 12'h048;
  localparam logic [11:0] REG_CQ_HEAD = 12'h04C;
  localparam logic [11:0] REG_CQ_TAIL = 12'h050;
  localparam logic [11:0] REG_EQ_BASE_LO = 12'h060;
  localparam logic [11:0] REG_EQ_BASE_HI = 12'h064;
  localparam logic [11:0] REG_EQ_SIZE = 12'h068;
  localparam logic [11:0] REG_EQ_HEAD = 12'h06C;
  localparam logic [11:0] REG_EQ_TAIL = 12'h070;
  localparam logic [11:0] REG_CKPT_INFO = 12'h080;
  localparam logic [11:0] REG_RF_STATUS = 12'h084;
  localparam logic [11:0] REG_CNT_BASE = 12'h100;
  localparam logic [11:0] REG_PERF_BASE = 12'h180;
  localparam logic [31:0] TIMEOUT_RESET = 32'h0010_0000;

  // Entries per 64-byte beat
  function automatic logic [2:0] entries_per_beat(logic [1:0] esz);
    case (esz)
      ESZ_16: return 3'd4;
      ESZ_32: return 3'd2;
      default: return 3'd1;
    endcase
  endfunction

  // Beats per chunk of four entries
  function automatic logic [2:0] beats_per_chunk(logic [1:0] esz);
    case (esz)
      ESZ_16: return 3'd1;
      ESZ_32: return 3'd2;
      default: return 3'd4;
    endcase
  endfunction

  // Entry size in bytes
  function automatic logic [6:0] entry_bytes(logic [1:0] esz);
    case (esz)
      ESZ_16: return 7'd16;
      ESZ_32: return 7'd32;
      default: return 7'd64;
    endcase
  endfunction

endpackage
