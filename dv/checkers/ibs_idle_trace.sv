// Merge event trace

module ibs_idle_trace
  import ibs_pkg::*;
#(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned KEY_W = 132,
    parameter int unsigned ID_COUNT = RD_IDS,
    parameter int unsigned TAGS = 2 * RD_IDS
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    job_start,
    input logic                    load_valid,
    input logic                    load_ready,
    input logic [      LEVELS-1:0] load_run,
    input logic                    pick_valid,
    input logic [      LEVELS-1:0] pick_run,
    input logic                    drop_valid,
    input logic [      LEVELS-1:0] drop_run,
    input logic                    avail_valid,
    input logic [      LEVELS-1:0] avail_run,
    input logic [             2:0] avail_count,
    input logic                    avail_last,
    input logic                    pop_valid,
    input logic [      LEVELS-1:0] pop_run,
    input logic                    root_req,
    input logic                    root_valid,
    input logic                    root_fin,
    input logic [       KEY_W-1:0] root_key,
    input logic [      LEVELS-1:0] root_run,
    input logic                    pred_hold,
    input logic                    beat_valid,
    input logic                    beat_ready,
    input logic                    pool_at_limit,
    input logic [            31:0] admit_count,
    input logic [    ID_COUNT-1:0] id_busy,
    input logic [    AXI_ID_W-1:0] arid,
    input logic                    chunk_ar,
    input logic [             7:0] chunk_ar_tag,
    input logic [   MAX_RUN_W-1:0] tag_run         [TAGS],
    input logic [    AXI_ID_W-1:0] rid,
    input logic                    rvalid,
    input logic                    rready,
    input logic                    rlast,
    input logic                    free_valid,
    input logic [      LEVELS-1:0] free_run,
    input logic                    free_half,
    input logic                    free_take,
    input logic [      LEVELS-1:0] free_take_run,
    input logic                    raise_push,
    input logic [      LEVELS-1:0] raise_push_run,
    input logic                    raise_push_half,
    input logic                    fcst_raise,
    input logic                    fcst_move,
    input logic                    fcst_dry,
    input logic [      LEVELS-1:0] fcst_run,
    input logic                    group_root_write,
    input logic [      LEVELS-1:0] group_root_run,
    input logic [KEY_W+LEVELS+1:0] group_root_word,
    input logic                    min_valid,
    input logic [      LEVELS-1:0] min_run,
    input logic                    pick_credit,
    input logic                    pick_room,
    input logic                    pick_issue,
    input logic                    pick_issue_fifo,
    input logic [      LEVELS-1:0] pick_issue_run,
    input logic                    pick_dry,
    input logic                    issue_go,
    input logic                    issue_urgent,
    input logic [      LEVELS-1:0] issue_run,
    input logic                    burst_valid,
    input logic [      LEVELS-1:0] burst_run,
    input logic                    stage_beat_valid,
    input logic                    stage_beat_ready,
    input logic [      LEVELS-1:0] stage_beat_run,
    input logic                    stage_beat_half,
    input logic [             1:0] stage_beat_index,
    input logic                    chunk_valid,
    input logic [      LEVELS-1:0] chunk_run,
    input logic                    chunk_half,
    input logic [            15:0] chunk_number,
    input logic                    key_write,
    input logic [      LEVELS-1:0] key_write_run,
    input logic                    key_write_half
);

  logic [LEVELS:1] slot_lost;
  logic [LEVELS:1] slot_retry;

  // Compare slots of every cell that pop nothing, and served retries
  for (genvar k = 1; k <= LEVELS; k++) begin : g_cell
    assign slot_lost[k] = u_tree.g_level[k].u_cell.c2.valid && !u_tree.g_level[k].u_cell.pop_valid;
    assign slot_retry[k] = u_tree.g_level[k].u_cell.c2.valid && u_tree.g_level[k].u_cell.c2.retry
        && u_tree.g_level[k].u_cell.pop_valid;
  end

  int fd;
  bit enabled;
  bit active;
  bit beat_open[ID_COUNT];
  int credit;
  longint unsigned now;
  string path;
  bit min_seen;
  logic [LEVELS-1:0] min_last;
  bit credit_last;
  bit room_last;

  // Open the trace file named by the plusarg
  initial begin
    enabled = 0;
    if ($value$plusargs("idle_trace=%s", path)) begin
      fd = $fopen(path, "w");
      if (fd == 0) $fatal(1, "ibs_idle_trace: cannot open %s", path);
      enabled = 1;
      $display("idle trace: writing %s", path);
    end
  end

  always @(posedge clk) begin
    if (enabled && !rst_n) begin
      now = 0;
      active = 0;
      credit = 0;
      foreach (beat_open[i]) beat_open[i] = 0;
    end else if (enabled) begin
      now++;

      if (job_start) begin
        active = 1;
        credit = 0;
        $fwrite(fd, "%0d S\n", now);
      end

      // Loads, picks and drops
      if (load_valid && load_ready) $fwrite(fd, "%0d L %0d\n", now, load_run);
      if (pick_valid) $fwrite(fd, "%0d Q %0d %0d\n", now, pick_run, pick_dry);
      if (drop_valid) $fwrite(fd, "%0d D %0d\n", now, drop_run);

      // Half frees through the admission engine to the forecast tree
      if (free_valid) $fwrite(fd, "%0d HF %0d %0d\n", now, free_run, free_half);
      if (free_take) $fwrite(fd, "%0d HT %0d\n", now, free_take_run);
      if (raise_push) $fwrite(fd, "%0d RQ %0d %0d\n", now, raise_push_run, raise_push_half);
      if (fcst_raise) $fwrite(fd, "%0d RT %0d\n", now, fcst_run);
      if (fcst_dry) $fwrite(fd, "%0d DM %0d\n", now, fcst_run);
      if (fcst_move) $fwrite(fd, "%0d TO %0d\n", now, fcst_run);

      // Forecast tree replays, minimum and pick stage
      if (group_root_write) begin
        $fwrite(fd, "%0d GR %0d %0d %0d\n", now, group_root_run, group_root_word[LEVELS-1:0],
                group_root_word[KEY_W+LEVELS]);
      end
      if (min_valid && (!min_seen || min_run != min_last))
        $fwrite(fd, "%0d MN %0d\n", now, min_run);
      min_seen = min_valid;
      min_last = min_run;
      if (active && (pick_credit != credit_last || pick_room != room_last)) begin
        $fwrite(fd, "%0d CR %0d %0d\n", now, pick_credit, pick_room);
      end
      credit_last = pick_credit;
      room_last   = pick_room;
      if (pick_issue) $fwrite(fd, "%0d PS %0d %0d\n", now, pick_issue_run, pick_issue_fifo);

      // Read scheduler issue pipeline
      if (issue_go) $fwrite(fd, "%0d IS %0d %0d\n", now, issue_run, issue_urgent);
      if (burst_valid) $fwrite(fd, "%0d IB %0d\n", now, burst_run);

      // Bursts on the bus
      if (chunk_ar) $fwrite(fd, "%0d A %0d %0d\n", now, tag_run[chunk_ar_tag], arid);
      if (rvalid && rready) begin
        if (!beat_open[rid]) $fwrite(fd, "%0d F %0d\n", now, rid);
        beat_open[rid] = !rlast;
        if (rlast) $fwrite(fd, "%0d E %0d\n", now, rid);
      end

      // Beats into staging, chunk events and key slot writes
      if (stage_beat_valid && stage_beat_ready) begin
        $fwrite(fd, "%0d BT %0d %0d %0d\n", now, stage_beat_run, stage_beat_half, stage_beat_index);
      end
      if (chunk_valid)
        $fwrite(fd, "%0d CE %0d %0d %0d\n", now, chunk_run, chunk_half, chunk_number);
      if (key_write) $fwrite(fd, "%0d KW %0d %0d\n", now, key_write_run, key_write_half);

      // Leaf arrivals and pops
      if (avail_valid) $fwrite(fd, "%0d V %0d %0d %0d\n", now, avail_run, avail_count, avail_last);
      if (pop_valid) $fwrite(fd, "%0d P %0d\n", now, pop_run);

      // Root entries and idle root cycles
      credit += int'(root_req) - int'(root_valid);
      if (active && root_valid && !root_fin) begin
        $fwrite(fd, "%0d O %0d %h\n", now, root_run, root_key);
      end else if (active && !root_valid) begin
        $fwrite(fd, "%0d I %0d %0d %0d %0d %0d\n", now, credit > 0, pred_hold, id_busy == '1,
                beat_valid && !beat_ready, pool_at_limit);
      end
      if (active && (slot_lost != '0 || slot_retry != '0)) begin
        $fwrite(fd, "%0d W %h %h\n", now, slot_lost, slot_retry);
      end
      if (active && now % 64 == 0) begin
        $fwrite(fd, "%0d N %0d %0d\n", now, admit_count, $countones(id_busy));
      end
      if (active && root_valid && root_fin) begin
        $fwrite(fd, "%0d Z\n", now);
        $fflush(fd);
        active = 0;
      end
    end
  end

  final begin
    if (enabled) $fclose(fd);
  end

