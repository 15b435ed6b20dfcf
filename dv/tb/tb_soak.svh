// Random job soak

  localparam logic [11:0] REG_SOAK_RD_DECERR = 12'h118;
  localparam logic [11:0] REG_SOAK_RD_TIMEOUT = 12'h11C;
  localparam logic [11:0] REG_SOAK_JOBS_DONE = 12'h180;
  localparam logic [11:0] REG_SOAK_JOBS_FAILED = 12'h184;
  localparam int unsigned SOAK_FATAL_BUDGET = 4096;

  // A resume places its own checkpoint at one of these 256-byte steps of the area family
  localparam int unsigned SOAK_AREA_STEPS = CKPT_BYTES / 256;

  // Keep this many completion records unread before CQ_HEAD is written, so that
  // short doorbell gaps are not stretched by a register write after every job
  localparam int unsigned SOAK_CQ_SLACK = 8;

  typedef struct {
    bit runform;
    addr_t desc_addr;
    logic [63:0] out_count;
    logic [63:0] out_sum;
    logic [63:0] in_count;
    logic [63:0] in_sum;
  } soak_chain_t;

  typedef struct {
    int unsigned chain;
    longint unsigned gap;
    bit timeout_given;
    logic [31:0] timeout;
    string desc_fault;
    bit stop_given;
    string stop_kind;
    string stop_anchor;
    longint unsigned stop_at;
    ckpt_expect_t outcome;
    bit may_pass;
    string own_kind;
    int unsigned own_step;
    bit refuse_given;
    int unsigned refuse_burst;
    logic [1:0] refuse_resp;
    bit flags_given;
    logic [7:0] flags;
  } soak_attempt_t;

  int unsigned soak_levels;
  int unsigned soak_count;
  soak_chain_t soak_chains[int];
  soak_attempt_t soak_plan[int];
  ckpt_attempt_t soak_arms[int];
  int soak_loaded = -1;

  // Chain state, with the checkpoint a resume would load and the last verdict
  bit soak_has_ckpt[int];
  addr_t soak_current[int];
  bit soak_good[int];

  // Image of every checkpoint that a record announced, by line address
  line_t soak_images[addr_t];

  // Control reads of the attempt, to find the last R beat of its check walk
  longint unsigned soak_walk_beats;
  longint unsigned soak_control_beats;
  longint soak_walk_cycle = -1;
  int unsigned soak_beats_left[128];
  bit soak_control_id[128];

  // Stops by where they landed
  int unsigned soak_stops_written;
  int unsigned soak_stops_late;
  int unsigned soak_stops_walk;
  int unsigned soak_stops_start;

  // Refused checkpoint writes and resume faults by outcome
  int unsigned soak_refused_apart;
  int unsigned soak_refused_overlap;
  int unsigned soak_refused_fresh;
  int unsigned soak_refused_unwritten;
  int unsigned soak_resume_faults;
  int unsigned soak_resume_faults_missed;

  // Take one soak key from job.txt, or return 0
  function automatic bit soak_parse(token_q tokens, string line);
    string key = tokens[0];
    int unsigned number;
    case (key)
      "soak_levels": begin
        need_args(tokens, 1, line);
        soak_levels = 32'(parse_num(tokens[1], 1'b0, key));
        return 1'b1;
      end
      "soak_attempts": begin
        need_args(tokens, 1, line);
        soak_count = 32'(parse_num(tokens[1], 1'b0, key));
        soak_mode  = 1'b1;
        return 1'b1;
      end
      "b_latency_jitter": begin
        need_args(tokens, 1, line);
        b_latency_jitter = 32'(parse_num(tokens[1], 1'b0, key));
        return 1'b1;
      end
      default: ;
    endcase
    if (key.len() < 6 || key.substr(0, 4) != "soak_") return 1'b0;
    if (tokens.size() < 2) fail_now($sformatf("job.txt: '%s' needs a number", key));
    number = 32'(parse_num(tokens[1], 1'b0, key));
    case (key)
      "soak_chain": begin
        need_args(tokens, 3, line);
        soak_chains[number].runform = tokens[2] == "runform";
        if (tokens[2] != "runform" && tokens[2] != "merge")
          fail_now($sformatf("job.txt: unknown job kind '%s'", tokens[2]));
        soak_chains[number].desc_addr = 48'(parse_num(tokens[3], 1'b1, key));
      end
      "soak_totals": begin
        need_args(tokens, 5, line);
        soak_chains[number].out_count = parse_num(tokens[2], 1'b0, key);
        soak_chains[number].out_sum = parse_num(tokens[3], 1'b1, key);
        soak_chains[number].in_count = parse_num(tokens[4], 1'b0, key);
        soak_chains[number].in_sum = parse_num(tokens[5], 1'b1, key);
      end
      "soak_plan": begin
        need_args(tokens, 3, line);
        soak_plan[number].chain = 32'(parse_num(tokens[2], 1'b0, key));
        soak_plan[number].gap = parse_num(tokens[3], 1'b0, key);
      end
      "soak_timeout": begin
        need_args(tokens, 2, line);
        soak_plan[number].timeout_given = 1'b1;
        soak_plan[number].timeout = 32'(parse_num(tokens[2], 1'b0, key));
      end
      "soak_desc_fault": begin
        need_args(tokens, 2, line);
        if (tokens[2] != "rd_decerr" && tokens[2] != "rd_noresp")
          fail_now($sformatf("job.txt: unknown descriptor fault '%s'", tokens[2]));
        soak_plan[number].desc_fault = tokens[2];
      end
      "soak_fault": begin
        ckpt_arm_t arm;
        need_args(tokens, 4, line);
        arm.kind  = tokens[2];
        arm.addr  = 48'(parse_num(tokens[3], 1'b1, key));
        arm.value = 32'(parse_num(tokens[4], 1'b0, key));
        arm.in_load = 1'b0;
        soak_arms[number].arms.push_back(arm);
      end
      "soak_stop": begin
        if (tokens.size() < 4) fail_now($sformatf("job.txt: bad soak_stop '%s'", line));
        if (tokens[2] != "abort" && tokens[2] != "preempt")
          fail_now($sformatf("job.txt: unknown stop '%s'", tokens[2]));
        soak_plan[number].stop_given = 1'b1;
        soak_plan[number].stop_kind = tokens[2];
        soak_plan[number].stop_at = parse_num(tokens[3], 1'b0, key);
        soak_plan[number].stop_anchor = (tokens.size() > 4) ? tokens[4] : "doorbell";
        if (tokens.size() > 5 || !(soak_plan[number].stop_anchor inside {"doorbell", "desc_ar",
            "walk_end", "chunk_ar"}))
          fail_now($sformatf("job.txt: bad soak_stop '%s'", line));
      end
      "soak_may_pass": soak_plan[number].may_pass = 1'b1;
      "soak_own": begin
        need_args(tokens, 3, line);
        if (!(tokens[2] inside {"apart", "equal", "overlap"}))
          fail_now($sformatf("job.txt: unknown own area '%s'", tokens[2]));
        soak_plan[number].own_kind = tokens[2];
        soak_plan[number].own_step = 32'(parse_num(tokens[3], 1'b0, key));
        if (tokens[2] == "overlap" && soak_plan[number].own_step % SOAK_AREA_STEPS == 0)
          fail_now($sformatf("job.txt: overlap step %0d lands on the loaded area", soak_plan[number].own_step));
      end
      "soak_refuse": begin
        need_args(tokens, 3, line);
        soak_plan[number].refuse_given = 1'b1;
        soak_plan[number].refuse_burst = 32'(parse_num(tokens[2], 1'b0, key));
        soak_plan[number].refuse_resp = 2'(parse_num(tokens[3], 1'b0, key));
        if (soak_plan[number].refuse_burst >= SOAK_AREA_STEPS || soak_plan[number].refuse_resp < 2)
          fail_now($sformatf("job.txt: bad soak_refuse '%s'", line));
      end
      "soak_expect_flags": begin
        need_args(tokens, 2, line);
        soak_plan[number].flags_given = 1'b1;
        soak_plan[number].flags = 8'(parse_num(tokens[2], 1'b0, key));
      end
      "soak_expect": begin
        need_args(tokens, 7, line);
        soak_plan[number].outcome.given = 1'b1;
        soak_plan[number].outcome.status = 32'(parse_num(tokens[2], 1'b0, key));
        soak_plan[number].outcome.unit = 32'(parse_num(tokens[3], 1'b0, key));
        soak_plan[number].outcome.code = 32'(parse_num(tokens[4], 1'b0, key));
        soak_plan[number].outcome.run = 32'(parse_num(tokens[5], 1'b0, key));
        soak_plan[number].outcome.offset = 32'(parse_num(tokens[6], 1'b0, key));
        soak_plan[number].outcome.flags = 32'(parse_num(tokens[7], 1'b0, key));
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Count the control reads of the attempt
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (soak_beats_left[i]) soak_beats_left[i] = 0;
    end else if (soak_mode) begin
      if (m_axi_rd_arvalid && m_axi_rd_arready) begin
        soak_beats_left[m_axi_rd_arid] = int'(m_axi_rd_arlen) + 1;
        soak_control_id[m_axi_rd_arid] = sq_read(m_axi_rd_araddr) || table_read(m_axi_rd_araddr)
            || (load_hi != load_lo && m_axi_rd_araddr >= load_lo && m_axi_rd_araddr < load_hi);
      end

      // A stray beat comes on an ID that is not outstanding, so it finds no beats left
      if (m_axi_rd_rvalid && m_axi_rd_rready && soak_beats_left[m_axi_rd_rid] > 0) begin
        soak_beats_left[m_axi_rd_rid]--;
        if (soak_control_id[m_axi_rd_rid]) begin
          soak_control_beats++;
          if (soak_control_beats == soak_walk_beats && soak_walk_cycle < 0)
            soak_walk_cycle = longint'(cycle);
        end
      end
    end
  end

  // Clear the attempt's read and write counts and set the length of its walk
  function automatic void soak_open(bit fresh);
    soak_walk_beats = 1;
    if (!fresh) soak_walk_beats += CKPT_BYTES / 64;
    if (original_desc[7:0] == 8'd1) soak_walk_beats += (64'(original_desc[47:32]) + 3) / 4;
    soak_control_beats = 0;
    soak_walk_cycle = -1;
  endfunction

  // Place the own checkpoint of a resume beside, on or across the area it loads. Area A
  // is the original ckpt_addr and area B lies CKPT_AREA_B_OFFSET above it.
  function automatic addr_t soak_own_area(soak_attempt_t plan, addr_t area_a, addr_t loaded);
    addr_t family = (loaded >= area_a + CKPT_AREA_B_OFFSET) ? area_a + CKPT_AREA_B_OFFSET : area_a;
    addr_t other = (family == area_a) ? area_a + CKPT_AREA_B_OFFSET : area_a;
    int unsigned index = 32'((loaded - family) / 256);
    case (plan.own_kind)
      "equal": return loaded;
      "overlap": return family + 48'(256 * ((index + plan.own_step) % SOAK_AREA_STEPS));
      default: return other + 48'(256 * (plan.own_step % SOAK_AREA_STEPS));
    endcase
  endfunction

  // Read a u64 field of a checkpoint image that a record announced
  function automatic logic [63:0] soak_image_field(addr_t area, int unsigned offset);
    addr_t line = area + 48'(offset / 64 * 64);
    if (!soak_images.exists(line)) return '0;
    return soak_images[line][8*(offset%64)+:64];
  endfunction

  // Check the totals of a started resume whose own checkpoint write failed. They are
  // the counts it reached, at least those of the checkpoint it loaded.
  function automatic void soak_check_reached(int attempt, string where, addr_t loaded,
                                             record_t record);
    logic [63:0] loaded_out = soak_image_field(loaded, 'h48);
    logic [63:0] loaded_in = soak_image_field(loaded, 'h58);
    if (record.out_count < loaded_out || record.in_count < loaded_in)
      error($sformatf("%s: totals out %0d in %0d below those of the loaded checkpoint, %0d and %0d",
                      where, record.out_count, record.in_count, loaded_out, loaded_in));
    if (record.out_count > total_out_count || record.in_count > total_in_count)
      error($sformatf("%s: totals out %0d in %0d above the job's %0d", where, record.out_count,
                      record.in_count, total_in_count));
    else if (order_crc.size() > 0) check_prefix_totals(attempt, record);
    progress($sformatf("%s: reached out %0d in %0d from the loaded out %0d in %0d", where,
                       record.out_count, record.in_count, loaded_out, loaded_in));
  endfunction

  // Cycle of the event a stop is counted from, or -1 while it has not come
  function automatic longint soak_anchor(string anchor);
    case (anchor)
      "desc_ar": return desc_ar_cycle;
      "walk_end": return soak_walk_cycle;
      "chunk_ar": return (data_ar_cycle.size() > 0) ? data_ar_cycle[0] : -1;
      default: return longint'(doorbell_cycle);
    endcase
  endfunction

  // Keep the image of a checkpoint that a record announced
  function automatic void soak_keep_image(addr_t area);
    for (int unsigned offset = 0; offset < CKPT_BYTES; offset += 64)
      soak_images[area+48'(offset)] = mem_read(area + 48'(offset));
  endfunction

  // Check that the checkpoint a resume loads still holds the announced image
  function automatic void soak_check_image(int attempt, addr_t area);
    int unsigned changed = 0;
    for (int unsigned offset = 0; offset < CKPT_BYTES; offset += 64) begin
      addr_t line = area + 48'(offset);
      if (!soak_images.exists(line) || mem_read(line) !== soak_images[line]) changed++;
    end
    if (changed != 0)
      error($sformatf("job %0d: %0d lines of the checkpoint at %h differ from the image its record announced",
                      attempt, changed, area));
  endfunction

  // Load one chain's descriptor, totals and output order into the checkpoint checker
  function automatic void soak_activate(int unsigned chain);
    string path = $sformatf("%s/order_%0d.txt", case_dir, chain);
    string line;
    int fd;
    if (soak_loaded == int'(chain)) return;
    soak_loaded = chain;
    original_desc = mem_read(soak_chains[chain].desc_addr);
    total_out_count = soak_chains[chain].out_count;
    total_out_sum = soak_chains[chain].out_sum;
    total_in_count = soak_chains[chain].in_count;
    total_in_sum = soak_chains[chain].in_sum;
    run_length.delete();
    run_crc.delete();
    order_run.delete();
    order_crc.delete();
    order_key.delete();
    if (soak_chains[chain].runform) return;

    fd = $fopen(path, "r");
    if (fd == 0) fail_now($sformatf("cannot open %s", path));
    while ($fgets(
        line, fd
    )) begin
      token_q tokens = split(line);
      if (tokens.size() == 0) continue;
      if (tokens[0] == "length" && tokens.size() == 3) begin
        int unsigned run = 32'(parse_num(tokens[1], 1'b0, path));
        run_length[run] = 32'(parse_num(tokens[2], 1'b0, path));
        run_crc[run] = {};
      end else if (tokens[0] == "entry" && tokens.size() == 5) begin
        int unsigned run = 32'(parse_num(tokens[1], 1'b0, path));
        int unsigned index = 32'(parse_num(tokens[2], 1'b0, path));
        if (!run_length.exists(run) || index != run_crc[run].size())
          fail_now($sformatf("%s: entry %0d of run %0d out of order", path, index, run));
        run_crc[run].push_back(64'(parse_num(tokens[3], 1'b1, path)));
        order_run.push_back(run);
        order_crc.push_back(64'(parse_num(tokens[3], 1'b1, path)));
        order_key.push_back(132'(parse_hex(tokens[4], path)));
      end else begin
        fail_now($sformatf("%s: bad line '%s'", path, line));
      end
    end
    $fclose(fd);
    if (64'(order_run.size()) != total_out_count)
      fail_now($sformatf("%s holds %0d entries, soak_totals %0d", path, order_run.size(),
                         total_out_count));
  endfunction

  // Check a run-formation checkpoint. Every input fits one tile, so it holds either nothing or all.
  function automatic void soak_check_rf_ckpt(addr_t area, int attempt);
    line_t copy = mem_read(area);
    logic [31:0] magic = 32'(mem_field(area + 48'h40, 4));
    logic [31:0] flags = 32'(mem_field(area + 48'h44, 4));
    logic [63:0] out_count = mem_field(area + 48'h48, 8);
    logic [63:0] out_sum = mem_field(area + 48'h50, 8);
    logic [63:0] in_count = mem_field(area + 48'h58, 8);
    logic [63:0] in_sum = mem_field(area + 48'h60, 8);
    logic [31:0] tiles_done = 32'(mem_field(area + 48'h6C, 4));
    string where = $sformatf("checkpoint of job %0d at %h", attempt, area);
    if (copy !== original_desc) error($sformatf("%s: descriptor copy differs", where));
    if (magic !== CKPT_MAGIC) error($sformatf("%s: magic 0x%08h", where, magic));
    if (!flags[0]) error($sformatf("%s: flags 0x%h without valid", where, flags));
    if (tiles_done > 1) error($sformatf("%s: tiles_done %0d of one tile", where, tiles_done));
    if (tiles_done == 1 && (out_count !== total_out_count || out_sum !== total_out_sum))
      error($sformatf("%s: tile done with out %0d/%h, the tile holds %0d/%h", where, out_count,
                      out_sum, total_out_count, total_out_sum));
    if (tiles_done == 0 && (out_count !== 0 || out_sum !== 0))
      error($sformatf("%s: no tile done with out %0d/%h", where, out_count, out_sum));
    if (in_count !== out_count || in_sum !== out_sum)
      error($sformatf("%s: in %0d/%h differs from out %0d/%h", where, in_count, in_sum,
                      out_count, out_sum));
    progress($sformatf("%s: run formation, tiles_done %0d", where, tiles_done));
  endfunction

  // Judge one record against the plan and the chain's model totals
  function automatic void soak_judge(int attempt, soak_attempt_t plan, bit fresh, addr_t loaded,
                                     addr_t store, record_t record);
    logic [15:0] tag = (plan.desc_fault != "") ? 16'h0 : fresh ? original_desc[31:16] : 16'h300 + 16'(attempt);
    logic [7:0] opcode = (plan.desc_fault != "") ? 8'h0 : fresh ? original_desc[7:0] : 8'd3;
    logic [7:0] stop_status = (plan.stop_kind == "abort") ? 8'd2 : 8'd3;
    logic [7:0] stop_code = (plan.stop_kind == "abort") ? 8'h05 : 8'h06;
    bit counts_zero = record.out_count == 0 && record.out_sum == 0 && record.in_count == 0
        && record.in_sum == 0;
    bit ckpt_failed = own_write_failed();
    bit exact = plan.outcome.given && (fresh || plan.desc_fault != "");
    string where = $sformatf("job %0d (chain %0d, %s)", attempt, plan.chain,
                             fresh ? "fresh" : "resume");

    progress($sformatf("job %0d record: %s", attempt, record_text(record)));
    if (record.tag !== tag || record.opcode !== opcode)
      error($sformatf("%s: record tag 0x%04h opcode %0d, expected 0x%04h and %0d", where,
                      record.tag, record.opcode, tag, opcode));

    // A planned fault has the model's outcome. A resume, and a job whose checkpoint write
    // failed, take their flags from the rules below. A resume whose fault lies in the
    // committed prefix can complete good.
    if (plan.outcome.given && !exact && plan.may_pass && record.status == 8'd0) begin
      soak_resume_faults_missed++;
      if (plan.outcome.status == 1)
        expect_eq_tail = (expect_eq_tail + (1 << eq_size) - 1) % (1 << eq_size);
      progress($sformatf("%s: completed good, so the fault lay in the committed prefix", where));
    end
    if (plan.outcome.given && !(plan.may_pass && !exact && record.status == 8'd0)) begin
      if (!exact) soak_resume_faults++;
      if (record.status !== 8'(plan.outcome.status) || record.unit !== 8'(plan.outcome.unit)
          || record.code !== 8'(plan.outcome.code) || record.run !== plan.outcome.run
          || record.offset !== plan.outcome.offset
          || (exact && !ckpt_failed && record.flags !== 8'(plan.outcome.flags)))
        error($sformatf(
              "%s: status %0d unit %0d code 0x%02h run %0d offset %0d flags %0d, the model gives %0d, %0d, 0x%02h, %0d, %0d and %0d%s",
              where, record.status, record.unit, record.code, record.run, record.offset,
              record.flags, plan.outcome.status, plan.outcome.unit, plan.outcome.code,
              plan.outcome.run, plan.outcome.offset, plan.outcome.flags,
              exact ? "" : " (flags of a fresh job)"));
      if (plan.desc_fault != "" && !counts_zero)
        error($sformatf("%s: failed descriptor read with nonzero totals", where));
    end else if (record.status == 8'd0) begin
      if (record.unit !== 0 || record.code !== 0 || record.run !== 0 || record.offset !== 0
          || record.flags !== 0)
        error($sformatf("%s: good record with unit, code, run, offset or flags set", where));
    end else if (plan.stop_given && record.status == stop_status) begin
      if (record.unit !== 8'd1 || record.code !== stop_code || record.run !== 0
          || record.offset !== 0)
        error($sformatf("%s: stopped with unit %0d code 0x%02h run %0d offset %0d", where,
                        record.unit, record.code, record.run, record.offset));
      if (!record.flags[0] && ckpt_aws == 0 && !counts_zero)
        error($sformatf("%s: stopped before its start with nonzero totals", where));
    end else begin
      error($sformatf("%s: status %0d code 0x%02h, planned %s", where, record.status, record.code,
                      plan.stop_given ? plan.stop_kind : "no stop and no fault"));
    end
    if (plan.flags_given && record.flags !== plan.flags)
      error($sformatf("%s: record flags %0d, the plan gives %0d", where, record.flags, plan.flags));

    // Name the checkpoint that stands. After a failed write of its own checkpoint, a resume
    // names the loaded one only when the failed area lay apart from it.
    if (record.flags > 8'd2) error($sformatf("%s: record flags %0d", where, record.flags));
    if (fresh && record.flags[1]) error($sformatf("%s: fresh job with flag [1]", where));
    if (ckpt_failed) begin
      logic [1:0] expected = fresh ? 2'b00 : failed_write_flags(record);
      string relation = fresh ? "of a fresh job" : own_area_apart() ? "apart from the loaded one" :
          (store == loaded) ? "on the loaded one" : "across the loaded one";
      if (record.flags[1:0] !== expected)
        error($sformatf("%s: flags %0d after %0d of %0d checkpoint bursts OKAY in an area %s, expected %0d",
                        where, record.flags, own_ckpt_okay, ckpt_aws, relation, expected));
      else
        progress($sformatf("%s: checkpoint write at %h failed (%0d bursts, %0d OKAY) in an area %s, flags %0d",
                           where, store, ckpt_aws, own_ckpt_okay, relation, record.flags));
      if (fresh) soak_refused_fresh++;
      else if (own_area_apart()) soak_refused_apart++;
      else soak_refused_overlap++;
    end else if (!fresh && plan.desc_fault == "" && record.status != 8'd0
                 && record.flags == 8'd0) begin
      error($sformatf("%s: resume ended with neither a new checkpoint nor flag [1]", where));
    end
    if (plan.refuse_given && ckpt_aws == 0) soak_refused_unwritten++;
    if (record.flags[1] && ckpt_aws != 0 && !ckpt_failed)
      error($sformatf("%s: flag [1] with %0d checkpoint writes, all OKAY", where, ckpt_aws));

    // Totals of a good job come from the model, those of a stopped or failed one from its checkpoint
    if (record.status == 8'd0 && (record.out_count !== total_out_count
        || record.out_sum !== total_out_sum || record.in_count !== total_in_count
        || record.in_sum !== total_in_sum))
      error($sformatf("%s: totals differ from the model (out %0d/%h in %0d/%h)", where,
                      total_out_count, total_out_sum, total_in_count, total_in_sum));
    if (record.flags[0]) begin
      if (ckpt_aws == 0) error($sformatf("%s: flag [0] set and no checkpoint AW", where));
      if (soak_chains[plan.chain].runform) soak_check_rf_ckpt(store, attempt);
      else check_checkpoint(store, attempt, 1'b0);

      // A run-formation checkpoint holds the totals of its last tile boundary, and the record those of the job
      if (!soak_chains[plan.chain].runform) check_record_totals(attempt, record, store);
      else if (record.out_count > total_out_count || record.in_count > total_in_count)
        error($sformatf("%s: totals out %0d in %0d above the job's %0d", where, record.out_count,
                        record.in_count, total_in_count));
    end else if (record.flags[1] && ckpt_aws != 0) begin
      soak_check_reached(attempt, where, loaded, record);
    end else if (ckpt_aws != 0 && !ckpt_failed) begin
      error($sformatf("%s: %0d checkpoint writes without flag [0]", where, ckpt_aws));
    end
  endfunction

  // Check CKPT_INFO against the last record once the block is idle. The bits are
  // promised only from idle on, so a doorbell due before then skips the check.
  task automatic soak_check_info(int attempt, ckpt_expect_t outcome, longint deadline,
                                 inout int unsigned checks, inout int unsigned skips,
                                 inout int unsigned stands);
    logic [31:0] status;
    logic [31:0] info;
    do begin
      if (deadline >= 0 && longint'(cycle) >= deadline) begin
        skips++;
        return;
      end
      csr_read(REG_STATUS, status);
    end while (status[0]);
    csr_read(REG_CKPT_INFO, info);
    checks++;
    if (outcome.flags[1]) stands++;
    if (info[1:0] !== outcome.flags[1:0])
      error($sformatf("job %0d: CKPT_INFO 0x%h with record flags %0d", attempt, info,
                      outcome.flags));
  endtask

  // Run every attempt of the plan with its doorbell gap, stop and faults
  task automatic soak_run();
    int unsigned ring = 1 << sq_size;
    int unsigned cq_ring = 1 << cq_size;
    int unsigned eq_ring = 1 << eq_size;
    int unsigned sq_index = 0;
    int unsigned cq_index = 0;
    int unsigned eq_index = 0;
    int unsigned cq_head = 0;
    int unsigned jobs_done = 0;
    int unsigned jobs_failed = 0;
    int unsigned written = 0;
    int unsigned decerrs = 0;
    int unsigned timeouts = 0;
    longint previous_b = -1;
    int unsigned info_checks = 0;
    int unsigned info_skips = 0;
    int unsigned info_stands = 0;
    bit enable_clear = 1'b0;
    ckpt_expect_t last_outcome;
    int last_attempt = -1;
    logic [31:0] status;
    counter_check_t check;

    if (soak_levels != LEVELS)
      fail_now($sformatf("job.txt: case for LEVELS %0d, bench built with LEVELS %0d", soak_levels,
                         LEVELS));
    foreach (expect_lines[i]) expect_data[expect_lines[i].addr] = expect_lines[i].data;
    foreach (soak_chains[chain]) begin
      soak_has_ckpt[chain] = 1'b0;
      soak_good[chain] = 1'b0;
    end

    start_jobs_program();
    rd_strays_on = rd_stray_every > 0;
    read_rules_on = 1'b1;
    for (int attempt = 0; attempt < int'(soak_count); attempt++) begin
      soak_attempt_t plan;
      ckpt_attempt_t arms;
      int unsigned chain;
      bit fresh;
      addr_t area_a;
      addr_t loaded;
      addr_t store;
      addr_t refused;
      addr_t slot_addr;
      record_t record;
      longint stop_cycle;

      if (!soak_plan.exists(attempt)) fail_now($sformatf("job.txt: no soak_plan for job %0d", attempt));
      plan = soak_plan[attempt];
      if (soak_arms.exists(attempt)) arms = soak_arms[attempt];
      chain = plan.chain;
      if (!soak_chains.exists(chain)) fail_now($sformatf("job.txt: job %0d names no chain", attempt));

      // Judge the reads of the last job and the checkpoint bits it left
      if (last_attempt >= 0) begin
        rules_judge(last_attempt, last_outcome);
        soak_check_info(last_attempt, last_outcome, previous_b + longint'(plan.gap), info_checks,
                        info_skips, info_stands);
      end

      // Put the original job or a resume of the chain's checkpoint into the slot
      soak_activate(chain);
      fresh = !soak_has_ckpt[chain];
      area_a = addr_t'(original_desc[255:192]);
      slot_addr = sq_base + 48'(64 * (sq_index % ring));
      if (fresh) begin
        mem_lines[slot_addr] = original_desc;
        loaded  = '0;
        store   = area_a;
        load_lo = '0;
        load_hi = '0;
      end else begin
        loaded = soak_current[chain];
        store  = soak_own_area(plan, area_a, loaded);
        put_resume(attempt, sq_index % ring, loaded, store);
        load_lo = loaded;
        load_hi = loaded + 48'(CKPT_BYTES);
      end
      write_lo = store;
      write_hi = store + 48'(CKPT_BYTES);
      record_addr = cq_base + 48'(64 * (cq_index % cq_ring));
      if (plan.desc_fault == "rd_decerr") rd_decerr_addr[slot_addr] = 1'b1;
      if (plan.desc_fault == "rd_noresp") rd_noresp_addr[slot_addr] = 1'b1;
      arm_faults(arms, 1'b1);

      // Refuse one burst of the attempt's own checkpoint
      refused = store + 48'(256 * plan.refuse_burst);
      if (plan.refuse_given) wr_bresp_addr[refused] = plan.refuse_resp;

      // Set TIMEOUT, ENABLE and the completion ring head between jobs
      if (plan.timeout_given) begin
        csr_write(REG_TIMEOUT, plan.timeout);
        timeout_default = 1'b0;
        timeout_value = plan.timeout;
      end
      if (enable_clear) csr_write(REG_CTRL, 32'h1);
      enable_clear = 1'b0;
      if (cq_index - cq_head >= cq_ring - SOAK_CQ_SLACK) begin
        csr_write(REG_CQ_HEAD, cq_index % cq_ring);
        csr_write(REG_EQ_HEAD, eq_index % eq_ring);
        cq_head = cq_index;
      end

      // Ring the doorbell the planned gap after the last record
      if (previous_b >= 0) while (longint'(cycle) < previous_b + longint'(plan.gap)) @(negedge clk);
      if (!fresh) soak_check_image(attempt, soak_current[chain]);
      ckpt_clear_monitor();
      rules_open();
      soak_open(fresh);
      u_axil.write(REG_SQ_TAIL, (sq_index + 1) % ring);
      doorbell_cycle = u_axil.write_accept_cycle;
      watch($sformatf("job %0d", attempt));
      progress($sformatf("job %0d: chain %0d %s, doorbell %0d cycles after the last record%s%s%s",
                         attempt, chain, fresh ? "fresh" : $sformatf(
                         "resume of %h into %h (%s)", loaded, store, (store == loaded) ? "equal" :
                         own_area_apart() ? "apart" : "overlapping"),
                         (previous_b < 0) ? 0 : longint'(doorbell_cycle) - previous_b,
                         (plan.desc_fault != "") ? $sformatf(", descriptor read %s", plan.desc_fault) : "",
                         plan.timeout_given ? $sformatf(", TIMEOUT %0d", plan.timeout) : "",
                         plan.refuse_given ? $sformatf(", checkpoint burst at %h answered %0d",
                                                       refused, plan.refuse_resp) : ""));

      // Write the stop once its cycle comes, unless the record is already out. AW and W go
      // together, so that the handshake lands exactly the planned distance after the event.
      stop_cycle = -1;
      if (plan.stop_given) begin
        longint anchor_cycle;
        do begin
          anchor_cycle = soak_anchor(plan.stop_anchor);
          if (anchor_cycle >= 0 && longint'(cycle) - anchor_cycle >= longint'(plan.stop_at)) break;
          @(negedge clk);
        end while (record_b_cycle < 0);
        if (record_b_cycle < 0) begin
          u_axil.write(REG_CTRL, (plan.stop_kind == "abort") ? 32'h2 : 32'h5);
          stop_cycle = longint'(u_axil.write_accept_cycle);
          enable_clear = plan.stop_kind == "abort";
          soak_stops_written++;
          progress($sformatf("job %0d: %s written %0d cycles after the %s (planned %0d)", attempt,
                             plan.stop_kind, stop_cycle - anchor_cycle, plan.stop_anchor,
                             plan.stop_at));
        end else begin
          soak_stops_late++;
          progress($sformatf("job %0d: record out before the %s", attempt, plan.stop_kind));
        end
      end

      // Take the record and judge it
      while (record_b_cycle < 0) @(negedge clk);
      if (stop_cycle >= 0 && soak_walk_cycle >= 0 && stop_cycle > soak_walk_cycle) begin
        longint first_chunk = (data_ar_cycle.size() > 0) ? data_ar_cycle[0] : -1;
        if (first_chunk < 0 || stop_cycle <= first_chunk) begin
          soak_stops_walk++;
          if (!fresh && data_ar_cycle.size() == 0) soak_stops_start++;
          progress($sformatf("job %0d: stop %0d cycles after the walk's last beat in cycle %0d, %s",
                             attempt, stop_cycle - soak_walk_cycle, soak_walk_cycle,
                             (first_chunk < 0) ? "no chunk AR" : $sformatf(
                             "first chunk AR %0d cycles after the beat",
                             first_chunk - soak_walk_cycle)));
        end
      end
      previous_b = record_b_cycle;
      record = read_record(record_addr);
      soak_judge(attempt, plan, fresh, loaded, store, record);
      if (record.status == 8'd1) begin
        line_t error_line = mem_read(eq_base + 48'(64 * (eq_index % eq_ring)));
        line_t done_line = mem_read(record_addr);
        if (error_line[383:0] !== done_line[383:0] || error_line[511:448] !== done_line[511:448])
          error($sformatf("job %0d: error record differs from the completion record", attempt));
        eq_index++;
      end
      // Judge the fatal-fault budget only where the write port takes every beat at once, as in
      // the memory model of the target. Slower AW or W acceptance only prints the count.
      if (record.status == 8'd1 && record.flags[0]) begin
        logic [31:0] counted;
        logic [31:0] busy_status;

        // Wait for idle, because the job's count is written a few cycles after its record's B
        do csr_read(REG_STATUS, busy_status); while (busy_status[0]);
        csr_read(REG_CKPT_CYCLES, counted);
        if (aw_ready_pct < 100 || w_ready_pct < 100)
          progress($sformatf("job %0d: CKPT_CYCLES %0d with AWREADY %0d%% and WREADY %0d%%, not judged",
                             attempt, counted, aw_ready_pct, w_ready_pct));
        else if (counted > SOAK_FATAL_BUDGET)
          error($sformatf("job %0d: CKPT_CYCLES %0d above %0d after a fatal fault", attempt,
                          counted, SOAK_FATAL_BUDGET));
      end

      // Follow the chain and the counters
      if (record.status == 8'd0) jobs_done++;
      else jobs_failed++;
      if (record.flags[0]) written++;
      if (record.code == 8'h11) decerrs++;
      if (record.code == 8'h12) timeouts++;
      // Resume next from the checkpoint that the flags name, or start again without one
      if (plan.desc_fault == "") begin
        if (record.flags[0]) begin
          soak_has_ckpt[chain] = 1'b1;
          soak_current[chain]  = store;
          soak_keep_image(store);
        end else if (!record.flags[1]) begin
          soak_has_ckpt[chain] = 1'b0;
        end
        soak_good[chain] = record.status == 8'd0;
        if (record.status != 8'd0)
          progress($sformatf("job %0d: chain %0d resumes next from %s", attempt, chain,
                             soak_has_ckpt[chain] ? $sformatf("%h", soak_current[chain]) :
                             "its original descriptor"));
      end
      last_outcome.flags = record.flags;
      last_attempt = attempt;
      rd_decerr_addr.delete(slot_addr);
      rd_noresp_addr.delete(slot_addr);
      arm_faults(arms, 1'b0);
      if (plan.refuse_given) wr_bresp_addr.delete(refused);
      sq_index++;
      cq_index++;
    end

    // Let the block go idle and the write model drain
    watch("the final checks");
    do csr_read(REG_STATUS, status); while (status[0]);
    rules_judge(last_attempt, last_outcome);
    soak_check_info(last_attempt, last_outcome, -1, info_checks, info_skips, info_stands);
    progress($sformatf("CKPT_INFO checked after %0d jobs (%0d with flag [1]), skipped after %0d whose next doorbell came before idle",
                       info_checks, info_stands, info_skips));
    progress($sformatf("%0d stops written, %0d after the walk's last beat and before the first chunk AR, %0d of these on a resume that read no chunk, %0d too late for the record",
                       soak_stops_written, soak_stops_walk, soak_stops_start, soak_stops_late));
    progress($sformatf("%0d failed checkpoint writes: %0d of resumes apart from the loaded area, %0d on or across it, %0d of fresh jobs, %0d refusals not reached",
                       soak_refused_apart + soak_refused_overlap + soak_refused_fresh,
                       soak_refused_apart, soak_refused_overlap, soak_refused_fresh,
                       soak_refused_unwritten));
    progress($sformatf("%0d resume faults reached, %0d in the committed prefix", soak_resume_faults,
                       soak_resume_faults_missed));
    rd_strays_on = 1'b0;
    while (wr_outstanding != 0) @(negedge clk);
    repeat (SETTLE_CYCLES) @(negedge clk);
    if (rd_stray_every > 0) begin
      progress($sformatf("%0d stray R beats taken", rd_strays_taken));
      expect_more(REG_RD_STRAY, rd_strays_taken);
    end
    foreach (soak_good[chain])
      if (!soak_good[chain]) error($sformatf("chain %0d ends without a good record", chain));

    // Hold the rings and counters to what the records showed
    if (expect_sq_head != sq_index % ring || expect_cq_tail != cq_index % cq_ring
        || expect_eq_tail != eq_index % eq_ring)
      error($sformatf("job.txt plans SQ_HEAD %0d, CQ_TAIL %0d and EQ_TAIL %0d, the records give %0d, %0d and %0d",
                      expect_sq_head, expect_cq_tail, expect_eq_tail, sq_index % ring,
                      cq_index % cq_ring, eq_index % eq_ring));
    check.addr = REG_SOAK_JOBS_DONE;
    check.value = jobs_done;
    counter_checks.push_back(check);
    check.addr = REG_SOAK_JOBS_FAILED;
    check.value = jobs_failed;
    counter_checks.push_back(check);
    check.addr = REG_CKPT_WRITTEN;
    check.value = written;
    counter_checks.push_back(check);
    check.addr = REG_SOAK_RD_DECERR;
    check.value = decerrs;
    counter_checks.push_back(check);
    check.addr = REG_SOAK_RD_TIMEOUT;
    check.value = timeouts;
    counter_checks.push_back(check);
    progress($sformatf("%0d jobs: %0d good, %0d not good, %0d checkpoints written", sq_index,
                       jobs_done, jobs_failed, written));
    check_registers();
    check_memory();
  endtask
