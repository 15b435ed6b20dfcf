// Staging key slot model

module tb_tree_leaves #(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned KEY_W  = 132
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic active,
    input logic stop,
    ibs_keyslot_if.stg keys,
    ibs_pop_if.chk pop
);
  import tb_tree_pkg::*;

  localparam int unsigned RUNS = 1 << LEVELS;
  localparam int unsigned CW_W = KEY_W + ibs_pkg::TAG_W + ibs_secded_pkg::chk_bits(KEY_W + ibs_pkg::TAG_W);
  localparam int unsigned WHEEL = 4096;

  typedef logic [CW_W-1:0] cw_t;

  cw_t slots[RUNS*8];
  bit fresh[RUNS*8];

  // Read pipeline
  cw_t read_data[2][4];
  bit read_valid[2];

  // Announce pipeline: A picks a chunk, B writes its codewords and raises avail
  bit pick_valid;
  int pick_run;
  chunk_t pick_chunk;
  logic [KEY_W-1:0] pick_key[4];
  logic [ibs_pkg::TAG_W-1:0] pick_tag[4];
  cw_t pick_mask[4];
  cw_t pick_cw[4];

  // Chunk scheduling
  int next_chunk[RUNS];
  bit scheduled[RUNS];
  int wheel[WHEEL][$];
  int urgent[$];
  int normal[$];
  bit waiting_normal[RUNS];
  int tiles_seen;
  longint now;

  for (genvar i = 0; i < 4; i++) begin : g_enc
    ibs_secded_enc #(
        .DATA_W(KEY_W + ibs_pkg::TAG_W)
    ) u_enc (
        .data({pick_tag[i], pick_key[i]}),
        .cw  (pick_cw[i])
    );
  end

  function automatic int pick_delay(bit first);
    if (first) return $urandom_range(first_delay_max);
    if (starve_pct > 0 && $urandom_range(99) < starve_pct) return $urandom_range(starve_max);
    return $urandom_range(delay_max);
  endfunction

  // Queue the run's next chunk once its half is free and its tile may start
  function automatic void try_schedule(int run);
    int index = next_chunk[run];
    chunk_t chunk;
    int delay;
    if (scheduled[run] || index >= chunk_num[run]) return;
    if (index >= 2) begin
      chunk_t older = run_chunk(run, index - 2);
      if (popped[run] < int'(older.entry) + int'(older.count)) return;
    end
    chunk = run_chunk(run, index);
    if (chunk.tile >= 2 && tiles_left < int'(chunk.tile) - 1) return;
    delay = pick_delay(index == 0);
    if (delay >= WHEEL) delay = WHEEL - 1;
    scheduled[run] = 1;
    if (delay == 0) make_ready(run);
    else wheel[(now+delay)%WHEEL].push_back(run);
  endfunction

  // First chunks and chunks of runs with nothing staged go ahead, as in the read scheduler
  function automatic void make_ready(int run);
    if (next_chunk[run] == 0 || popped[run] == announced[run]) begin
      urgent.push_back(run);
    end else begin
      normal.push_back(run);
      waiting_normal[run] = 1;
    end
  endfunction

  function automatic int take_ready();
    while (urgent.size() > 0 || normal.size() > 0) begin
      int run;
      if (urgent.size() > 0) begin
        run = urgent.pop_front();
      end else begin
        run = normal.pop_front();
      end
      if (scheduled[run]) return run;
    end
    return -1;
  endfunction

  function automatic void begin_job();
    for (int i = 0; i < WHEEL; i++) wheel[i].delete();
    urgent.delete();
    normal.delete();
    pick_valid = 0;
    tiles_seen = 0;
    for (int r = 0; r < RUNS; r++) begin
      next_chunk[r] = 0;
      scheduled[r] = 0;
      waiting_normal[r] = 0;
    end
    for (int r = 0; r < runs_used; r++) try_schedule(r);
  endfunction

  function automatic void check_pop(int run, int pos);
    entry_t entry;
    chunk_t chunk;
    if (run >= runs_used || popped[run] >= run_len[run]) begin
      error($sformatf("pop of run %0d position %0d, run has no key left", run, pos));
      return;
    end
    entry = run_entry(run, popped[run]);
    // A flipped run table word can misplace the pops still in flight when the job ends on it
    if (int'(entry.pos) != pos && !error_table) begin
      error($sformatf(
            "pop of run %0d position %0d, expected position %0d (entry %0d)",
            run,
            pos,
            entry.pos,
            popped[run]
            ));
    end
    if (popped[run] >= announced[run]) begin
      error($sformatf("pop of run %0d entry %0d before its chunk was announced", run, popped[run]));
    end else if (!fresh[run*8+pos]) begin
      error($sformatf("pop of run %0d position %0d without a read after its write", run, pos));
    end
    popped[run]++;
    last_progress = cycle;
    if (waiting_normal[run] && popped[run] == announced[run]) begin
      urgent.push_back(run);
      waiting_normal[run] = 0;
    end
    try_schedule(run);
  endfunction

  function automatic void check_report(int run, int pos, logic [KEY_W-1:0] key,
                                       logic [ibs_pkg::RUN_LEN_W-1:0] offset);
    entry_t entry;
    if (run >= runs_used || reported[run] >= run_len[run]) begin
      error($sformatf("pop report of run %0d position %0d, run has no key left", run, pos));
      return;
    end
    entry = run_entry(run, reported[run]);
    if (int'(entry.pos) != pos && !error_table) begin
      error($sformatf(
            "pop report of run %0d position %0d, expected position %0d", run, pos, entry.pos));
    end
    // A flipped chunk table word gives a wrong offset with its fault report
    if (32'(offset) != entry.offset && !error_table) begin
      error($sformatf(
            "pop report of run %0d entry %0d offset %0d, expected %0d",
            run,
            reported[run],
            offset,
            entry.offset
            ));
    end
    if (entry.flip_b == NO_FLIP && key != entry.key[KEY_W-1:0] && !error_table) begin
      error($sformatf(
            "pop report of run %0d entry %0d key %h, expected %h",
            run,
            reported[run],
            key,
            entry.key[KEY_W-1:0]
            ));
    end
    reported[run]++;
  endfunction

  function automatic cw_t flip_mask(entry_t entry);
    cw_t mask = '0;
    if (entry.flip_a != NO_FLIP) mask[entry.flip_a] = 1'b1;
    if (entry.flip_b != NO_FLIP) mask[entry.flip_b] = 1'b1;
    return mask;
  endfunction

  // Fill the slots with noise because nothing may depend on RAM contents
  initial begin
    for (int i = 0; i < RUNS * 8; i++) begin
      slots[i] = cw_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
      fresh[i] = 0;
    end
    read_valid = '{0, 0};
    pick_valid = 0;
    now = 0;
    for (int i = 0; i < 4; i++) begin
      pick_key[i] = '0;
      pick_tag[i] = '0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      keys.avail_valid <= 1'b0;
      read_valid[0] = 0;
      read_valid[1] = 0;
      pick_valid = 0;
    end else begin
      now++;

      // Answer reads two cycles later
      read_data[1]  = read_data[0];
      read_valid[1] = read_valid[0];
      read_valid[0] = keys.rd_en;
      if (keys.rd_en) begin
        int even;
        even = 16 * int'(keys.rd_chan);
        read_data[0][0] = slots[even+int'(keys.rd_pos_a0)];
        read_data[0][1] = slots[even+int'(keys.rd_pos_a1)];
        read_data[0][2] = slots[even+8+int'(keys.rd_pos_b0)];
        read_data[0][3] = slots[even+8+int'(keys.rd_pos_b1)];
        fresh[even+int'(keys.rd_pos_a0)] = 1;
        fresh[even+int'(keys.rd_pos_a1)] = 1;
        fresh[even+8+int'(keys.rd_pos_b0)] = 1;
        fresh[even+8+int'(keys.rd_pos_b1)] = 1;
      end
      if (read_valid[1]) begin
        keys.rd_cw_a0 <= read_data[1][0];
        keys.rd_cw_a1 <= read_data[1][1];
        keys.rd_cw_b0 <= read_data[1][2];
        keys.rd_cw_b1 <= read_data[1][3];
      end else begin
        keys.rd_cw_a0 <= cw_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
        keys.rd_cw_a1 <= cw_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
        keys.rd_cw_b0 <= cw_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
        keys.rd_cw_b1 <= cw_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
      end

      // Check pops and pop reports
      if (keys.pop_valid) check_pop(int'(keys.pop_run), int'(keys.pop_pos));
      if (pop.valid) check_report(int'(pop.run), int'(pop.pos), pop.key, pop.offset);

      if (start) begin
        begin_job();
      end

      // Release chunks held back for a tile
      if (tiles_left != tiles_seen) begin
        tiles_seen = tiles_left;
        for (int r = 0; r < runs_used; r++) try_schedule(r);
      end

      // Write the picked chunk and announce it
      keys.avail_valid <= 1'b0;
      if (pick_valid) begin
        for (int i = 0; i < int'(pick_chunk.count); i++) begin
          int slot;
          slot = pick_run * 8 + int'(pick_chunk.first) + i;
          slots[slot] = pick_cw[i] ^ pick_mask[i];
          fresh[slot] = 0;
        end
        announced[pick_run] += int'(pick_chunk.count);
        keys.avail_valid <= 1'b1;
        keys.avail_run   <= pick_run[LEVELS-1:0];
        keys.avail_first <= pick_chunk.first;
        keys.avail_count <= pick_chunk.count;
        keys.avail_last  <= pick_chunk.last;
        keys.avail_eot   <= pick_chunk.eot;
        keys.avail_chunk <= pick_chunk.number;
        pick_valid = 0;
      end

      // Pick the next chunk due
      while (wheel[now%WHEEL].size() > 0) make_ready(wheel[now%WHEEL].pop_front());
      if (active && !stop) pick_run = take_ready();
      else pick_run = -1;
      if (pick_run >= 0) begin
        pick_chunk = run_chunk(pick_run, next_chunk[pick_run]);
        for (int i = 0; i < 4; i++) begin
          if (i < int'(pick_chunk.count)) begin
            entry_t entry;
            entry = run_entry(pick_run, int'(pick_chunk.entry) + i);
            pick_key[i] = entry.key[KEY_W-1:0];
            pick_tag[i] = entry.tag;
            pick_mask[i] = flip_mask(entry);
          end else begin
            pick_key[i]  = '0;
            pick_tag[i]  = '0;
            pick_mask[i] = '0;
          end
        end
        pick_valid = 1;
        scheduled[pick_run] = 0;
        waiting_normal[pick_run] = 0;
        next_chunk[pick_run]++;
        try_schedule(pick_run);
      end
    end
  end

endmodule
