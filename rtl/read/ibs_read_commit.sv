// Burst completion and commit

module ibs_read_commit
  import ibs_pkg::*;
  import ibs_read_pkg::*;
#(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned TAGS = 256,
    parameter int unsigned AR_DEPTH = 4,
    localparam int unsigned TAG_SEL_W = $clog2(TAGS),
    localparam int unsigned AR_CNT_W = $clog2(AR_DEPTH + 1)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            start,
    input  logic                            stop,
    input  logic                            flush,
    input  logic            [    CNT_W-1:0] seed_count,
    input  logic            [    CRC_W-1:0] seed_sum,
    input  logic                            job_failed,
    input  logic                            info_we,
    input  logic            [TAG_IDX_W-1:0] info_waddr,
    input  logic            [INFO_CW_W-1:0] info_wdata,
    input  logic                            done_live,
    input  logic            [TAG_IDX_W-1:0] done_tag,
    input  outcome_e                        done_outcome,
    input  logic            [          1:0] done_attempt,
    input  logic                            done_pred_pending,
    input  logic                            commit_succ_valid,
    input  logic            [TAG_IDX_W-1:0] commit_succ,
    input  logic                            commit_succ_parked,
    input  logic                            commit_parked,
    input  logic                            zero_valid,
    input  logic            [   LEVELS-1:0] zero_run,
    input  logic            [  CHUNK_W-1:0] zero_chunk,
    output logic            [ AR_CNT_W-1:0] zero_count,
    output logic                            sum_re,
    output logic            [TAG_IDX_W-1:0] sum_raddr,
    input  partial_t                        sum_rdata,
    input  logic                            to_pending,
    input  logic            [TAG_IDX_W-1:0] to_tag,
    input  logic                            retry_taken,
    output logic                            commit_push,
    output logic                            retry_push,
    output logic                            commit_go,
    output logic            [TAG_SEL_W-1:0] commit_tag,
    output logic            [TAG_IDX_W-1:0] commit_early,
    output logic                            chain_valid,
    output logic                            retry_hold,
    output request_t                        retry_hold_req,
    output logic                            retry_empty,
    output logic            [TAG_IDX_W-1:0] retry_head,
    output logic                            look_timeout,
    output logic                            look_corr,
    output logic                            look_uncorr,
    output logic            [MAX_RUN_W-1:0] look_run,
    output logic            [RUN_LEN_W-1:0] look_offset,
    output logic            [    CNT_W-1:0] in_count,
    output logic            [    CRC_W-1:0] in_sum,
           ibs_chunk_if.rd                  chunk,
           ibs_arrive_if.rd                 arrive,
    output logic                            idle
);

  typedef enum logic [1:0] {
    LOOK_COMMIT  = 2'd0,
    LOOK_ZERO    = 2'd1,
    LOOK_RETRY   = 2'd2,
    LOOK_TIMEOUT = 2'd3
  } look_e;

  logic commit_pop;
  logic [TAG_IDX_W-1:0] commit_head;
  logic commit_empty;
  logic commit_drained;
  logic retry_pop;
  logic retry_drained;
  logic zero_pop;
  logic [LEVELS+CHUNK_W-1:0] zero_head;
  logic zero_empty;
  logic [TAG_IDX_W-1:0] chain_tag;
  logic retry_busy;

  logic l0_valid;
  look_e l0_kind;
  logic [TAG_IDX_W-1:0] l0_tag;
  logic l1_valid;
  logic l1_chain;
  look_e l1_kind;
  logic [TAG_IDX_W-1:0] l1_tag;
  logic [LEVELS+CHUNK_W-1:0] l1_zero;
  logic [INFO_CW_W-1:0] info_b_rdata;
  burst_info_t info_b_dec;
  logic info_b_corr;
  logic info_b_uncorr;
  logic l2_valid;
  logic l2_chain;
  look_e l2_kind;
  logic [TAG_IDX_W-1:0] l2_tag;
  logic [LEVELS+CHUNK_W-1:0] l2_zero;
  // The seed and first counted slot fields matter only on the beat path.
  /* verilator lint_off UNUSEDSIGNAL */
  burst_info_t l2_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic l2_corr;
  logic l2_uncorr;
  logic [2:0] l2_count;
  logic [CRC_W-1:0] l2_sum;

  // Keep a second copy of the ID table for the lookups
  ibs_ram_1r1w #(
      .WIDTH(INFO_CW_W),
      .DEPTH(TAGS)
  ) u_info_b (
      .clk  (clk),
      .we   (info_we),
      .waddr(TAG_SEL_W'(info_waddr)),
      .wdata(info_wdata),
      .re   (l0_valid),
      .raddr(TAG_SEL_W'(l0_tag)),
      .rdata(info_b_rdata)
  );

  // Queue finished attempts
  assign commit_push = done_live && done_outcome == OUT_OKAY &&
      (!done_pred_pending || (commit_go && commit_succ_valid && commit_succ == done_tag));
  assign retry_push = done_live && done_outcome == OUT_SLVERR && !stop &&
      done_attempt < 2'(RD_RETRIES);

  ibs_read_fifo #(
      .WIDTH(TAG_IDX_W),
      .DEPTH(TAGS)
  ) u_commit_q (
      .clk    (clk),
      .rst_n  (rst_n && !flush),
      .push   (commit_push),
      .wdata  (done_tag),
      .pop    (commit_pop),
      .rdata  (commit_head),
      .empty  (commit_empty),
      .drained(commit_drained)
  );

  ibs_read_fifo #(
      .WIDTH(TAG_IDX_W),
      .DEPTH(TAGS)
  ) u_retry_q (
      .clk    (clk),
      .rst_n  (rst_n && !flush),
      .push   (retry_push),
      .wdata  (done_tag),
      .pop    (retry_pop),
      .rdata  (retry_head),
      .empty  (retry_empty),
      .drained(retry_drained)
  );

  // Unused FIFO status outputs are left open.
  /* verilator lint_off PINCONNECTEMPTY */
  ibs_fifo #(
      .WIDTH(LEVELS + CHUNK_W),
      .DEPTH(AR_DEPTH)
  ) u_zero_q (
      .clk  (clk),
      .rst_n(rst_n && !flush),
      .push (zero_valid && !flush),
      .wdata({zero_run, zero_chunk}),
      .pop  (zero_pop),
      .rdata(zero_head),
      .full (),
      .empty(zero_empty),
      .count(zero_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Look up one tag per cycle for a commit, retry or timeout report
  assign retry_busy = retry_hold || (l1_valid && l1_kind == LOOK_RETRY) ||
      (l2_valid && l2_kind == LOOK_RETRY);

  always_comb begin
    l0_valid = 1'b1;
    l0_kind = LOOK_COMMIT;
    l0_tag = commit_head;
    commit_pop = 1'b0;
    retry_pop = 1'b0;
    zero_pop = 1'b0;
    if (chain_valid) begin
      l0_tag = chain_tag;
    end else if (to_pending) begin
      l0_kind = LOOK_TIMEOUT;
      l0_tag  = to_tag;
    end else if (!retry_empty && !retry_busy && !stop) begin
      l0_kind   = LOOK_RETRY;
      l0_tag    = retry_head;
      retry_pop = 1'b1;
    end else if (!zero_empty) begin
      l0_kind  = LOOK_ZERO;
      zero_pop = 1'b1;
    end else if (!commit_empty) begin
      commit_pop = 1'b1;
    end else begin
      l0_valid = 1'b0;
    end
    if (flush) begin
      l0_valid = 1'b0;
    end
    if (stop && !retry_empty) begin
      retry_pop = 1'b1;
    end
  end

  assign sum_re = l0_valid && l0_kind == LOOK_COMMIT;
  assign sum_raddr = l0_tag;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      l1_valid <= 1'b0;
      l2_valid <= 1'b0;
    end else begin
      l1_valid <= l0_valid;
      l2_valid <= l1_valid;
    end
  end

  always_ff @(posedge clk) begin
    l1_chain <= chain_valid;
    l1_kind  <= l0_kind;
    l1_tag   <= l0_tag;
    l1_zero  <= zero_head;
  end

  ibs_secded_dec #(
      .DATA_W(INFO_W)
  ) u_info_b_dec (
      .cw           (info_b_rdata),
      .data         (info_b_dec),
      .corrected    (info_b_corr),
      .uncorrectable(info_b_uncorr)
  );

  always_ff @(posedge clk) begin
    l2_chain <= l1_chain;
    l2_kind <= l1_kind;
    l2_tag <= l1_tag;
    l2_zero <= l1_zero;
    l2_info <= info_b_dec;
    l2_corr <= info_b_corr && l1_kind != LOOK_ZERO;
    l2_uncorr <= (info_b_uncorr && l1_kind != LOOK_ZERO) || (l1_kind == LOOK_COMMIT && ^sum_rdata);
    l2_count <= sum_rdata.count;
    l2_sum <= sum_rdata.sum;
  end

  assign commit_tag = TAG_SEL_W'(l2_tag);
  assign commit_early = l1_tag;
  // Commit nothing once the job has failed. A chunk issued after its
  // predecessor failed for good is not chained, and would otherwise be shown
  // to staging out of order. A chained chunk must still be parked, because
  // the mark that chained it is kept at the predecessor's tag, which a failed
  // or dropped predecessor may have passed on to another burst.
  assign commit_go  = l2_valid && l2_kind == LOOK_COMMIT && !l2_uncorr && !job_failed &&
      (!l2_chain || commit_parked);

  // Add a committed chunk to the job totals and show it to staging
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_count <= '0;
      in_sum   <= '0;
    end else if (start) begin
      in_count <= seed_count;
      in_sum   <= seed_sum;
    end else if (commit_go) begin
      in_count <= in_count + CNT_W'(l2_count);
      in_sum   <= in_sum + l2_sum;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chunk.valid <= 1'b0;
    end else begin
      chunk.valid <= (commit_go && !l2_info.seed_only) || (l2_valid && l2_kind == LOOK_ZERO);
    end
  end

  always_ff @(posedge clk) begin
    if (l2_kind == LOOK_ZERO) begin
      chunk.run    <= l2_zero[CHUNK_W+:LEVELS];
      chunk.half   <= 1'b0;
      chunk.first  <= 2'd0;
      chunk.count  <= 3'd0;
      chunk.last   <= 1'b1;
      chunk.number <= l2_zero[CHUNK_W-1:0];
    end else begin
      chunk.run    <= LEVELS'(l2_info.run);
      chunk.half   <= l2_info.half;
      chunk.first  <= l2_info.first;
      chunk.count  <= l2_info.limit - {1'b0, l2_info.first};
      chunk.last   <= l2_info.last;
      chunk.number <= l2_info.offset[RUN_LEN_W-1:2];
    end
  end

  // Report the new counted prefix of every chunk that adds entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrive.valid <= 1'b0;
    end else begin
      arrive.valid <= commit_go && l2_info.count_from < l2_info.limit;
    end
  end

  always_ff @(posedge clk) begin
    arrive.run   <= LEVELS'(l2_info.run);
    arrive.count <= {l2_info.offset[RUN_LEN_W-1:2], 2'd0} + RUN_LEN_W'(l2_info.limit);
  end

  // Hand on a successor that finished while waiting
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      chain_valid <= 1'b0;
    end else if (commit_go && commit_succ_valid && commit_succ_parked) begin
      chain_valid <= 1'b1;
    end else if (chain_valid) begin
      chain_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    chain_tag <= commit_succ;
  end

  // Hold a retry until an ARID is free
  always_ff @(posedge clk) begin
    if (!rst_n || flush || stop) begin
      retry_hold <= 1'b0;
    end else if (l2_valid && l2_kind == LOOK_RETRY && !l2_uncorr) begin
      retry_hold <= 1'b1;
    end else if (retry_taken) begin
      retry_hold <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (l2_valid && l2_kind == LOOK_RETRY) begin
      retry_hold_req <= {l2_tag, l2_info.line, l2_info.len};
    end
  end


  // Report lookups for errors and counters
  assign look_timeout = l2_valid && l2_kind == LOOK_TIMEOUT && !l2_uncorr;
  assign look_corr = l2_valid && l2_corr;
  assign look_uncorr = l2_valid && l2_uncorr && l2_kind != LOOK_ZERO;
  assign look_run = l2_info.run;
  assign look_offset = l2_info.offset;

  assign idle = commit_drained && retry_drained && zero_empty && !l1_valid && !l2_valid &&
      !chain_valid && !retry_hold;

endmodule
