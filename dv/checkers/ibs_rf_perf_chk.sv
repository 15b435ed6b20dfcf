// Run formation rate breakdown

module ibs_rf_perf_chk
  import ibs_pkg::*;
#(
    parameter int unsigned LEVELS = 12
) (
    input logic           clk,
    input logic           rst_n,
    input logic           job_start,
    input opcode_e        opcode,
    input logic    [39:0] num_entries,

    input logic load_valid,
    input logic load_ready,
    input logic fetch_issue,
    input logic fetch_pending,
    input logic tile_open,
    input logic slot_wait,
    input logic launch,
    input logic wr_valid,
    input logic pop_valid,
    input logic root_req,
    input logic root_valid,
    input logic root_fin,
    input logic root_eot,
    input logic ids_full,
    input logic w_beat
);

  localparam int unsigned LEAVES = 2 ** (LEVELS - 1);
  localparam int unsigned TILE = 4 * LEAVES;
  localparam int unsigned MAX_TILES = 256;

  typedef enum int {
    IN_ISSUE,
    IN_HELD,
    IN_TILE_CLOSED,
    IN_NO_SLOT,
    IN_OTHER,
    IN_COUNT
  } in_cause_e;

  typedef enum int {
    ROOT_OUT,
    ROOT_OUTPUT,
    ROOT_UNPLACED,
    ROOT_TREE,
    ROOT_COUNT
  } root_cause_e;

  bit active;
  longint unsigned now;
  longint unsigned started;
  int tiles;
  int loads;
  int placed;
  int root_tile;
  int credit;
  longint unsigned load_first[MAX_TILES];
  longint unsigned load_last[MAX_TILES];
  longint unsigned place_last[MAX_TILES];
  longint unsigned root_first[MAX_TILES];
  longint unsigned root_last[MAX_TILES];
  in_cause_e in_at[$];
  root_cause_e root_at[$];
  bit launch_at[$];
  bit wr_at[$];
  bit pop_at[$];
  bit ids_full_at[$];
  bit w_at[$];

  function automatic int leaves_of(int tile);
    longint left = longint'(num_entries) - longint'(tile) * TILE;
    if (left >= TILE) return LEAVES;
    return int'((left + 3) / 4);
  endfunction

  function automatic int tile_of_leaf(int count);
    int sum = 0;
    for (int t = 0; t < tiles; t++) begin
      sum += leaves_of(t);
      if (count < sum) return t;
    end
    return tiles - 1;
  endfunction

  // Print every tile and the causes over the steady-state tiles
  task automatic report();
    longint unsigned low;
    longint unsigned high;
    longint unsigned span;
    longint unsigned in_count[IN_COUNT];
    longint unsigned root_count[ROOT_COUNT];
    longint unsigned launches;
    longint unsigned writes;
    longint unsigned pops;
    longint unsigned full;
    longint unsigned beats;
    string in_names[IN_COUNT];
    string root_names[ROOT_COUNT];
    in_names = '{
        "load taken",
        "load held by the read scheduler",
        "tile t - 2 not yet out of the root",
        "no free group slot",
        "nothing to load"
    };
    root_names = '{
        "entry out",
        "output back-pressure",
        "tile not fully placed",
        "tile placed, tree not ready"
    };
    for (int t = 0; t < tiles; t++) begin
      $display(
          "rfperf: tile %0d loads %0d to %0d, placed by %0d, root %0d to %0d (%0d cycles, %.3f per cycle)",
          t, load_first[t] - started, load_last[t] - started, place_last[t] - started,
          root_first[t] - started, root_last[t] - started, root_last[t] - root_first[t] + 1,
          real'(leaves_of(t) * 4) / real'(root_last[t] - root_first[t] + 1));
    end
    if (tiles < 6) return;
    low  = root_first[2];
    high = root_last[tiles-3];
    span = high - low + 1;
    foreach (in_count[i]) in_count[i] = 0;
    foreach (root_count[i]) root_count[i] = 0;
    launches = 0;
    writes = 0;
    pops = 0;
    full = 0;
    beats = 0;
    for (longint unsigned c = low; c <= high; c++) begin
      longint unsigned i = c - started;
      in_count[in_at[i]]++;
      root_count[root_at[i]]++;
      launches += longint'(launch_at[i]);
      writes += longint'(wr_at[i]);
      pops += longint'(pop_at[i]);
      full += longint'(ids_full_at[i]);
      beats += longint'(w_at[i]);
    end
    $display("rfperf: window from the first entry of tile 2 to the last of tile %0d, %0d cycles",
             tiles - 3, span);
    $display("MEASURE rf_window_rate %.4f entries/cycle", real'((tiles - 4) * TILE) / real'(span));
    $display("rfperf: former input:");
    for (int i = 0; i < IN_COUNT; i++) begin
      $display("rfperf:   %-40s %8d cycles %7.3f%%", in_names[i], in_count[i],
               100.0 * real'(in_count[i]) / real'(span));
    end
    $display("rfperf: tree root:");
    for (int i = 0; i < ROOT_COUNT; i++) begin
      $display("rfperf:   %-40s %8d cycles %7.3f%%", root_names[i], root_count[i],
               100.0 * real'(root_count[i]) / real'(span));
    end
    $display("rfperf: groups into the network %0d, leaf writes %0d, leaf pops %0d, W beats %0d",
             launches, writes, pops, beats);
    $display("rfperf: cycles with every ARID taken %0d (%.3f%%)", full,
             100.0 * real'(full) / real'(span));
  endtask

  // Follow loads, placements and the root one cycle at a time
  always @(posedge clk) begin
    now++;
    if (!rst_n) begin
      active = 0;
    end else begin
      in_cause_e in_cause;
      root_cause_e root_cause;
      int tile;

      if (job_start && opcode == OP_RUNFORM) begin
        active  = 1;
        started = now;
        tiles   = int'((num_entries + TILE - 1) / TILE);
        if (tiles > MAX_TILES) tiles = MAX_TILES;
        loads = 0;
        placed = 0;
        root_tile = 0;
        credit = 0;
        in_at.delete();
        root_at.delete();
        launch_at.delete();
        wr_at.delete();
        pop_at.delete();
        ids_full_at.delete();
        w_at.delete();
        foreach (load_first[t]) begin
          load_first[t] = 0;
          load_last[t]  = 0;
          place_last[t] = 0;
          root_first[t] = 0;
          root_last[t]  = 0;
        end
      end

      if (active) begin
        // Loads and placements in input order
        if (load_valid && load_ready) begin
          tile = tile_of_leaf(loads);
          if (load_first[tile] == 0) load_first[tile] = now;
          load_last[tile] = now;
          loads++;
        end
        if (wr_valid) begin
          place_last[tile_of_leaf(placed)] = now;
          placed++;
        end

        // Former input
        if (load_valid && load_ready) in_cause = IN_ISSUE;
        else if (load_valid) in_cause = IN_HELD;
        else if (!fetch_pending) in_cause = IN_OTHER;
        else if (!tile_open) in_cause = IN_TILE_CLOSED;
        else if (slot_wait) in_cause = IN_NO_SLOT;
        else in_cause = IN_OTHER;

        // Root
        credit += int'(root_req) - int'(root_valid);
        if (root_valid) root_cause = ROOT_OUT;
        else if (credit <= 0) root_cause = ROOT_OUTPUT;
        else if (root_tile < tiles && placed < tile_of_leaf_end(root_tile))
          root_cause = ROOT_UNPLACED;
        else root_cause = ROOT_TREE;

        in_at.push_back(in_cause);
        root_at.push_back(root_cause);
        launch_at.push_back(launch);
        wr_at.push_back(wr_valid);
        pop_at.push_back(pop_valid);
        ids_full_at.push_back(ids_full);
        w_at.push_back(w_beat);

        if (root_valid && !root_fin && root_tile < tiles) begin
          if (root_first[root_tile] == 0) root_first[root_tile] = now;
          root_last[root_tile] = now;
          if (root_eot) root_tile++;
        end
        if (root_valid && root_fin) begin
          report();
          active = 0;
        end
      end
    end
  end

  function automatic int tile_of_leaf_end(int tile);
    int sum = 0;
    for (int t = 0; t <= tile; t++) sum += leaves_of(t);
    return sum;
  endfunction

endmodule

bind ibs_top ibs_rf_perf_chk #(
    .LEVELS(LEVELS)
) u_rf_perf_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .job_start    (job_link.start),
    .opcode       (job_link.cfg.opcode),
    .num_entries  (job_link.cfg.num_entries),
    .load_valid   (rf_load_link.valid),
    .load_ready   (rf_load_link.ready),
    .fetch_issue  (u_run_former.u_fetch.issue),
    .fetch_pending(u_run_former.u_fetch.active && u_run_former.u_fetch.left != '0),
    .tile_open    (u_run_former.u_fetch.tile_open),
    .slot_wait    (u_run_former.u_fetch.group_start && !u_run_former.slot_free),
    .launch       (u_run_former.launch),
    .wr_valid     (rf_link.wr_valid),
    .pop_valid    (key_link.pop_valid),
    .root_req     (root_link.req),
    .root_valid   (root_link.valid),
    .root_fin     (root_link.fin),
    .root_eot     (root_link.eot),
    .ids_full     (u_read_sched.u_ids.id_busy == '1),
    .w_beat       (m_axi_wr_wvalid && m_axi_wr_wready)
);
