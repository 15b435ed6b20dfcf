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
  localparam int unsigned TRACK_W = $clog2(WR_OUTSTANDING) + 1;
  localparam int unsigned OPEN_W = 10;
  localparam int unsigned BURST_BYTES = 4 * BEAT_BYTES;
  localparam int unsigned ENTRY_SHIFT_MIN = 4;
  localparam int unsigned SUM_HALF_W = CRC_W / 2;
  localparam int unsigned SUM_LOW_W = SUM_HALF_W + 2;
  localparam int unsigned GROUP_W = 128;
  localparam int unsigned CORR_W = 3;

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

  // Bursts keep the run and offset of their first entry for a fault report. These fields
  // sit above the others, so the length, count and sum keep their bit positions.
  typedef struct packed {
    logic [MAX_RUN_W-1:0] run;
    logic [RUN_LEN_W-1:0] offset;
    logic [1:0] len;
    logic [4:0] count;
    part_sum_t sum;
  } burst_t;

  typedef struct packed {
    logic [MAX_RUN_W-1:0] run;
    logic [RUN_LEN_W-1:0] offset;
    logic record;
    logic [4:0] count;
    part_sum_t sum;
  } commit_t;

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
  logic [MAX_RUN_W-1:0] acc_run;
  logic [RUN_LEN_W-1:0] acc_offset;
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
  logic aw_room;
  logic rec_waiting;
  logic load_record;
  logic load_output;
  logic [AXI_ADDR_W-1:0] rec_addr;
  logic [1:0] rec_len;

  // Data channel
  logic order_empty;
  logic [$clog2(ORDER_DEPTH+1)-1:0] order_fill;
  logic rec_pop;
  logic rec_empty;
  logic [AXI_DATA_W-1:0] rec_data;
  logic [AXI_STRB_W-1:0] rec_strb;
  logic w_busy;

  // Response channel
  logic retire;
  logic retire_okay;
  logic retire_lost;
  commit_t aw_payload;
  commit_t head_payload;
  logic out_retire;
  logic out_okay;
  logic rec_retire;
  logic expire;
  logic expire_record;
  logic flushing;
  logic [TRACK_W-1:0] outstanding;
  logic b_stray;
  logic [WR_ID_W-1:0] cur_id;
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

  // Follow the job's timeout, which changes only at a descriptor fetch while no write is live
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timeout <= TIMEOUT_RESET;
    end else begin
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
    closed.len = acc_lines;
    closed.count = acc_count;
    closed.sum = acc_sum;
    closed.run = acc_lines == '0 ? stream.runs[0] : acc_run;
    closed.offset = acc_lines == '0 ? stream.offsets[0] : acc_offset;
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

  // Keep the first entry of the open burst
  always_ff @(posedge clk) begin
    if (line_keep && acc_lines == '0) begin
      acc_run <= stream.runs[0];
      acc_offset <= stream.offsets[0];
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

  // Issue nothing while the tracker gives up a retired ID or once every ID is retired
  assign aw_room = !flushing && !sink && 32'(order_fill) + 32'(m_axi_wr_awvalid) < ORDER_DEPTH
      && 32'(outstanding) + 32'(m_axi_wr_awvalid) < WR_OUTSTANDING;
  assign load_output = aw_room && !rec_waiting && aw_free && !burst_empty && active && !halt;
  assign burst_pop = load_output;

  // A record's AW is loaded with its first beat and only into an empty AW register, so that
  // rec.ready does not depend on AWREADY
  ibs_wr_record u_record (
      .clk        (clk),
      .rst_n      (rst_n),
      .rec        (rec),
      .aw_open    (aw_room && !m_axi_wr_awvalid),
      .sink       (sink),
      .beat_pop   (rec_pop),
      .retire     (rec_retire),
      .retire_okay(retire_okay),
      .waiting    (rec_waiting),
      .load       (load_record),
      .aw_addr    (rec_addr),
      .aw_len     (rec_len),
      .empty      (rec_empty),
      .head_data  (rec_data),
      .head_strb  (rec_strb)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_wr_awvalid <= 1'b0;
    end else if (load_record || load_output) begin
      m_axi_wr_awvalid <= 1'b1;
    end else if (aw_fire) begin
      m_axi_wr_awvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load_record) begin
      aw_record <= 1'b1;
      m_axi_wr_awid <= AXI_ID_W'(cur_id);
      m_axi_wr_awaddr <= rec_addr;
      m_axi_wr_awlen <= 8'(rec_len);
      aw_burst <= '0;
      aw_burst.len <= rec_len;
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

  // Hand the tracker what it returns at the B, with no entry for a record
  always_comb begin
    aw_payload.record = aw_record;
    aw_payload.count = aw_burst.count;
    aw_payload.sum = aw_burst.sum;
    aw_payload.run = aw_burst.run;
    aw_payload.offset = aw_burst.offset;
  end

  // Send W beats in AW order
  ibs_wr_beats #(
      .ORDER_DEPTH(ORDER_DEPTH)
  ) u_beats (
      .clk            (clk),
      .rst_n          (rst_n),
      .aw_fire        (aw_fire),
      .aw_record      (aw_record),
      .aw_len         (aw_burst.len),
      .data_valid     (data_valid),
      .data_data      (data_head.data),
      .data_strb      (data_head.strb),
      .data_blank     (data_uncorr || ecc_stop),
      .data_pop       (data_pop),
      .rec_valid      (!rec_empty),
      .rec_data       (rec_data),
      .rec_strb       (rec_strb),
      .rec_pop        (rec_pop),
      .order_fill     (order_fill),
      .order_empty    (order_empty),
      .busy           (w_busy),
      .m_axi_wr_wdata (m_axi_wr_wdata),
      .m_axi_wr_wstrb (m_axi_wr_wstrb),
      .m_axi_wr_wlast (m_axi_wr_wlast),
      .m_axi_wr_wvalid(m_axi_wr_wvalid),
      .m_axi_wr_wready(m_axi_wr_wready)
  );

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

  // Take every B outside reset. BREADY is rst_n registered, so it stays low in the
  // first cycle out of reset and the response unit counts only handshakes.
  always_ff @(posedge clk) m_axi_wr_bready <= rst_n;

  ibs_wr_response #(
      .PAYLOAD_W($bits(commit_t))
  ) u_response (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .timeout      (timeout),
      .aw_fire      (aw_fire),
      .aw_pending   (m_axi_wr_awvalid),
      .aw_id        (m_axi_wr_awid),
      .aw_record    (aw_record),
      .aw_payload   (aw_payload),
      .bid          (m_axi_wr_bid),
      .bresp        (m_axi_wr_bresp),
      .bvalid       (m_axi_wr_bvalid && m_axi_wr_bready),
      .cur_id       (cur_id),
      .sink         (sink),
      .retire       (retire),
      .retire_okay  (retire_okay),
      .retire_lost  (retire_lost),
      .head_payload (head_payload),
      .expire       (expire),
      .expire_record(expire_record),
      .flushing     (flushing),
      .outstanding  (outstanding),
      .b_stray      (b_stray)
  );

  assign out_retire = retire && !head_payload.record;
  assign out_okay = retire_okay;
  assign rec_retire = retire && head_payload.record;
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

  assign retire_sum = head_payload.sum;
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
        job.out_count <= job.out_count + CNT_W'(head_payload.count);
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
          && rec_empty && !w_busy && !retire
          && (!active || job.stop || job.out_done);
    end
  end

  // Report faults and events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.err <= '0;
      evt <= '0;
    end else begin
      err.err <= '0;
      if (out_retire && !out_okay && !retire_lost && active) begin
        err.err.valid  <= 1'b1;
        err.err.unit   <= UNIT_WRITE;
        err.err.code   <= ERR_WR_RESP;
        err.err.run    <= 32'(head_payload.run);
        err.err.offset <= 32'(head_payload.offset);
      end else if (expire && !expire_record && active) begin
        err.err.valid  <= 1'b1;
        err.err.unit   <= UNIT_WRITE;
        err.err.code   <= ERR_WR_TIMEOUT;
        err.err.run    <= 32'(head_payload.run);
        err.err.offset <= 32'(head_payload.offset);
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
