// Read scheduler testbench shared state

package tb_read_pkg;

  localparam longint unsigned RUN_SPACING = 64'h1_0000;
  localparam longint unsigned RUN_AREA = 64'h1000_0000;
  localparam int unsigned MAX_RUNS = 4096;

  // Memory model knobs
  int unsigned lat_min = 20;
  int unsigned lat_max = 200;
  int unsigned r_gap_pct = 10;
  bit oldest_first = 0;
  int unsigned ar_busy_pct = 10;
  int unsigned stage_busy_pct = 10;
  int unsigned refill_delay_max = 40;
  bit hang_release = 0;

  // Faults keyed by burst address
  int unsigned slverr_left[longint unsigned];
  bit decerr_at[longint unsigned];
  bit hang_at[longint unsigned];
  int unsigned stray_ids[$];

  // Run table of the current job
  int unsigned num_runs;
  int unsigned esz;
  longint unsigned run_base[MAX_RUNS];
  int unsigned run_length[MAX_RUNS];
  int unsigned run_first[MAX_RUNS];
  int unsigned run_arrived[MAX_RUNS];

  // Scoreboard
  int unsigned errors = 0;
  int unsigned runs_done = 0;
  int unsigned chunk_events = 0;
  int unsigned ar_reuse = 0;
  bit loads_halt = 0;

  function automatic void fail(string what);
    $display("ERROR %s", what);
    errors++;
  endfunction

  // Data of one 64-byte line, a hash of its address
  function automatic logic [511:0] line_data(longint unsigned addr);
    logic [511:0] line;
    longint unsigned x;
    for (int k = 0; k < 8; k++) begin
      x = (addr >> 6) * 8 + longint'(k) + 64'h9E37_79B9_7F4A_7C15;
      x = (x ^ (x >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      x = (x ^ (x >> 27)) * 64'h94D0_49BB_1331_11EB;
      x = x ^ (x >> 31);
      line[64*k+:64] = x;
    end
    return line;
  endfunction

  function automatic int unsigned entry_size();
    return 16 << esz;
  endfunction

  function automatic int unsigned chunk_beats();
    return 1 << esz;
  endfunction

  // Bitwise CRC-64/XZ, reflected, one byte at a time
  function automatic logic [63:0] crc64_xz(byte unsigned data[]);
    logic [63:0] crc;
    crc = 64'hFFFF_FFFF_FFFF_FFFF;
    foreach (data[i]) begin
      crc ^= 64'(data[i]);
      for (int b = 0; b < 8; b++) begin
        crc = crc[0] ? (crc >> 1) ^ 64'hC96C_5795_D787_0F42 : crc >> 1;
      end
    end
    return crc ^ 64'hFFFF_FFFF_FFFF_FFFF;
  endfunction

  // Bytes of entry e of run r
  function automatic void entry_data(int unsigned r, int unsigned e, ref byte unsigned data[]);
    longint unsigned addr;
    logic [511:0] line;
    addr = run_base[r] + longint'(e) * entry_size();
    data = new[entry_size()];
    line = line_data(addr & ~64'h3F);
    for (int i = 0; i < entry_size(); i++) begin
      data[i] = line[8*((addr%64)+i)+:8];
    end
  endfunction

endpackage
