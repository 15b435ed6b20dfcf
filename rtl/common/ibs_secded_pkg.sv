// SECDED code construction

package ibs_secded_pkg;

  localparam int unsigned MAX_DATA_W = 256;

  typedef logic [15:0] pos_table_t[MAX_DATA_W];

  // Hamming bits plus one overall parity bit
  function automatic int unsigned chk_bits(int unsigned data_w);
    for (int unsigned r = 1; r < 16; r++) begin
      if ((1 << r) >= data_w + r + 1) return r + 1;
    end
    return 17;
  endfunction

  // Code positions of the data bits, skipping powers of two
  function automatic pos_table_t pos_table();
    pos_table_t table_out;
    int unsigned seen = 0;
    for (int unsigned pos = 3; pos < 2 * MAX_DATA_W; pos++) begin
      if ((pos & (pos - 1)) != 0 && seen < MAX_DATA_W) begin
        table_out[seen] = 16'(pos);
        seen++;
      end
    end
    return table_out;
  endfunction

  // Syndrome names a data bit, a Hamming bit, or the overall parity bit
  function automatic logic pos_valid(logic [15:0] syndrome, int unsigned data_w);
    int unsigned r = chk_bits(data_w) - 1;
    return 32'(syndrome) <= data_w + r;
  endfunction

endpackage
