// Key column check

module ibs_key_check (
    input  ibs_pkg::col_t [ibs_pkg::MAX_COLS-1:0] cols,
    input  logic          [                  2:0] num_cols,
    input  logic          [                  1:0] esz,
    output logic                                  ok
);
  import ibs_pkg::*;

  // Widths each type allows
  function automatic logic width_fits(logic [2:0] ctype, logic [2:0] width_m1);
    case (ctype)
      COL_UINT, COL_SINT: return width_m1 inside {3'd0, 3'd1, 3'd3, 3'd7};
      COL_F32: return width_m1 == 3'd3;
      COL_F64: return width_m1 == 3'd7;
      COL_BYTES: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  always_comb begin
    logic [6:0] entry;
    logic [5:0] total;

    entry = entry_bytes(esz);
    total = '0;
    ok = num_cols >= 3'd1 && num_cols <= 3'(MAX_COLS) && esz <= ESZ_64;

    for (int unsigned c = 0; c < MAX_COLS; c++) begin
      if (3'(c) < num_cols) begin
        ok &= cols[c].reserved == '0;
        ok &= width_fits(cols[c].ctype, cols[c].width_m1);
        ok &= 7'(cols[c].offset) + 7'(cols[c].width_m1) < entry;
        ok &= !cols[c].null_en || 7'(cols[c].null_offset) < entry;
        ok &= cols[c].null_en
            || (!cols[c].nulls_last && cols[c].null_offset == '0 && cols[c].null_bit == '0);
        total += 6'(cols[c].width_m1) + 6'd1;
      end else begin
        // Unused columns must be all zero
        ok &= cols[c] == '0;
      end
    end

    ok &= total <= 6'd16;
  end

endmodule
