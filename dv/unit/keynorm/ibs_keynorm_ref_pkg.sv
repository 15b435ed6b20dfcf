// Normalized key reference model

package ibs_keynorm_ref_pkg;
  import ibs_pkg::*;

  typedef logic [7:0] entry_t[64];

  // Value of a column as an integer, right-aligned
  function automatic logic [63:0] column_value(entry_t entry, col_t col, output logic nan);
    int unsigned width;
    int unsigned bits;
    logic [63:0] raw;
    logic [63:0] mask;
    logic [63:0] sign;
    logic [63:0] value;
    int unsigned exp_bits;
    int unsigned man_bits;
    logic [63:0] exponent;
    logic [63:0] mantissa;

    width = int'(col.width_m1) + 1;
    bits  = 8 * width;
    mask  = bits == 64 ? '1 : (64'd1 << bits) - 1;
    sign  = 64'd1 << (bits - 1);
    nan   = 1'b0;

    // Read the bytes in the order the type asks for
    raw   = '0;
    for (int unsigned i = 0; i < width; i++) begin
      if (col.ctype == COL_BYTES) begin
        raw = (raw << 8) | 64'(entry[(col.offset+i)%64]);
      end else begin
        raw |= 64'(entry[(col.offset+i)%64]) << (8 * i);
      end
    end

    value = raw;
    if (col.ctype == COL_SINT) begin
      value = raw ^ sign;
    end else if (col.ctype == COL_F32 || col.ctype == COL_F64) begin
      exp_bits = width == 4 ? 8 : 11;
      man_bits = bits - 1 - exp_bits;
      exponent = (raw >> man_bits) & ((64'd1 << exp_bits) - 1);
      mantissa = raw & ((64'd1 << man_bits) - 1);
      if (raw == sign) begin
        value = '0;
      end
      if (exponent == (64'd1 << exp_bits) - 1 && mantissa != 0) begin
        nan   = 1'b1;
        value = width == 4 ? 64'h7FC0_0000 : 64'h7FF8_0000_0000_0000;
      end
      if ((value & sign) == 0) begin
        value = value | sign;
      end else begin
        value = ~value & mask;
      end
    end

    if (col.desc) begin
      value = nan ? mask : value ^ mask;
    end
    return value;
  endfunction

  // Whole key, column 0 first, left-aligned in 132 bits
  function automatic logic [131:0] normalize(entry_t entry, col_t cols[4], int unsigned num_cols);
    logic [131:0] key;
    int unsigned pos;
    key = '0;
    pos = 132;
    for (int unsigned c = 0; c < num_cols; c++) begin
      logic nan;
      logic is_null;
      logic rank;
      logic [63:0] value;
      int unsigned bits;
      bits = 8 * (int'(cols[c].width_m1) + 1);
      is_null = cols[c].null_en && entry[cols[c].null_offset][cols[c].null_bit];
      value = column_value(entry, cols[c], nan);
      if (!cols[c].null_en) begin
        rank = 1'b1;
      end else if (is_null) begin
        rank  = cols[c].nulls_last;
        value = '0;
      end else begin
        rank = !cols[c].nulls_last;
      end
      pos -= 1;
      key[pos] = rank;
      for (int unsigned b = 0; b < bits; b++) begin
        key[pos-1-b] = value[bits-1-b];
      end
      pos -= bits;
    end
    return key;
  endfunction

  // Column descriptor from its fields
  function automatic col_t make_col(int unsigned offset, col_type_e ctype, int unsigned width,
                                    logic desc = 0, logic null_en = 0, logic nulls_last = 0,
                                    int unsigned null_offset = 0, int unsigned null_bit = 0);
    col_t col;
    col = '0;
    col.offset = 6'(offset);
    col.ctype = ctype;
    col.width_m1 = 3'(width - 1);
    col.desc = desc;
    col.null_en = null_en;
    col.nulls_last = nulls_last;
    col.null_offset = 6'(null_offset);
    col.null_bit = 3'(null_bit);
    return col;
  endfunction

endpackage
