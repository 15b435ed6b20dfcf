// Key normalizer

module ibs_key_norm #(
    parameter int unsigned LANES = 4,
    parameter int unsigned KEY_W = 132
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  ibs_pkg::col_t [  ibs_pkg::MAX_COLS-1:0]            cols,
    input  logic          [                    2:0]            num_cols,
    input  logic          [                    1:0]            esz,
    input  logic                                               in_valid,
    input  logic          [ibs_pkg::AXI_DATA_W-1:0]            in_data,
    output logic                                               out_valid,
    output logic          [              LANES-1:0][KEY_W-1:0] out_key
);
  import ibs_pkg::*;

  localparam int unsigned FULL_W = 132;
  localparam int unsigned FIELD_W = 65;
  localparam int unsigned VALUE_BYTES = 8;
  localparam int unsigned IDX_W = 6;

  typedef logic [IDX_W-1:0] byte_idx_t;

  // Per-column settings carried down the pipeline
  typedef struct packed {
    logic [2:0] ctype;
    logic [2:0] width_m1;
    logic desc;
    logic null_en;
    logic nulls_last;
    logic [2:0] null_bit;
  } enc_cfg_t;

  typedef struct packed {
    logic active;
    logic [4:0] start_byte;
    enc_cfg_t enc;
  } col_cfg_t;

  // Stage 1: byte selects
  logic s1_valid;
  logic [AXI_DATA_W-1:0] s1_data;
  col_cfg_t [MAX_COLS-1:0] s1_cfg;
  byte_idx_t [LANES-1:0][MAX_COLS-1:0][VALUE_BYTES-1:0] s1_sel;
  byte_idx_t [LANES-1:0][MAX_COLS-1:0] s1_null_sel;

  // Stage 2: extracted column bytes
  logic s2_valid;
  col_cfg_t [MAX_COLS-1:0] s2_cfg;
  logic [LANES-1:0][MAX_COLS-1:0][63:0] s2_raw;
  logic [LANES-1:0][MAX_COLS-1:0][7:0] s2_null_byte;

  col_cfg_t [MAX_COLS-1:0] cfg_in;
  byte_idx_t [LANES-1:0][MAX_COLS-1:0][VALUE_BYTES-1:0] sel_in;
  byte_idx_t [LANES-1:0][MAX_COLS-1:0] null_sel_in;

  // Lane base byte within the 64-byte word
  function automatic byte_idx_t lane_base(int unsigned lane, logic [1:0] size);
    if (LANES == 1) return '0;
    case (size)
      ESZ_16:  return byte_idx_t'(16 * lane);
      ESZ_32:  return lane < 2 ? byte_idx_t'(32 * lane) : '0;
      default: return '0;
    endcase
  endfunction

  // Decode column settings and byte selects
  always_comb begin
    logic [4:0] start;
    start = '0;
    for (int unsigned c = 0; c < MAX_COLS; c++) begin
      cfg_in[c].active = 3'(c) < num_cols;
      cfg_in[c].enc.ctype = cols[c].ctype;
      cfg_in[c].enc.width_m1 = cols[c].width_m1;
      cfg_in[c].enc.desc = cols[c].desc;
      cfg_in[c].enc.null_en = cols[c].null_en;
      cfg_in[c].enc.nulls_last = cols[c].nulls_last;
      cfg_in[c].enc.null_bit = cols[c].null_bit;
      cfg_in[c].start_byte = start;
      start = start + 5'(cols[c].width_m1) + 5'd1;
    end

    for (int unsigned l = 0; l < LANES; l++) begin
      for (int unsigned c = 0; c < MAX_COLS; c++) begin
        null_sel_in[l][c] = lane_base(l, esz) + cols[c].null_offset;
        for (int unsigned m = 0; m < VALUE_BYTES; m++) begin
          // Integers and floats are little-endian, byte strings keep memory order
          if (cols[c].ctype == 3'(COL_BYTES)) begin
            sel_in[l][c][m] = lane_base(l, esz) + cols[c].offset + byte_idx_t'(m);
          end else begin
            sel_in[l][c][m] = lane_base(l, esz) + cols[c].offset + byte_idx_t'(cols[c].width_m1) -
                byte_idx_t'(m);
          end
        end
      end
    end
  end

  // Register stage 1
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_data <= in_data;
    s1_cfg <= cfg_in;
    s1_sel <= sel_in;
    s1_null_sel <= null_sel_in;
  end

  // Extract column bytes in stage 2
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_cfg <= s1_cfg;
    for (int unsigned l = 0; l < LANES; l++) begin
      for (int unsigned c = 0; c < MAX_COLS; c++) begin
        s2_null_byte[l][c] <= s1_data[8*s1_null_sel[l][c]+:8];
        for (int unsigned m = 0; m < VALUE_BYTES; m++) begin
          s2_raw[l][c][63-8*m-:8] <= 3'(m) <= s1_cfg[c].enc.width_m1 ?
              s1_data[8*s1_sel[l][c][m]+:8] : 8'h00;
        end
      end
    end
  end

  // Encode one column as its null-rank bit and left-aligned value bits
  function automatic logic [FIELD_W-1:0] encode(enc_cfg_t setting, logic [63:0] raw,
                                                logic [7:0] null_byte);
    logic [63:0] mask;
    logic [63:0] value;
    logic is_nan;
    logic is_zero;
    logic is_null;
    logic rank;

    mask = ~(64'hFFFF_FFFF_FFFF_FFFF >> (8 * (int'(setting.width_m1) + 1)));
    is_nan = 1'b0;
    is_zero = 1'b0;
    if (setting.ctype == COL_F32) begin
      is_nan  = &raw[62:55] && |raw[54:32];
      is_zero = ~|raw[62:32];
    end else if (setting.ctype == COL_F64) begin
      is_nan  = &raw[62:52] && |raw[51:0];
      is_zero = ~|raw[62:0];
    end

    // Map type to unsigned order
    case (setting.ctype)
      COL_SINT: value = raw ^ 64'h8000_0000_0000_0000;
      COL_F32, COL_F64: begin
        if (is_nan) begin
          value = setting.ctype == COL_F32 ? 64'h7FC0_0000_0000_0000 : 64'h7FF8_0000_0000_0000;
        end else if (is_zero) begin
          value = '0;
        end else begin
          value = raw;
        end
        value = value[63] ? ~value & mask : value ^ 64'h8000_0000_0000_0000;
      end
      default:  value = raw;
    endcase

    // Apply the order, NaN last in both orders
    if (setting.desc) begin
      value = is_nan ? mask : ~value & mask;
    end

    is_null = setting.null_en && null_byte[setting.null_bit];
    if (is_null) begin
      value = '0;
    end
    rank = setting.null_en ? is_null == setting.nulls_last : 1'b1;
    return {rank, value};
  endfunction

  // Encode and pack in stage 3
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= s2_valid;
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic [FULL_W-1:0] packed_key;

    always_comb begin
      packed_key = '0;
      for (int unsigned c = 0; c < MAX_COLS; c++) begin
        logic [FULL_W-1:0] placed;
        placed = {encode(s2_cfg[c].enc, s2_raw[l][c], s2_null_byte[l][c]), (FULL_W - FIELD_W)'(0)};
        // Each earlier column adds a rank bit, so this is a fixed shift then a byte shift
        placed = placed >> c;
        placed = placed >> {s2_cfg[c].start_byte, 3'b000};
        if (s2_cfg[c].active) begin
          packed_key |= placed;
        end
      end
    end

    logic [KEY_W-1:0] aligned;

    // Left-align in KEY_W bits
    if (KEY_W >= FULL_W) begin : g_pad
      always_comb begin
        aligned = '0;
        aligned[KEY_W-1-:FULL_W] = packed_key;
      end
    end else begin : g_trim
      assign aligned = packed_key[FULL_W-1-:KEY_W];
    end

    always_ff @(posedge clk) begin
      out_key[l] <= aligned;
    end
  end

endmodule
