// SECDED code construction

package ibs_secded_pkg;

  // Hamming bits plus one overall parity bit
  function automatic int unsigned chk_bits(int unsigned data_w);
    int unsigned r = 1;
    while ((1 << r) < data_w + r + 1) r++;
    return r + 1;
  endfunction

  // Code position of data bit i, skipping powers of two
  function automatic logic [15:0] data_pos(int unsigned i);
    int unsigned pos = 2;
    int unsigned seen = 0;
    do begin
      pos++;
      if ((pos & (pos - 1)) != 0) seen++;
    end while (seen <= i);
    return 16'(pos);
  endfunction

  // Syndrome names a data bit, a Hamming bit, or the overall parity bit
  function automatic logic pos_valid(logic [15:0] syndrome, int unsigned data_w);
    int unsigned r = chk_bits(data_w) - 1;
    return 32'(syndrome) <= data_w + r;
  endfunction

endpackage
