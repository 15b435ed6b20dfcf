// Merge rate breakdown

module ibs_perf_chk
  import ibs_pkg::*;
#(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned ID_COUNT = RD_IDS,
    parameter int unsigned TAGS = 2 * RD_IDS
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 job_start,
    input logic [         12:0] num_runs,
    input logic [ AXI_ID_W-1:0] arid,
    input logic                 arvalid,
    input logic                 arready,
    input logic [          7:0] arlen,
    input logic [ AXI_ID_W-1:0] rid,
    input logic                 rvalid,
    input logic                 rready,
    input logic                 rlast,
    input logic                 load_valid,
    input logic                 load_ready,
    input logic [   LEVELS-1:0] load_run,
    input logic                 rf_load_valid,
    input logic                 rf_load_ready,
    input logic                 chunk_valid,
    input logic [   LEVELS-1:0] chunk_run,
    input logic                 chunk_last,
    input logic                 raise_take,
    input logic [   LEVELS-1:0] raise_run,
    input logic                 avail_valid,
    input logic [   LEVELS-1:0] avail_run,
    input logic [          2:0] avail_count,
    input logic                 avail_last,
    input logic                 pop_valid,
    input logic [   LEVELS-1:0] pop_run,
    input logic                 root_req,
    input logic                 root_valid,
    input logic                 root_fin,
    input logic                 pred_hold,
    input logic                 beat_valid,
    input logic                 beat_ready,
    input logic [ ID_COUNT-1:0] id_busy,
    input logic                 request_waiting,
    input logic                 chunk_ar,
    input logic [          7:0] chunk_ar_tag,
    input logic [MAX_RUN_W-1:0] tag_run        [TAGS]
);

  localparam int unsigned RUNS = 2 ** LEVELS;
  localparam int unsigned REPORT_MIN = 50_000;

  typedef enum byte {
    CAUSE_BUSY,
    CAUSE_OUTPUT,
    CAUSE_PREDICTOR,
    CAUSE_NO_ARID,
    CAUSE_STAGING,
    CAUSE_IN_FLIGHT,
    CAUSE_NO_REQUEST,
    CAUSE_QUEUED,
    CAUSE_OTHER,
    CAUSE_COUNT
  } cause_e;

  typedef struct {
    longint unsigned at;
    int unsigned loop;
    int unsigned gap;
    int unsigned bus;
  } ar_sample_t;

  typedef struct {
    longint unsigned at;
    bit reload;
    bit open;
    int unsigned since_last;
  } load_sample_t;

  typedef struct {
    longint unsigned at;
    int unsigned delay;
  } wait_sample_t;

  // Per-run leaf and request state
  int visible[RUNS];
  int requested[RUNS];
  int reading[RUNS];
  bit last_seen[RUNS];
  int leaves_reading;
  int leaves_queued;
  int leaves_unrequested;
  longint unsigned requested_at[RUNS][$];
  longint unsigned request_wait_sum;
  longint unsigned request_wait_max;
  longint unsigned request_waits;
  bit lost_next;
  longint unsigned late_refills;
  longint unsigned early_refills;
  longint unsigned lead_sum;
  longint unsigned empties;

  // Loads of every run between their handshake and their last chunk event
  int loads_open[RUNS];
  bit chunk_done[RUNS];
  longint unsigned last_chunk_at[RUNS];
  load_sample_t load_samples[$];
  wait_sample_t wait_samples[$];
  bit load_stall_at[$];
  bit reload_held_at[$];
  bit rf_stall_at[$];
  bit ids_idle_at[$];

  // Per-ID bus state
  longint unsigned ar_at[ID_COUNT];
  longint unsigned rlast_at[ID_COUNT];
  bit seen_ar[ID_COUNT];
  bit seen_rlast[ID_COUNT];
  bit open_id[ID_COUNT];
  int unsigned beats_done[ID_COUNT];
  longint unsigned latency_min;

  longint unsigned now = 0;
  int credit;
  bit active;
  longint unsigned root_cycles[$];
  cause_e cause_at[$];
  shortint in_use_at[$];
  bit pool_empty_at[$];
  bit ar_lost_at[$];
  bit r_wait_at[$];
  ar_sample_t samples[$];

  logic load_take;

  assign load_take = load_valid && load_ready;

  function automatic int leaf_class(int unsigned r);
    if (r >= 32'(num_runs) || visible[r] > 0 || last_seen[r]) return 0;
    if (reading[r] > 0) return 1;
    if (requested[r] > 0) return 2;
    return 3;
  endfunction

  function automatic void count_leaf(int unsigned r, int sign);
    case (leaf_class(
        r
    ))
      1: leaves_reading += sign;
      2: leaves_queued += sign;
      3: leaves_unrequested += sign;
      default: ;
    endcase
  endfunction

  // Count a chunk request of staging, raised into the forecast tree or sent urgent at once
  function automatic void take_refill(int unsigned r);
    if (last_seen[r]) return;
    if (visible[r] == 0) late_refills++;
    else early_refills++;
    requested_at[r].push_back(now);
    count_leaf(r, -1);
    requested[r]++;
    count_leaf(r, 1);
  endfunction

  // Start every job from empty leaves with nothing requested
  task automatic clear_job();
    for (int r = 0; r < RUNS; r++) begin
      visible[r] = 0;
      requested[r] = 0;
      reading[r] = 0;
      last_seen[r] = 0;
      loads_open[r] = 0;
      chunk_done[r] = 0;
    end
    leaves_reading = 0;
    leaves_queued = 0;
    leaves_unrequested = 32'(num_runs);
    foreach (requested_at[r]) requested_at[r].delete();
    request_wait_sum = 0;
    request_wait_max = 0;
    request_waits = 0;
    late_refills = 0;
    early_refills = 0;
    lead_sum = 0;
    empties = 0;
    credit = 0;
    active = 1;
    root_cycles.delete();
    cause_at.delete();
    in_use_at.delete();
    pool_empty_at.delete();
    ar_lost_at.delete();
    r_wait_at.delete();
    samples.delete();
    load_samples.delete();
    wait_samples.delete();
    load_stall_at.delete();
    reload_held_at.delete();
    rf_stall_at.delete();
    ids_idle_at.delete();
  endtask

  // Print the breakdown over the middle 80% of the root entries
  task automatic report();
    longint unsigned low;
    longint unsigned high;
    longint unsigned first;
    longint unsigned span;
    longint unsigned causes[CAUSE_COUNT];
    longint unsigned in_use_sum;
    longint unsigned pool_empty;
    longint unsigned ar_lost;
    longint unsigned r_wait;
    longint unsigned loops;
    longint unsigned loop_sum;
    longint unsigned loop_max;
    longint unsigned gap_sum;
    longint unsigned bus_sum;
    longint unsigned load_stall;
    longint unsigned reload_held;
    longint unsigned rf_stall;
    longint unsigned ids_idle;
    longint unsigned loads;
    longint unsigned reloads;
    longint unsigned reloads_open;
    longint unsigned reload_gap_sum;
    longint unsigned reload_gap_min;
    longint unsigned waits;
    longint unsigned wait_sum;
    longint unsigned wait_max;
    string names[CAUSE_COUNT];
    names = '{
        "entry out",
        "write or output back-pressure",
        "predictor hold",
        "no free ARID",
        "payload read conflict (beat held by staging)",
        "leaf empty, refill in flight",
        "leaf empty, refill not requested",
        "leaf empty, request queued with an ARID free",
        "other (tree pipeline)"
    };
    if (root_cycles.size() < REPORT_MIN) return;
    first = root_cycles[0];
    low   = root_cycles[root_cycles.size()/10];
    high  = root_cycles[root_cycles.size()-1-root_cycles.size()/10];
    span  = high - low;
    foreach (causes[i]) causes[i] = 0;
    in_use_sum = 0;
    pool_empty = 0;
    ar_lost = 0;
    r_wait = 0;
    load_stall = 0;
    reload_held = 0;
    rf_stall = 0;
    ids_idle = 0;
    for (longint unsigned c = low; c < high; c++) begin
      causes[cause_at[c-first]]++;
      load_stall += longint'(load_stall_at[c-first]);
      reload_held += longint'(reload_held_at[c-first]);
      rf_stall += longint'(rf_stall_at[c-first]);
      ids_idle += longint'(ids_idle_at[c-first]);
      in_use_sum += longint'(in_use_at[c-first]);
      pool_empty += longint'(pool_empty_at[c-first]);
      ar_lost += longint'(ar_lost_at[c-first]);
      r_wait += longint'(r_wait_at[c-first]);
    end
    loops = 0;
    loop_sum = 0;
    loop_max = 0;
    gap_sum = 0;
    bus_sum = 0;
    foreach (samples[i]) begin
      if (samples[i].at >= low && samples[i].at < high) begin
        loops++;
        loop_sum += longint'(samples[i].loop);
        gap_sum += longint'(samples[i].gap);
        bus_sum += longint'(samples[i].bus);
        if (longint'(samples[i].loop) > loop_max) loop_max = longint'(samples[i].loop);
      end
    end
    loads = 0;
    reloads = 0;
    reloads_open = 0;
    reload_gap_sum = 0;
    reload_gap_min = '1;
    foreach (load_samples[i]) begin
      if (load_samples[i].at >= low && load_samples[i].at < high) begin
        loads++;
        if (load_samples[i].reload) begin
          reloads++;
          reload_gap_sum += longint'(load_samples[i].since_last);
          if (longint'(load_samples[i].since_last) < reload_gap_min) begin
            reload_gap_min = longint'(load_samples[i].since_last);
          end
        end
        if (load_samples[i].open) reloads_open++;
      end
    end
    waits = 0;
    wait_sum = 0;
    wait_max = 0;
    foreach (wait_samples[i]) begin
      if (wait_samples[i].at >= low && wait_samples[i].at < high) begin
        waits++;
        wait_sum += longint'(wait_samples[i].delay);
        if (longint'(wait_samples[i].delay) > wait_max) wait_max = longint'(wait_samples[i].delay);
      end
    end
    $display(
        "perf: steady-state window cycles %0d to %0d (%0d cycles, middle 80%% of %0d root entries)",
        low, high, span, root_cycles.size());
    if (loops > 0) begin
      $display(
          "MEASURE perf_arid_loop %0.1f cycles mean, %0d max (AR to next AR of one ID, %0d loops)",
          real'(loop_sum) / real'(loops), loop_max, loops);
      $display(
          "perf: ARID loop parts: AR to RLAST %0.1f, RLAST to next AR %0.1f, first-beat latency %0d",
          real'(bus_sum) / real'(loops), real'(gap_sum) / real'(loops), latency_min);
    end
    $display("MEASURE perf_ids_in_use %0.1f mean (ARIDs between AR and RLAST)",
             real'(in_use_sum) / real'(span));
    $display("perf: cycles with every ARID taken: %0d (%0.1f%%)", pool_empty,
             100.0 * real'(pool_empty) / real'(span));
    $display("perf: cycles with an ARID free and no chunk burst waiting for one: %0d (%0.1f%%)",
             ids_idle, 100.0 * real'(ids_idle) / real'(span));
    if (waits > 0) begin
      $display(
          "MEASURE perf_request_to_ar %0.1f cycles mean, %0d max (load or refill taken to AR, %0d chunks)",
          real'(wait_sum) / real'(waits), wait_max, waits);
    end
    $display("MEASURE perf_load_stall %0.2f%% (load offered and not taken by the read scheduler)",
             100.0 * real'(load_stall) / real'(span));
    $display("perf: load stall cycles with the run's previous load still open: %0d", reload_held);
    $display("perf: run-formation loads offered and not taken by the job engine: %0d cycles",
             rf_stall);
    $display(
        "perf: loads taken %0d, reloads %0d, taken before the previous load's last chunk event %0d",
        loads, reloads, reloads_open);
    if (reloads > reloads_open) begin
      $display(
          "perf: previous load's last chunk event to the reload handshake %0.1f cycles mean, %0d min",
          real'(reload_gap_sum) / real'(reloads - reloads_open), reload_gap_min);
    end
    $display(
        "perf: cycles with AR idle after a cycle in which an ARID was free and a request waited: %0d",
        ar_lost);
    $display(
        "perf: refills requested with the leaf already empty: %0d, with keys left: %0d (whole job)",
        late_refills, early_refills);
    if (late_refills + early_refills > 0) begin
      $display("MEASURE perf_late_refill_share %0.4f (refills requested with the leaf already empty, whole job)",
               real'(late_refills) / real'(late_refills + early_refills));
    end
    if (empties > 0) begin
      $display(
          "perf: a leaf emptied with its refill requested %0.1f cycles earlier, on average (%0d times)",
          real'(lead_sum) / real'(empties), empties);
    end
    if (request_waits > 0) begin
      $display("perf: request to AR handshake %0.1f cycles mean, %0d max (whole job, %0d chunks)",
               real'(request_wait_sum) / real'(request_waits), request_wait_max, request_waits);
    end
    $display("perf: cycles with a due beat waiting for the R channel: %0d", r_wait);
    $display("perf: root output by cause over the window:");
    for (int i = 0; i < CAUSE_COUNT; i++) begin
      $display("perf:   %-46s %8d cycles  %6.3f%%", names[i], causes[i],
               100.0 * real'(causes[i]) / real'(span));
    end
  endtask

  // Follow leaves, requests, bursts and the root, one cycle at a time
  always @(posedge clk) begin
    now++;
    if (!rst_n) begin
      active = 0;
      latency_min = 0;
      foreach (open_id[i]) begin
        open_id[i] = 0;
        seen_ar[i] = 0;
        seen_rlast[i] = 0;
      end
    end else begin
      int unsigned in_use;
      int unsigned beats_due;
      cause_e cause;

      if (job_start) clear_job();

      // Requests taken by the read scheduler
      if (load_take) begin
        load_sample_t l;
        l.at = now;
        l.reload = chunk_done[load_run] || loads_open[load_run] > 0;
        l.open = loads_open[load_run] > 0;
        l.since_last = chunk_done[load_run] && !l.open ? 32'(now - last_chunk_at[load_run]) : 0;
        load_samples.push_back(l);
        loads_open[load_run]++;
        requested_at[load_run].push_back(now);
        count_leaf(32'(load_run), -1);
        requested[load_run]++;
        count_leaf(32'(load_run), 1);
      end
      if (raise_take) take_refill(32'(raise_run));

      // First attempts of chunk bursts on the bus
      if (chunk_ar) begin
        int unsigned r;
        r = 32'(tag_run[chunk_ar_tag]);
        if (r < RUNS && requested_at[r].size() > 0) begin
          longint unsigned delay;
          delay = now - requested_at[r].pop_front();
          if (active) wait_samples.push_back('{now, 32'(delay)});
          request_wait_sum += delay;
          request_waits++;
          if (delay > request_wait_max) request_wait_max = delay;
        end
        if (r < RUNS && !last_seen[r]) begin
          count_leaf(r, -1);
          reading[r]++;
          count_leaf(r, 1);
        end
      end

      // Last chunk events close a load
      if (chunk_valid && chunk_last) begin
        if (loads_open[chunk_run] > 0) loads_open[chunk_run]--;
        chunk_done[chunk_run] = 1;
        last_chunk_at[chunk_run] = now;
      end

      // Keys made visible and popped
      if (avail_valid) begin
        count_leaf(32'(avail_run), -1);
        visible[avail_run] += int'(avail_count);
        if (requested[avail_run] > 0) requested[avail_run]--;
        if (reading[avail_run] > 0) reading[avail_run]--;
        if (avail_last) last_seen[avail_run] = 1;
        count_leaf(32'(avail_run), 1);
      end
      if (pop_valid) begin
        count_leaf(32'(pop_run), -1);
        visible[pop_run]--;
        if (visible[pop_run] == 0 && !last_seen[pop_run] && requested_at[pop_run].size() > 0) begin
          empties++;
          lead_sum += now - requested_at[pop_run][0];
        end
        count_leaf(32'(pop_run), 1);
      end

      // Bus side of every ARID
      if (arvalid && arready) begin
        if (seen_ar[arid] && seen_rlast[arid]) begin
          ar_sample_t s;
          s.at   = now;
          s.loop = 32'(now - ar_at[arid]);
          s.gap  = 32'(now - rlast_at[arid]);
          s.bus  = 32'(rlast_at[arid] - ar_at[arid]);
          if (active) samples.push_back(s);
        end
        ar_at[arid] = now;
        seen_ar[arid] = 1;
        seen_rlast[arid] = 0;
        open_id[arid] = 1;
        beats_done[arid] = 0;
      end
      in_use = 0;
      beats_due = 0;
      for (int i = 0; i < ID_COUNT; i++) begin
        if (open_id[i]) begin
          in_use++;
          if (latency_min != 0 && now >= ar_at[i] + latency_min + longint'(beats_done[i]) &&
              !(rvalid && rready && 32'(rid) == i)) begin
            beats_due++;
          end
        end
      end
      if (rvalid && rready && open_id[rid]) begin
        if (beats_done[rid] == 0 && (latency_min == 0 || now - ar_at[rid] < latency_min)) begin
          latency_min = now - ar_at[rid];
        end
        beats_done[rid]++;
        if (rlast) begin
          open_id[rid] = 0;
          seen_rlast[rid] = 1;
          rlast_at[rid] = now;
        end
      end

      // Grants from the output assembler
      credit += int'(root_req) - int'(root_valid);

      // Name the reason for every cycle without a root entry
      if (root_valid) begin
        cause = CAUSE_BUSY;
      end else if (credit <= 0) begin
        cause = CAUSE_OUTPUT;
      end else if (pred_hold) begin
        cause = CAUSE_PREDICTOR;
      end else if (leaves_queued > 0 && id_busy == '1) begin
        cause = CAUSE_NO_ARID;
      end else if (beat_valid && !beat_ready) begin
        cause = CAUSE_STAGING;
      end else if (leaves_reading > 0) begin
        cause = CAUSE_IN_FLIGHT;
      end else if (leaves_unrequested > 0) begin
        cause = CAUSE_NO_REQUEST;
      end else if (leaves_queued > 0) begin
        cause = CAUSE_QUEUED;
      end else begin
        cause = CAUSE_OTHER;
      end

      if (active && (root_cycles.size() > 0 || (root_valid && !root_fin))) begin
        cause_at.push_back(cause);
        in_use_at.push_back(shortint'(in_use));
        pool_empty_at.push_back(id_busy == '1);
        ar_lost_at.push_back(!arvalid && lost_next);
        r_wait_at.push_back(beats_due > 0);
        load_stall_at.push_back(load_valid && !load_ready);
        reload_held_at.push_back(load_valid && !load_ready && loads_open[load_run] > 0);
        rf_stall_at.push_back(rf_load_valid && !rf_load_ready);
        ids_idle_at.push_back(id_busy != '1 && !request_waiting);
      end
      if (active && root_valid && !root_fin) root_cycles.push_back(now);
      lost_next = id_busy != '1 && request_waiting;

      if (active && root_valid && root_fin) begin
        report();
        active = 0;
      end
    end
  end

endmodule

bind ibs_top ibs_perf_chk #(
    .LEVELS(LEVELS)
) u_perf_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .job_start      (job_link.start),
    .num_runs       (job_link.cfg.num_runs),
    .arid           (m_axi_rd_arid),
    .arvalid        (m_axi_rd_arvalid),
    .arready        (m_axi_rd_arready),
    .arlen          (m_axi_rd_arlen),
    .rid            (m_axi_rd_rid),
    .rvalid         (m_axi_rd_rvalid),
    .rready         (m_axi_rd_rready),
    .rlast          (m_axi_rd_rlast),
    .load_valid     (load_link.valid),
    .load_ready     (load_link.ready),
    .load_run       (load_link.run),
    .rf_load_valid  (rf_load_link.valid),
    .rf_load_ready  (rf_load_link.ready),
    .chunk_valid    (chunk_link.valid),
    .chunk_run      (chunk_link.run),
    .chunk_last     (chunk_link.last),
    .raise_take     (u_staging.fcst_raise_valid),
    .raise_run      (u_staging.fcst_raise_run),
    .avail_valid    (key_link.avail_valid),
    .avail_run      (key_link.avail_run),
    .avail_count    (key_link.avail_count),
    .avail_last     (key_link.avail_last),
    .pop_valid      (key_link.pop_valid),
    .pop_run        (key_link.pop_run),
    .root_req       (root_link.req),
    .root_valid     (root_link.valid),
    .root_fin       (root_link.fin),
    .pred_hold      (tree_evt.pred_hold),
    .beat_valid     (beat_link.valid),
    .beat_ready     (beat_link.ready),
    .id_busy        (u_read_sched.u_ids.id_busy),
    .request_waiting(!u_read_sched.arq_empty || u_read_sched.retry_hold),
    .chunk_ar       (u_read_sched.ar_fire && !u_read_sched.ar_ctrl_q && !u_read_sched.ar_retry_q),
    .chunk_ar_tag   (u_read_sched.ar_tag_q),
    .tag_run        (u_read_sched.u_tags.u_fields.tag_run)
);
