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

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } beat_t;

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
    logic [4:0] count;
    part_sum_t  sum;
  } commit_t;

  typedef struct packed {
    logic record;
    logic [1:0] len;
  } order_t;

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
  beat_t data_head;
  logic burst_full;
  logic burst_empty;
  logic burst_pop;
  burst_t burst_head;

  // Address channel
  logic aw_free;
  logic aw_fire;
  logic aw_record;
  burst_t aw_burst;
  logic rec_issued;
  logic load_record;
  logic load_output;
  logic order_empty;
  logic [$clog2(ORDER_DEPTH+1)-1:0] order_fill;
  order_t order_head;
  logic order_pop;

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
  logic out_retire;
  logic out_okay;
  commit_t out_payload;
  // Records carry no payload to commit
  /* verilator lint_off UNUSEDSIGNAL */
  logic rec_payload;
  /* verilator lint_on UNUSEDSIGNAL */
  logic out_stray;
  logic out_expire;
  logic [TRACK_W-1:0] out_outstanding;
  logic [TRACK_W-1:0] out_live;
  logic rec_retire;
  logic rec_okay;
  logic rec_stray;
  logic rec_expire;
  logic [TRACK_W-1:0] rec_outstanding;
  logic [TRACK_W-1:0] rec_live;
  logic other_stray;
  logic out_pending;
  logic rec_pending;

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
      if ((out_retire && !out_okay) || out_expire) begin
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

  assign halt = job.stop || bad_seen || failed;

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

  ibs_out_ram_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(DATA_DEPTH)
  ) u_data (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(job.flush),
      .push (line_keep),
      .wdata({stream.data, stream.strb}),
      .full (data_full),
      .pop  (data_pop),
      .rdata(data_head),
      .valid(data_valid),
      .empty(data_empty)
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
  assign out_pending = m_axi_wr_awvalid && !aw_record;
  assign rec_pending = m_axi_wr_awvalid && aw_record;

  always_comb begin
    load_record = 1'b0;
    load_output = 1'b0;
    if (aw_free && 32'(order_fill) + 32'(m_axi_wr_awvalid) < ORDER_DEPTH) begin
      if (rec.valid && !rec_issued
          && 32'(rec_outstanding) + 32'(rec_pending) < WR_OUTSTANDING) begin
        load_record = 1'b1;
      end else if (!burst_empty && active && !halt
          && 32'(out_outstanding) + 32'(out_pending) < WR_OUTSTANDING) begin
        load_output = 1'b1;
      end
    end
  end

  assign burst_pop = load_output;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_wr_awvalid <= 1'b0;
      rec_issued <= 1'b0;
    end else begin
      if (load_record || load_output) begin
        m_axi_wr_awvalid <= 1'b1;
      end else if (aw_fire) begin
        m_axi_wr_awvalid <= 1'b0;
      end
      if (load_record) begin
        rec_issued <= 1'b1;
      end else if (rec.valid && rec.ready && up_last) begin
        rec_issued <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_record) begin
      aw_record <= 1'b1;
      m_axi_wr_awid <= AWID_RECORD;
      m_axi_wr_awaddr <= rec.addr;
      m_axi_wr_awlen <= 8'(rec.beats - 1'b1);
      aw_burst <= '0;
      aw_burst.len <= 2'(rec.beats - 1'b1);
    end else if (load_output) begin
      aw_record <= 1'b0;
      m_axi_wr_awid <= AWID_OUTPUT;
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
    if (!order_empty) begin
      if (order_head.record) begin
        up_valid = rec.valid;
        up_beat.data = rec.data;
        up_beat.strb = rec.strb;
      end else begin
        up_valid = data_valid;
      end
    end
  end

  assign up_last   = beat == order_head.len;
  assign up_ready  = !skid_valid;
  assign up_fire   = up_valid && up_ready;
  assign data_pop  = up_fire && !order_head.record;
  assign order_pop = up_fire && up_last;
  assign rec.ready = !order_empty && order_head.record && up_ready;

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

  assign other_stray = b_valid && b_id != AWID_OUTPUT && b_id != AWID_RECORD;

  ibs_wr_track #(
      .PAYLOAD_W($bits(commit_t)),
      .PHASE(1'b0)
  ) u_out_track (
      .clk           (clk),
      .rst_n         (rst_n),
      .now           (now),
      .timeout       (timeout),
      .push          (aw_fire && !aw_record),
      .push_payload  ({aw_burst.count, aw_burst.sum}),
      .b_valid       (b_valid && b_id == AWID_OUTPUT),
      .b_okay        (b_resp == RESP_OKAY),
      .retire_valid  (out_retire),
      .retire_okay   (out_okay),
      .retire_payload(out_payload),
      .stray         (out_stray),
      .timed_out     (out_expire),
      .outstanding   (out_outstanding),
      .live          (out_live)
  );

  ibs_wr_track #(
      .PAYLOAD_W(1),
      .PHASE(1'b1)
  ) u_rec_track (
      .clk           (clk),
      .rst_n         (rst_n),
      .now           (now),
      .timeout       (timeout),
      .push          (aw_fire && aw_record),
      .push_payload  (1'b0),
      .b_valid       (b_valid && b_id == AWID_RECORD),
      .b_okay        (b_resp == RESP_OKAY),
      .retire_valid  (rec_retire),
      .retire_okay   (rec_okay),
      .retire_payload(rec_payload),
      .stray         (rec_stray),
      .timed_out     (rec_expire),
      .outstanding   (rec_outstanding),
      .live          (rec_live)
  );

  // Feed the checkpoint commit queue
  assign ckpt_line   = line_keep;
  assign ckpt_close  = close_burst;
  assign ckpt_commit = out_retire && out_okay && !failed && active;

  // Commit acknowledged bursts until the first failure
  part_sum_t retire_sum;
  logic [SUM_HALF_W-1:0] owed_high;
  logic owed_carry;
  logic [SUM_HALF_W-1:0] high_next;

  assign retire_sum = out_payload.sum;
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
        job.out_count <= job.out_count + CNT_W'(out_payload.count);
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
      job.out_done <= active && eos_seen && !bad_seen && !failed && open_bursts == '0
          && !out_retire;
    end
  end

  // Idle once every live write has answered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job.wr_idle <= 1'b0;
    end else begin
      job.wr_idle <= out_live == '0 && rec_live == '0 && !m_axi_wr_awvalid && order_empty
          && !m_axi_wr_wvalid && !skid_valid && !out_retire
          && (!active || job.stop || job.out_done);
    end
  end

  // Record outcomes
  assign rec.done = rec_retire && rec_okay;
  assign rec.err  = (rec_retire && !rec_okay) || rec_expire;

  // Report faults and events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.err <= '0;
      evt <= '0;
    end else begin
      err.err <= '0;
      if (out_retire && !out_okay && active) begin
        err.err.valid <= 1'b1;
        err.err.unit  <= UNIT_WRITE;
        err.err.code  <= ERR_WR_RESP;
      end else if (out_expire && active) begin
        err.err.valid <= 1'b1;
        err.err.unit  <= UNIT_WRITE;
        err.err.code  <= ERR_WR_TIMEOUT;
      end
      evt <= '0;
      evt.wr_err <= (out_retire && !out_okay) || (rec_retire && !rec_okay);
      evt.wr_timeout <= out_expire || rec_expire;
      evt.wr_stray <= out_stray || rec_stray || other_stray;
      evt.first_aw <= aw_fire && !aw_record && !first_done && active;
    end
  end

endmodule