endmodule

bind ibs_top ibs_idle_trace #(
    .LEVELS(LEVELS)
) u_idle_trace (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_start       (job_link.start),
    .load_valid      (load_link.valid),
    .load_ready      (load_link.ready),
    .load_run        (load_link.run),
    .pick_valid      (pick_link.valid),
    .pick_run        (pick_link.run),
    .drop_valid      (refill_link.drop_valid),
    .drop_run        (refill_link.drop_run),
    .avail_valid     (key_link.avail_valid),
    .avail_run       (key_link.avail_run),
    .avail_count     (key_link.avail_count),
    .avail_last      (key_link.avail_last),
    .pop_valid       (key_link.pop_valid),
    .pop_run         (key_link.pop_run),
    .root_req        (root_link.req),
    .root_valid      (root_link.valid),
    .root_fin        (root_link.fin),
    .root_key        (root_link.key),
    .root_run        (root_link.run),
    .pred_hold       (tree_evt.pred_hold),
    .beat_valid      (beat_link.valid),
    .beat_ready      (beat_link.ready),
    .pool_at_limit   (u_staging.pool_at_limit),
    .admit_count     (32'(u_staging.admit_count)),
    .id_busy         (u_read_sched.u_ids.id_busy),
    .arid            (m_axi_rd_arid),
    .chunk_ar        (u_read_sched.ar_fire && !u_read_sched.ar_ctrl_q && !u_read_sched.ar_retry_q),
    .chunk_ar_tag    (u_read_sched.ar_tag_q),
    .tag_run         (u_read_sched.u_tags.u_fields.tag_run),
    .rid             (m_axi_rd_rid),
    .rvalid          (m_axi_rd_rvalid),
    .rready          (m_axi_rd_rready),
    .rlast           (m_axi_rd_rlast),
    .free_valid      (u_staging.free_valid),
    .free_run        (u_staging.free_run),
    .free_half       (u_staging.free_half),
    .free_take       (u_staging.u_admit.free_pop),
    .free_take_run   (u_staging.u_admit.free_head.run),
    .raise_push      (u_staging.raise_push),
    .raise_push_run  (u_staging.raise_push_run),
    .raise_push_half (u_staging.raise_push_half),
    .fcst_raise      (u_staging.fcst_raise_valid),
    .fcst_move       (u_staging.fcst_move_valid),
    .fcst_dry        (u_staging.fcst_dry_valid),
    .fcst_run        (u_staging.fcst_raise_run),
    .group_root_write(u_staging.u_forecast.u_core.root_write),
    .group_root_run  (u_staging.u_forecast.u_core.root_run),
    .group_root_word (u_staging.u_forecast.u_core.root_word),
    .min_valid       (u_staging.u_forecast.min_valid),
    .min_run         (u_staging.u_forecast.min_run),
    .pick_credit     (u_staging.pick_enable),
    .pick_room       (u_staging.pick_room),
    .pick_issue      (u_staging.u_forecast.u_core.pick_issue),
    .pick_issue_fifo (u_staging.u_forecast.u_core.queue_issue),
    .pick_issue_run  (u_staging.u_forecast.u_core.issue_run),
    .pick_dry        (u_staging.pick_dry),
    .issue_go        (u_read_sched.u_issue.go),
    .issue_urgent    (!u_read_sched.u_issue.urgent_empty),
    .issue_run       (u_read_sched.u_issue.cand_run),
    .burst_valid     (u_read_sched.u_issue.burst_valid),
    .burst_run       (u_read_sched.u_issue.s3_run),
    .stage_beat_valid(beat_link.valid),
    .stage_beat_ready(beat_link.ready),
    .stage_beat_run  (beat_link.run),
    .stage_beat_half (beat_link.half),
    .stage_beat_index(beat_link.beat),
    .chunk_valid     (chunk_link.valid),
    .chunk_run       (chunk_link.run),
    .chunk_half      (chunk_link.half),
    .chunk_number    (16'(chunk_link.number)),
    .key_write       (u_staging.u_keys.wr_valid),
    .key_write_run   (u_staging.u_keys.wr_run),
    .key_write_half  (u_staging.u_keys.wr_half)
);
