// AXI4 write manager

module ibs_write_mgr (
    input logic clk,
    input logic rst_n,
    ibs_job_if.wr job,
    ibs_wr_stream_if.snk stream,
    ibs_rec_wr_if.wr rec,
    ibs_err_if.src err,
    output ibs_pkg::evt_t evt,
    output logic ckpt_line,
    output logic ckpt_close,
    output logic ckpt_commit,
    output logic [ibs_pkg::CRC_W-1:0] out_sum_settled,
    output logic [ibs_pkg::AXI_ID_W-1:0] m_axi_wr_awid,
    output logic [ibs_pkg::AXI_ADDR_W-1:0] m_axi_wr_awaddr,
    output logic [7:0] m_axi_wr_awlen,
    output logic [2:0] m_axi_wr_awsize,
    output logic [1:0] m_axi_wr_awburst,
    output logic [3:0] m_axi_wr_awcache,
    output logic [2:0] m_axi_wr_awprot,
    output logic m_axi_wr_awvalid,
    input logic m_axi_wr_awready,
    output logic [ibs_pkg::AXI_DATA_W-1:0] m_axi_wr_wdata,
    output logic [ibs_pkg::AXI_STRB_W-1:0] m_axi_wr_wstrb,
    output logic m_axi_wr_wlast,
    output logic m_axi_wr_wvalid,
    input logic m_axi_wr_wready,
    input logic [ibs_pkg::AXI_ID_W-1:0] m_axi_wr_bid,
    input logic [1:0] m_axi_wr_bresp,
    input logic m_axi_wr_bvalid,
    output logic m_axi_wr_bready
);
  import ibs_pkg::*;

  localparam int unsigned DATA_DEPTH = 32;
  localparam int unsigned BURST_DEPTH = 16;
  localparam int unsigned ORDER_DEPTH = 4;
  localparam int unsigned REC_DEPTH = 4;
  localparam int unsigned TRACK_W = $clog2(WR_OUTSTANDING) + 1;
  localparam int unsigned OPEN_W = 10;
  localparam int unsigned BURST_BYTES = 4 * BEAT_BYTES;
  localparam int unsigned ENTRY_SHIFT_MIN = 4;
  localparam int unsigned SUM_HALF_W = CRC_W / 2;
  localparam int unsigned SUM_LOW_W = SUM_HALF_W + 2;
  localparam int unsigned OWED_W = $clog2(WR_OUTSTANDING) + 1;
  localparam int unsigned GROUP_W = 128;
  localparam int unsigned CORR_W = 3;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } beat_t;

  // Data FIFO word: the line and its first entry's place, which lies in SECDED group 0
  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic [MAX_RUN_W-1:0]  run;
    logic [RUN_LEN_W-1:0]  offset;
  } line_word_t;

  localparam int unsigned GROUPS = ($bits(line_word_t) + GROUP_W - 1) / GROUP_W;

  // A burst sum is high * 2**32 + low. The low word keeps the carries of up to
  // four lines, so no add in the write path is wider than 34 bits.
  typedef struct packed {
    logic [SUM_HALF_W-1:0] high;
    logic [SUM_LOW_W-1:0]  low;
  } part_sum_t;

  typedef struct packed {
    logic [1:0] len;
    logic [4:0] count;
    part_sum_t  sum;
  } burst_t;

  typedef struct packed {
    logic record;
    logic [4:0] count;
    part_sum_t sum;
  } commit_t;

  typedef struct packed {
    logic record;
    logic [1:0] len;
  } order_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
  } rec_beat_t;

  // Job state
  logic active;
  logic eos_seen;
  logic bad_seen;
  logic failed;
  logic halt;
  logic first_done;
  logic [31:0] timeout;
  logic [31:0] now;
  logic [AXI_ADDR_W-1:0] next_addr;
  logic [OPEN_W-1:0] open_bursts;

  // Burst assembly
  logic line_take;
  logic line_keep;
  logic [1:0] acc_lines;
  logic [4:0] acc_count;
  part_sum_t acc_sum;
  part_sum_t line_sum;
  logic [SUM_HALF_W-1:0] stream_high;
  logic [SUM_HALF_W-1:0] stream_low;
  logic close_burst;
  burst_t closed;
  logic data_full;
  // FIFO status kept for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic data_empty;
  logic [$clog2(BURST_DEPTH+1)-1:0] burst_fill;
  logic order_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic data_valid;
  logic data_pop;
  line_word_t data_head;
  logic data_corrected;
  logic data_uncorr;
  // Only group 0 holds the run and offset
  /* verilator lint_off UNUSEDSIGNAL */
  logic [GROUPS-1:0] data_bad_groups;
  /* verilator lint_on UNUSEDSIGNAL */

  // Uncorrectable data words
  logic ecc_stop;
  logic ecc_hit;
  logic [TRACK_W-1:0] commit_left;
  logic ecc_report;
  logic [31:0] ecc_run;
  logic [31:0] ecc_offset;
  logic corr_emit;
  logic corr_add;
  logic [CORR_W-1:0] corr_owed;
  logic burst_full;
  logic burst_empty;
  logic burst_pop;
  burst_t burst_head;

  // Address channel
  logic aw_free;
  logic aw_fire;
  logic aw_record;
  burst_t aw_burst;
  logic rec_open;
  logic load_record;
  logic load_output;
  logic order_empty;
  logic [$clog2(ORDER_DEPTH+1)-1:0] order_fill;
  order_t order_head;
  logic order_pop;

  // Record beats taken ahead of their W slot
  logic rec_take;
  logic rec_pop;
  logic rec_full;
  logic rec_empty;
  // The buffer count goes unread, and the head's last flag is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  rec_beat_t rec_head;
  logic [$clog2(REC_DEPTH+1)-1:0] rec_fill;
  /* verilator lint_on UNUSEDSIGNAL */

  // Data channel
  logic [1:0] beat;
  logic up_valid;
  logic up_ready;
  logic up_fire;
  beat_t up_beat;
  logic up_last;
  logic skid_valid;
  beat_t skid_beat;
  logic skid_last;
  logic w_take;

  // Response channel
  logic b_valid;
  logic [AXI_ID_W-1:0] b_id;
  logic [1:0] b_resp;
  logic b_known;
  logic b_current;
  logic b_late;
  logic b_stray;
  logic retire;
  logic retire_okay;
  logic retire_lost;
  commit_t retire_payload;
  logic out_retire;
  logic out_okay;
  logic rec_retire;
  logic rec_okay;
  logic expire;
  logic expire_record;
  logic flushing;
  logic flush_done;
  logic [TRACK_W-1:0] outstanding;
  logic pending;
  logic sink_done;

  // Write IDs
  logic [WR_ID_W-1:0] cur_id;
  logic [WR_IDS-1:0] retired;
  logic [WR_IDS-1:0][OWED_W-1:0] owed;
  logic [WR_IDS-1:0] free_ids;
  logic [WR_ID_W-1:0] free_id;
  logic sink;

  // Free-running time base for B ages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  // Track the job
  always_ff @(posedge clk) begin
    if (!rst_n || job.flush) begin
      active <= 1'b0;
      eos_seen <= 1'b0;
      bad_seen <= 1'b0;
      failed <= 1'b0;
      first_done <= 1'b0;
    end else begin
      if (job.start) begin
        active <= 1'b1;
        eos_seen <= 1'b0;
        bad_seen <= 1'b0;
        failed <= 1'b0;
        first_done <= 1'b0;
      end
      if (line_take && stream.eos) begin
        eos_seen <= 1'b1;
      end
      if (line_take && stream.bad && !stream.eos) begin
        bad_seen <= 1'b1;
      end
      if ((out_retire && !out_okay) || (expire && !expire_record)) begin
        failed <= 1'b1;
      end
      if (aw_fire && !aw_record) begin
        first_done <= 1'b1;
      end
    end
  end

  // Keep the timeout across a flush so late records still age out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timeout <= TIMEOUT_RESET;
    end else if (job.start) begin
      timeout <= job.cfg.timeout;
    end
  end

  assign halt = job.stop || bad_seen || failed || ecc_stop;

  // Accept lines, dropping them once the job cannot write
  assign stream.ready = halt || !active || (!data_full && !burst_full);
  assign line_take = stream.valid && stream.ready;
  assign line_keep = line_take && active && !halt && !stream.eos && !stream.bad;

  // Sum up the burst being assembled
  assign close_burst = (line_keep && stream.last)
      || (line_take && active && !halt && stream.eos && acc_count != '0);

  assign {stream_high, stream_low} = stream.sum;
  assign line_sum.high = acc_sum.high + stream_high;
  assign line_sum.low = acc_sum.low + SUM_LOW_W'(stream_low);

  always_comb begin
    closed.len   = acc_lines;
    closed.count = acc_count;
    closed.sum   = acc_sum;
    if (line_keep) begin
      closed.count = acc_count + 5'(stream.count);
      closed.sum   = line_sum;
    end else begin
      closed.len = acc_lines - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job.flush || job.start) begin
      acc_lines <= '0;
      acc_count <= '0;
      acc_sum   <= '0;
    end else if (close_burst) begin
      acc_lines <= '0;
      acc_count <= '0;
      acc_sum   <= '0;
    end else if (line_keep) begin
      acc_lines <= acc_lines + 1'b1;
      acc_count <= acc_count + 5'(stream.count);
      acc_sum   <= line_sum;
    end
  end

  ibs_out_ecc_fifo #(
      .WIDTH  ($bits(line_word_t)),
      .DEPTH  (DATA_DEPTH),
      .GROUP_W(GROUP_W)
  ) u_data (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (job.flush),
      .push         (line_keep),
      .wdata        ({stream.data, stream.strb, stream.runs[0], stream.offsets[0]}),
      .full         (data_full),
      .pop          (data_pop),
      .rdata        (data_head),
      .valid        (data_valid),
      .empty        (data_empty),
      .corrected    (data_corrected),
      .uncorrectable(data_uncorr),
      .bad_groups   (data_bad_groups)
  );

  ibs_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(BURST_DEPTH)
  ) u_bursts (
      .clk  (clk),
      .rst_n(rst_n && !job.flush),
      .push (close_burst),
      .wdata(closed),
      .pop  (burst_pop),
      .rdata(burst_head),
      .full (burst_full),
      .empty(burst_empty),
      .count(burst_fill)
  );

  // Choose the next AW, records first between bursts
  assign aw_free = !m_axi_wr_awvalid || m_axi_wr_awready;
  assign aw_fire = m_axi_wr_awvalid && m_axi_wr_awready;
  assign pending = m_axi_wr_awvalid;

  // Issue nothing while the tracker gives up a retired ID or once every ID is retired. A record's
  // AW is loaded with its first beat, only into an empty AW register, so that rec.ready does not
  // depend on AWREADY.
  always_comb begin
    load_record = 1'b0;
    load_output = 1'b0;
    if (!flushing && !sink && 32'(order_fill) + 32'(m_axi_wr_awvalid) < ORDER_DEPTH
        && 32'(outstanding) + 32'(pending) < WR_OUTSTANDING) begin
      if (rec.valid && !rec_open) begin
        load_record = !m_axi_wr_awvalid && !rec_full;
      end else if (aw_free && !burst_empty && active && !halt) begin
        load_output = 1'b1;
      end
    end
  end

  assign burst_pop = load_output;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_wr_awvalid <= 1'b0;
      rec_open <= 1'b0;
    end else begin
      if (load_record || load_output) begin
        m_axi_wr_awvalid <= 1'b1;
      end else if (aw_fire) begin
        m_axi_wr_awvalid <= 1'b0;
      end
      if (load_record && !rec.last) begin
        rec_open <= 1'b1;
      end else if (rec_take && rec.last) begin
        rec_open <= 1'b0;
      end
    end
  end

  // Buffer record beats from the AW on, so the next record's AW can go out while these beats
  // still wait for W. Back-to-back checkpoint bursts then keep W busy in every cycle.
  assign rec_take = load_record || (rec_open && rec.valid && !rec_full);

  ibs_fifo #(
      .WIDTH($bits(rec_beat_t)),
      .DEPTH(REC_DEPTH)
  ) u_rec_beats (
      .clk  (clk),
      .rst_n(rst_n),
      .push (rec_take),
      .wdata({rec.data, rec.strb, rec.last}),
      .pop  (rec_pop),
      .rdata(rec_head),
      .full (rec_full),
      .empty(rec_empty),
      .count(rec_fill)
  );

  always_ff @(posedge clk) begin
    if (load_record) begin
      aw_record <= 1'b1;
      m_axi_wr_awid <= AXI_ID_W'(cur_id);
      m_axi_wr_awaddr <= rec.addr;
      m_axi_wr_awlen <= 8'(rec.beats - 1'b1);
      aw_burst <= '0;
      aw_burst.len <= 2'(rec.beats - 1'b1);
    end else if (load_output) begin
      aw_record <= 1'b0;
      m_axi_wr_awid <= AXI_ID_W'(cur_id);
      m_axi_wr_awaddr <= next_addr;
      m_axi_wr_awlen <= 8'(burst_head.len);
      aw_burst <= burst_head;
    end
  end

  assign m_axi_wr_awsize  = AXSIZE_64B;
  assign m_axi_wr_awburst = AXBURST_INCR;
  assign m_axi_wr_awcache = AXCACHE_NORMAL;
  assign m_axi_wr_awprot  = AXPROT_DATA;

  // Step the output address one burst at a time
  always_ff @(posedge clk) begin
    if (job.start) begin
      next_addr <= job.cfg.out_addr
          + AXI_ADDR_W'(job.seed.out_count << (ENTRY_SHIFT_MIN + 32'(job.cfg.esz)));
    end else if (load_output) begin
      next_addr <= next_addr + AXI_ADDR_W'(BURST_BYTES);
    end
  end

  // Queue W work in AW order
  ibs_fifo #(
      .WIDTH($bits(order_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk  (clk),
      .rst_n(rst_n),
      .push (aw_fire),
      .wdata({aw_record, aw_burst.len}),
      .pop  (order_pop),
      .rdata(order_head),
      .full (order_full),
      .empty(order_empty),
      .count(order_fill)
  );

  // Feed W beats from the buffer or the record source
  always_comb begin
    up_valid = 1'b0;
    up_beat.data = data_head.data;
    up_beat.strb = data_head.strb;
    if (data_uncorr || ecc_stop) begin
      up_beat.strb = '0;
    end
    if (!order_empty) begin
      if (order_head.record) begin
        up_valid = !rec_empty;
        up_beat.data = rec_head.data;
        up_beat.strb = rec_head.strb;
      end else begin
        up_valid = data_valid;
      end
    end
  end

  assign up_last   = beat == order_head.len;
  assign up_ready  = !skid_valid;
  assign up_fire   = up_valid && up_ready;
  assign data_pop  = up_fire && !order_head.record;
  assign rec_pop   = up_fire && order_head.record;

  // A word that cannot be corrected is sent with no strobes, and so is every later beat of
  // the job, because its AW is already on the bus. Bursts issued before it still commit.
  assign ecc_hit = data_pop && data_uncorr && !ecc_stop && active;

  always_ff @(posedge clk) begin
    if (!rst_n || job.flush || job.start) begin
      ecc_stop <= 1'b0;
      commit_left <= '0;
    end else if (ecc_hit) begin
      ecc_stop <= 1'b1;
      commit_left <= outstanding - TRACK_W'(order_fill);
    end else if (retire && commit_left != '0) begin
      commit_left <= commit_left - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ecc_report <= 1'b0;
    end else begin
      ecc_report <= ecc_hit;
    end
  end

  always_ff @(posedge clk) begin
    ecc_run <= data_bad_groups[0] ? '1 : 32'(data_head.run);
    ecc_offset <= data_bad_groups[0] ? '1 : 32'(data_head.offset);
  end

  // Count corrected words on odd cycles, because the integrity checker counts into the same
  // event bit on even cycles
  assign corr_emit = now[0] && corr_owed != '0;
  assign corr_add  = data_pop && data_corrected && (corr_owed != '1 || corr_emit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corr_owed <= '0;
    end else begin
      corr_owed <= corr_owed + CORR_W'(corr_add) - CORR_W'(corr_emit);
    end
  end
  assign order_pop = up_fire && up_last;
  assign rec.ready = rec_take || sink;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= '0;
    end else if (up_fire) begin
      beat <= up_last ? 2'd0 : beat + 1'b1;
    end
  end

  // Hold W in a skid pair so the sources never see WREADY
  assign w_take = m_axi_wr_wvalid && m_axi_wr_wready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_wr_wvalid <= 1'b0;
      skid_valid <= 1'b0;
    end else if (skid_valid) begin
      if (w_take) begin
        skid_valid <= 1'b0;
      end
    end else if (up_fire) begin
      if (m_axi_wr_wvalid && !w_take) begin
        skid_valid <= 1'b1;
      end else begin
        m_axi_wr_wvalid <= 1'b1;
      end
    end else if (w_take) begin
      m_axi_wr_wvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_valid) begin
      if (w_take) begin
        m_axi_wr_wdata <= skid_beat.data;
        m_axi_wr_wstrb <= skid_beat.strb;
        m_axi_wr_wlast <= skid_last;
      end
    end else if (up_fire) begin
      if (m_axi_wr_wvalid && !w_take) begin
        skid_beat <= up_beat;
        skid_last <= up_last;
      end else begin
        m_axi_wr_wdata <= up_beat.data;
        m_axi_wr_wstrb <= up_beat.strb;
        m_axi_wr_wlast <= up_last;
      end
    end
  end

  // Take every B outside reset. BREADY follows rst_n directly so that a B in the
  // first cycle after reset is accepted and dropped as stray.
  assign m_axi_wr_bready = rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else begin
      b_valid <= m_axi_wr_bvalid;
    end
  end

  always_ff @(posedge clk) begin
    b_id   <= m_axi_wr_bid;
    b_resp <= m_axi_wr_bresp;
  end

  // Sort each B by its ID: the current ID's queue, a retired ID's late answer, or stray
  assign b_known = 32'(b_id) < WR_IDS && owed[WR_ID_W'(b_id)] != '0;
  assign b_current = b_valid && b_known && WR_ID_W'(b_id) == cur_id && !retired[cur_id];
  assign b_late = b_valid && b_known && retired[WR_ID_W'(b_id)];
  assign b_stray = b_valid && !b_current;

  ibs_wr_track #(
      .PAYLOAD_W($bits(commit_t))
  ) u_track (
      .clk             (clk),
      .rst_n           (rst_n),
      .now             (now),
      .timeout         (timeout),
      .push            (aw_fire),
      .push_payload    ({aw_record, aw_burst.count, aw_burst.sum}),
      .push_record     (aw_record),
      .b_valid         (b_current),
      .b_okay          (b_resp == RESP_OKAY),
      .aw_pending      (m_axi_wr_awvalid),
      .retire_valid    (retire),
      .retire_okay     (retire_okay),
      .retire_lost     (retire_lost),
      .retire_payload  (retire_payload),
      .timed_out       (expire),
      .timed_out_record(expire_record),
      .flushing        (flushing),
      .flush_done      (flush_done),
      .outstanding     (outstanding)
  );

  assign out_retire = retire && !retire_payload.record;
  assign out_okay   = retire_okay;
  assign rec_retire = retire && retire_payload.record;
  assign rec_okay   = retire_okay;

  // Count the bursts each ID still owes a B
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      for (int i = 0; i < WR_IDS; i++) begin
        owed[i] <= owed[i] + OWED_W'(aw_fire && m_axi_wr_awid == AXI_ID_W'(i))
            - OWED_W'((b_current || b_late) && b_id == AXI_ID_W'(i));
      end
    end
  end

  // Retire the current ID on a time-out and take it back once every burst on it is answered
  always_comb begin
    for (int i = 0; i < WR_IDS; i++) begin
      free_ids[i] = !retired[i] || (owed[i] == '0 && !(m_axi_wr_awvalid && cur_id == WR_ID_W'(i)));
    end
    free_id = '0;
    for (int i = WR_IDS - 1; i >= 0; i--) begin
      if (free_ids[i]) begin
        free_id = WR_ID_W'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retired <= '0;
      cur_id <= '0;
      sink <= 1'b0;
    end else begin
      for (int i = 0; i < WR_IDS; i++) begin
        if (retired[i] && owed[i] == '0 && !(flushing && cur_id == WR_ID_W'(i)) && !sink) begin
          retired[i] <= 1'b0;
        end
      end
      if (expire) begin
        retired[cur_id] <= 1'b1;
      end
      if (flush_done) begin
        cur_id <= free_id;
        sink <= sink || free_ids == '0;
      end
    end
  end

  assign job.wr_ids_retired = sink;

  // Feed the checkpoint commit queue
  assign ckpt_line   = line_keep;
  assign ckpt_close  = close_burst;
  assign ckpt_commit = out_retire && out_okay && !failed && active
      && !(ecc_stop && commit_left == '0);

  // Commit acknowledged bursts until the first failure
  part_sum_t retire_sum;
  logic [SUM_HALF_W-1:0] owed_high;
  logic owed_carry;
  logic [SUM_HALF_W-1:0] high_next;

  assign retire_sum = retire_payload.sum;
  assign high_next  = job.out_sum[CRC_W-1:SUM_HALF_W] + owed_high + SUM_HALF_W'(owed_carry);

  // The high word of out_sum lands a cycle after the low word. out_done and
  // wr_idle wait a cycle after the last commit, so they rise on the same edge.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job.out_count <= '0;
      job.out_sum   <= '0;
      owed_high     <= '0;
      owed_carry    <= 1'b0;
    end else if (job.start) begin
      job.out_count <= job.seed.out_count;
      job.out_sum   <= job.seed.out_sum;
      owed_high     <= '0;
      owed_carry    <= 1'b0;
    end else begin
      owed_high  <= '0;
      owed_carry <= 1'b0;
      if (ckpt_commit) begin
        job.out_count <= job.out_count + CNT_W'(retire_payload.count);
        {owed_carry, job.out_sum[SUM_HALF_W-1:0]} <= job.out_sum[SUM_HALF_W-1:0]
            + (SUM_HALF_W + 1)'(retire_sum.low[SUM_HALF_W-1:0]);
        owed_high <= retire_sum.high + SUM_HALF_W'(retire_sum.low[SUM_LOW_W-1:SUM_HALF_W]);
      end
      job.out_sum[CRC_W-1:SUM_HALF_W] <= high_next;
    end
  end

  // Add the pending high word for users that pair out_sum with out_count in the same cycle
  assign out_sum_settled = {high_next, job.out_sum[SUM_HALF_W-1:0]};

  // Count bursts that still owe an OKAY
  always_ff @(posedge clk) begin
    if (!rst_n || job.flush || job.start) begin
      open_bursts <= '0;
    end else begin
      open_bursts <= open_bursts + OPEN_W'(close_burst) - OPEN_W'(out_retire && out_okay);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job.flush) begin
      job.out_done <= 1'b0;
    end else begin
      job.out_done <= active && eos_seen && !bad_seen && !failed && !ecc_stop && open_bursts == '0
          && !out_retire;
    end
  end

  // Idle once every live write has answered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job.wr_idle <= 1'b0;
    end else begin
      job.wr_idle <= outstanding == '0 && !flushing && !m_axi_wr_awvalid && order_empty
          && rec_empty && !m_axi_wr_wvalid && !skid_valid && !retire
          && (!active || job.stop || job.out_done);
    end
  end

  // Record outcomes, failing records at once when no ID is left
  assign sink_done = sink && rec.valid && rec.last;
  assign rec.done  = rec_retire && rec_okay;
  assign rec.err   = (rec_retire && !rec_okay) || sink_done;

  // Report faults and events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.err <= '0;
      evt <= '0;
    end else begin
      err.err <= '0;
      if (out_retire && !out_okay && !retire_lost && active) begin
        err.err.valid <= 1'b1;
        err.err.unit  <= UNIT_WRITE;
        err.err.code  <= ERR_WR_RESP;
      end else if (expire && !expire_record && active) begin
        err.err.valid <= 1'b1;
        err.err.unit  <= UNIT_WRITE;
        err.err.code  <= ERR_WR_TIMEOUT;
      end else if (ecc_report) begin
        err.err.valid  <= 1'b1;
        err.err.unit   <= UNIT_WRITE;
        err.err.code   <= ERR_OUT_ECC;
        err.err.run    <= ecc_run;
        err.err.offset <= ecc_offset;
      end
      evt <= '0;
      evt.wr_err <= retire && !retire_okay && !retire_lost;
      evt.wr_timeout <= expire;
      evt.wr_stray <= b_stray;
      evt.first_aw <= aw_fire && !aw_record && !first_done && active;
      evt.out_corr <= corr_emit;
    end
  end

endmodule
