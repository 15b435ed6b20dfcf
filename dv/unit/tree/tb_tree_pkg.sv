// Merge tree testbench state

package tb_tree_pkg;

  localparam int unsigned MAX_KEY_W = 132;
  localparam int unsigned MAX_RUNS = 4096;
  localparam int unsigned MAX_ERRORS_SHOWN = 20;
  localparam logic [7:0] NO_FLIP = 8'hFF;

  typedef logic [MAX_KEY_W-1:0] key_t;

  typedef enum int {
    KEYS_FULL,
    KEYS_UINT64,
    KEYS_NARROW,
    KEYS_EQUAL
  } key_mode_e;

  // One key as the bench sees it, also used for the expected root stream
  typedef struct packed {
    logic [15:0] tile;
    key_t key;
    logic [15:0] run;
    logic [31:0] index;
    logic [31:0] offset;
    logic [ibs_pkg::TAG_W-1:0] tag;
    logic [2:0] pos;
    logic eot;
    logic [7:0] flip_a;
    logic [7:0] flip_b;
  } entry_t;

  // One avail event, entry counted within its run
  typedef struct packed {
    logic [31:0] entry;
    logic [2:0] first;
    logic [2:0] count;
    logic last;
    logic eot;
    logic [15:0] tile;
    logic [27:0] number;
  } chunk_t;

  // Job image
  int key_w = 132;
  bit local_mode;
  int runs_used;
  int tile_total;
  int run_base[MAX_RUNS];
  int run_len[MAX_RUNS];
  int chunk_base[MAX_RUNS];
  int chunk_num[MAX_RUNS];
  int number_base[MAX_RUNS];
  int error_offset;
  bit error_table;
  entry_t entries[$];
  chunk_t chunks[$];
  entry_t expected[$];

  // Leaf behaviour
  int delay_max;
  int starve_pct;
  int starve_max;
  int first_delay_max;

  // Root behaviour
  int req_pct;
  int credit_cap;
  int pause_permille;
  int pause_max;

  // Progress shared by the bench modules
  longint cycle;
  int popped[MAX_RUNS];
  int reported[MAX_RUNS];
  int announced[MAX_RUNS];
  int consumed[MAX_RUNS];
  int out_count;
  bit fin_seen;
  longint fin_cycle;
  int tiles_left;
  bit check_outputs;
  longint last_progress;
  longint out_cycle[$];
  int hold_at_out[$];
  int hold_count;
  int defer_count;
  int corr_count;
  int uncorr_count;
  int errors;

  function automatic void error(string what);
    errors++;
    if (errors <= MAX_ERRORS_SHOWN) $display("ERROR cycle %0d: %s", cycle, what);
    if (errors == MAX_ERRORS_SHOWN + 1) $display("ERROR further errors counted only");
  endfunction

  function automatic key_t fit_key(key_t key);
    return key >> (MAX_KEY_W - key_w);
  endfunction

  function automatic key_t random_key(key_mode_e mode);
    key_t key;
    case (mode)
      KEYS_FULL: key = key_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
      KEYS_UINT64: key = {1'b1, $urandom, $urandom, 67'd0};
      KEYS_NARROW: key = {1'b1, 3'($urandom_range(7)), 128'd0};
      default: key = {1'b1, 131'd0};
    endcase
    return fit_key(key);
  endfunction

  // Sort a short key list in place
  function automatic void sort_keys(ref key_t keys[$]);
    for (int i = 1; i < keys.size(); i++) begin
      key_t key = keys[i];
      int   j = i - 1;
      while (j >= 0 && keys[j] > key) begin
        keys[j+1] = keys[j];
        j--;
      end
      keys[j+1] = key;
    end
  endfunction

  function automatic void clear_job();
    entries.delete();
    chunks.delete();
    expected.delete();
    local_mode = 0;
    tile_total = 1;
    runs_used  = 0;
    for (int r = 0; r < MAX_RUNS; r++) begin
      run_base[r] = 0;
      run_len[r] = 0;
      chunk_base[r] = 0;
      chunk_num[r] = 0;
      number_base[r] = 0;
    end
  endfunction

  function automatic void begin_run(int run);
    run_base[run] = entries.size();
    run_len[run] = 0;
    chunk_base[run] = chunks.size();
    chunk_num[run] = 0;
    // Spread chunk numbers over the field without using the random stream
    number_base[run] = (run * 7919 + 13) % 1_000_003;
  endfunction

  // Append one chunk to a run, keys sorted, slot0 is the first valid slot
  function automatic void add_chunk(int run, key_t keys[$], int slot0, bit last, bit eot, int tile);
    chunk_t chunk;
    int half = chunk_num[run] % 2;
    chunk.entry = 32'(run_len[run]);
    chunk.first = 3'(4 * half + slot0);
    chunk.count = 3'(keys.size());
    chunk.last = last;
    chunk.eot = eot;
    chunk.tile = 16'(tile);
    chunk.number = 28'(number_base[run] + chunk_num[run]);
    chunks.push_back(chunk);
    chunk_num[run]++;
    foreach (keys[i]) begin
      entry_t entry;
      entry.tile = 16'(tile);
      entry.key = keys[i];
      entry.run = 16'(run);
      entry.index = 32'(run_len[run]);
      entry.pos = 3'(4 * half + slot0 + i);
      entry.tag = ibs_pkg::TAG_W'($urandom);
      entry.offset = 32'(4 * (number_base[run] + chunk_num[run] - 1) + slot0 + i);
      entry.eot = 0;
      entry.flip_a = NO_FLIP;
      entry.flip_b = NO_FLIP;
      entries.push_back(entry);
      run_len[run]++;
    end
  endfunction

  // Append a whole merge run split into chunks of four
  function automatic void add_run(int run, key_t keys[$], int slot0);
    int next = 0;
    int slot = slot0;
    begin_run(run);
    if (keys.size() == 0) begin
      add_chunk(run, keys, 0, 1, 0, 0);
      return;
    end
    while (next < keys.size()) begin
      key_t part[$];
      int count = 4 - slot;
      if (count > keys.size() - next) count = keys.size() - next;
      for (int i = 0; i < count; i++) part.push_back(keys[next+i]);
      next += count;
      add_chunk(run, part, slot, next == keys.size(), 0, 0);
      slot = 0;
    end
  endfunction

  function automatic chunk_t run_chunk(int run, int index);
    return chunks[chunk_base[run]+index];
  endfunction

  function automatic entry_t run_entry(int run, int index);
    return entries[run_base[run]+index];
  endfunction

  function automatic int total_flips(bit double);
    int count = 0;
    foreach (entries[i]) begin
      if (entries[i].flip_a != NO_FLIP && (entries[i].flip_b != NO_FLIP) == double) count++;
    end
    return count;
  endfunction

  function automatic void clear_progress();
    for (int r = 0; r < MAX_RUNS; r++) begin
      popped[r] = 0;
      reported[r] = 0;
      announced[r] = 0;
      consumed[r] = 0;
    end
    out_count = 0;
    fin_seen = 0;
    fin_cycle = 0;
    tiles_left = 0;
    check_outputs = 1;
    last_progress = cycle;
    out_cycle.delete();
    hold_at_out.delete();
    hold_count   = 0;
    defer_count  = 0;
    corr_count   = 0;
    uncorr_count = 0;
  endfunction

endpackage
