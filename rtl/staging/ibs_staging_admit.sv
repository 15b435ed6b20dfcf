// Staging admission count and request order

module ibs_staging_admit #(
    parameter  int unsigned LEVELS = 12,
    parameter  int unsigned LINES  = 32768,
    parameter  int unsigned E_LINES = 9824,
    localparam int unsigned COUNT_W  = $clog2(LINES) + 2
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    start,
    input  logic                    flush,
    input  logic                    enable,
    input  logic [             1:0] esz,
    input  logic [            12:0] num_runs,
    input  logic                    free_valid,
    input  logic [      LEVELS-1:0] free_run,
    input  logic                    free_half,
    input  logic                    free_last,
    input  logic [             2:0] free_left,
    input  logic [             2:0] free_credited,
    input  logic                    credit_valid,
    input  logic                    first_valid,
    input  logic [      LEVELS-1:0] first_run,
    input  logic [             2:0] first_count,
    input  logic                    first_last,
           ibs_refill_if.stg        refill,
    output logic [       COUNT_W-1:0] admit_count,
    output logic                    admit_event,
    output logic                    at_limit,
    output logic                    overflow,
    output logic                    idle
);
  import ibs_pkg::*;

  localparam int unsigned RUNS = 2 ** LEVELS;
  localparam int unsigned TIME_W = 16;
  // Requests raised within one read latency go ahead of older ones
  localparam int unsigned FRESH_CYCLES = 512;
  localparam int unsigned OLD_CLASSES = 3;
  localparam int unsigned PROMOTE_DEPTH = 8;

  typedef logic [LEVELS-1:0] run_t;

  typedef enum logic [1:0] {
    EV_FREE  = 2'd0,
    EV_DROP  = 2'd1,
    EV_FIRST = 2'd2,
    EV_ADMIT = 2'd3
  } event_e;

  // Per-run account: chunks admitted and not yet freed (h, stored as h ^ 1 so that the sweep
  // leaves every run holding its first chunk), and whether the run's last chunk is freed
  typedef struct packed {
    logic done;
    logic [1:0] held_x;
  } account_t;

  typedef struct packed {
    run_t run;
    logic half;
  } request_t;

  typedef struct packed {
    run_t run;
    logic half;
    logic [2:0] left;
    logic [TIME_W-1:0] stamp;
  } fresh_t;

  typedef struct packed {
    run_t run;
    logic [2:0] count;
    logic last;
  } first_t;

  // Charge of a run in chunks of L lines
  function automatic logic [2:0] charge(logic done, logic [1:0] held);
    return done ? {1'b0, held} : (held == 2'd0 ? 3'd1 : {1'b0, held});
  endfunction

  // Clear the account table after reset and flush
  logic sweeping;
  run_t sweep_addr;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      sweeping   <= 1'b1;
      sweep_addr <= '0;
    end else if (sweeping) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (&sweep_addr) begin
        sweeping <= 1'b0;
      end
    end
  end

  logic [TIME_W-1:0] now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  // Queue first-chunk events and drops until the engine takes them. Neither can be held back,
  // and both come in bursts (first chunks at job start, drops as short runs end), so each queue
  // holds one event per run. A run has one first chunk per job and at most one dropped request
  // outstanding.
  logic first_pop;
  logic first_empty;
  logic first_full;
  first_t first_head;
  logic drop_pop;
  logic drop_empty;
  logic drop_full;
  run_t drop_head;
  logic queue_rst_n;

  assign queue_rst_n = rst_n && !start && !flush;

  /* verilator lint_off PINCONNECTEMPTY */
  ibs_ram_fifo #(
      .WIDTH($bits(first_t)),
      .DEPTH(RUNS)
  ) u_first (
      .clk    (clk),
      .rst_n  (queue_rst_n),
      .push   (first_valid && enable),
      .wdata  ({first_run, first_count, first_last}),
      .pop    (first_pop),
      .rdata  (first_head),
      .full   (first_full),
      .empty  (first_empty),
      .drained()
  );

  ibs_ram_fifo #(
      .WIDTH(LEVELS),
      .DEPTH(RUNS)
  ) u_drop (
      .clk    (clk),
      .rst_n  (queue_rst_n),
      .push   (refill.drop_valid && enable),
      .wdata  (refill.drop_run),
      .pop    (drop_pop),
      .rdata  (drop_head),
      .full   (drop_full),
      .empty  (drop_empty),
      .drained()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Waiting requests: one fresh queue, then older ones by staged keys (0 or 1, 2, 3 or 4)
  logic fresh_push;
  fresh_t fresh_in;
  logic fresh_pop;
  fresh_t fresh_head;
  logic fresh_empty;
  logic fresh_aged;
  logic move;
  logic [1:0] move_class;
  logic [OLD_CLASSES-1:0] old_pop;
  request_t [OLD_CLASSES-1:0] old_head;
  logic [OLD_CLASSES-1:0] old_empty;

  /* verilator lint_off PINCONNECTEMPTY */
  ibs_ram_fifo #(
      .WIDTH($bits(fresh_t)),
      .DEPTH(RUNS)
  ) u_fresh (
      .clk    (clk),
      .rst_n  (queue_rst_n),
      .push   (fresh_push),
      .wdata  (fresh_in),
      .pop    (fresh_pop),
      .rdata  (fresh_head),
      .full   (),
      .empty  (fresh_empty),
      .drained()
  );

  for (genvar c = 0; c < OLD_CLASSES; c++) begin : g_old
    ibs_ram_fifo #(
        .WIDTH($bits(request_t)),
        .DEPTH(RUNS)
    ) u_old (
        .clk    (clk),
        .rst_n  (queue_rst_n),
        .push   (move && move_class == 2'(c)),
        .wdata  ({fresh_head.run, fresh_head.half}),
        .pop    (old_pop[c]),
        .rdata  (old_head[c]),
        .full   (),
        .empty  (old_empty[c]),
        .drained()
    );
  end
  /* verilator lint_on PINCONNECTEMPTY */

  assign fresh_aged = !fresh_empty && 32'(now - fresh_head.stamp) >= FRESH_CYCLES;

  always_comb begin
    case (fresh_head.left)
      3'd0, 3'd1: move_class = 2'd0;
      3'd2: move_class = 2'd1;
      default: move_class = 2'd2;
    endcase
  end

  // Pick the admission candidate: the oldest fresh request, then the old classes in order
  logic cand_valid;
  request_t cand;
  logic [OLD_CLASSES:0] cand_from;

  always_comb begin
    cand_valid = 1'b0;
    cand = '0;
    cand_from = '0;
    if (!fresh_empty) begin
      cand_valid = 1'b1;
      cand = {fresh_head.run, fresh_head.half};
      cand_from[OLD_CLASSES] = 1'b1;
    end else begin
      for (int c = OLD_CLASSES - 1; c >= 0; c--) begin
        if (!old_empty[c]) begin
          cand_valid = 1'b1;
          cand = old_head[c];
          cand_from = '0;
          cand_from[c] = 1'b1;
        end
      end
    end
  end

  // Engine stage 0: one event per cycle, a free first because it cannot wait
  logic [COUNT_W-1:0] a_count;
  logic [COUNT_W-1:0] line_unit;
  logic room;
  logic e0_valid;
  event_e e0_kind;
  run_t e0_run;
  logic sel_drop;
  logic sel_first;
  logic sel_admit;

  // A request raised at stage 2 reaches the fresh queue's head about four cycles later. Until
  // then the older queues are admitted only with room left for it, so that they do not take the
  // lines its own free gave back.
  localparam int unsigned RAISE_WINDOW = 4;
  logic [RAISE_WINDOW-1:0] raise_pending;
  logic [COUNT_W-1:0] pending_lines;
  logic old_blocked;

  always_comb begin
    pending_lines = '0;
    for (int unsigned i = 0; i < RAISE_WINDOW; i++) begin
      pending_lines = pending_lines + (COUNT_W'(raise_pending[i]) << esz);
    end
  end

  assign line_unit = COUNT_W'(1) << esz;
  assign room = a_count + line_unit <= COUNT_W'(LINES);
  assign old_blocked = fresh_empty && a_count + line_unit + pending_lines > COUNT_W'(LINES);
  assign sel_drop = enable && !free_valid && !drop_empty;
  assign sel_first = enable && !free_valid && drop_empty && !first_empty;
  assign sel_admit = enable && !free_valid && drop_empty && first_empty && cand_valid && room &&
      !sweeping && !old_blocked;
  assign e0_valid = (enable && free_valid) || sel_drop || sel_first || sel_admit;
  assign drop_pop = sel_drop;
  assign first_pop = sel_first;
  assign fresh_pop = (sel_admit && cand_from[OLD_CLASSES]) || move;
  assign old_pop = sel_admit ? cand_from[OLD_CLASSES-1:0] : '0;
  assign move = fresh_aged && !(sel_admit && cand_from[OLD_CLASSES]);

  always_comb begin
    e0_kind = EV_FREE;
    e0_run = free_run;
    if (sel_drop) begin
      e0_kind = EV_DROP;
      e0_run = drop_head;
    end else if (sel_first) begin
      e0_kind = EV_FIRST;
      e0_run = first_head.run;
    end else if (sel_admit) begin
      e0_kind = EV_ADMIT;
      e0_run = cand.run;
    end
  end

  // Stage 1: the account table is read
  logic e1_valid;
  event_e e1_kind;
  run_t e1_run;
  logic e1_half;
  logic e1_last;
  logic [2:0] e1_left;
  logic [2:0] e1_credited;
  logic e2_valid;
  event_e e2_kind;
  run_t e2_run;
  logic e2_half;
  logic e2_last;
  logic [2:0] e2_left;
  logic [2:0] e2_credited;
  account_t acct_rdata;
  account_t e2_acct;
  account_t e2_next;
  logic w1_valid;
  run_t w1_run;
  account_t w1_acct;
  logic w2_valid;
  run_t w2_run;
  account_t w2_acct;

  always_ff @(posedge clk) begin
    if (!rst_n || start || flush) begin
      e1_valid <= 1'b0;
      e2_valid <= 1'b0;
    end else begin
      e1_valid <= e0_valid;
      e2_valid <= e1_valid;
    end
  end

  always_ff @(posedge clk) begin
    e1_kind <= e0_kind;
    e1_run <= e0_run;
    e1_half <= sel_admit ? cand.half : sel_first ? 1'b1 : free_half;
    e1_last <= sel_first ? first_head.last : free_last;
    e1_left <= sel_first ? first_head.count : free_left;
    e1_credited <= e0_kind == EV_FREE ? free_credited : 3'd0;
    e2_kind <= e1_kind;
    e2_run <= e1_run;
    e2_half <= e1_half;
    e2_last <= e1_last;
    e2_left <= e1_left;
    e2_credited <= e1_credited;
  end

  ibs_staging_table #(
      .WIDTH ($bits(account_t)),
      .LEVELS(LEVELS)
  ) u_account (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .sweep_addr(sweep_addr),
      .we        (e2_valid),
      .waddr     (e2_run),
      .wdata     (e2_next),
      .re        (e0_valid),
      .raddr     (e0_run),
      .rdata     (acct_rdata)
  );

  // Stage 2: the two writes still on their way to the table are forwarded, the newer first
  always_comb begin
    e2_acct = acct_rdata;
    if (w2_valid && w2_run == e2_run) begin
      e2_acct = w2_acct;
    end
    if (w1_valid && w1_run == e2_run) begin
      e2_acct = w1_acct;
    end
  end

  logic [1:0] held_before;
  logic [1:0] held_after;
  logic done_after;
  logic raise_urgent;
  logic raise_normal;
  logic raise_promote;
  logic admitted;
  logic [2:0] charge_before;
  logic [2:0] charge_after;

  always_comb begin
    held_before = e2_acct.held_x ^ 2'b01;
    held_after = held_before;
    done_after = e2_acct.done;
    raise_urgent = 1'b0;
    raise_normal = 1'b0;
    raise_promote = 1'b0;
    admitted = 1'b0;
    unique case (e2_kind)
      EV_FREE: begin
        if (e2_last) begin
          held_after = held_before - 1'b1;
          done_after = 1'b1;
        end else if (held_before >= 2'd2) begin
          held_after = held_before - 1'b1;
          raise_normal = 1'b1;
          // The leaf is dry while its next chunk may still wait in the read scheduler. With
          // keys left in the other half that chunk has already arrived.
          raise_promote = e2_left == 3'd0;
        end else begin
          // The run holds no chunk now, so its next one is admitted at once
          raise_urgent = 1'b1;
        end
      end
      EV_DROP: begin
        held_after = held_before - 1'b1;
      end
      EV_FIRST: begin
        if (e2_left == 3'd0 && e2_last) begin
          held_after = held_before - 1'b1;
          done_after = 1'b1;
        end else if (!e2_last) begin
          raise_normal = 1'b1;
        end
      end
      default: begin
        held_after = held_before + 1'b1;
        admitted = 1'b1;
      end
    endcase
    e2_next.done = done_after;
    e2_next.held_x = held_after ^ 2'b01;
    charge_before = charge(e2_acct.done, held_before);
    charge_after = charge(done_after, held_after);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start || flush) begin
      w1_valid <= 1'b0;
      w2_valid <= 1'b0;
    end else begin
      w1_valid <= e2_valid;
      w2_valid <= w1_valid;
    end
  end

  always_ff @(posedge clk) begin
    w1_run <= e2_run;
    w1_acct <= e2_next;
    w2_run <= w1_run;
    w2_acct <= w1_acct;
  end

  // Keep A. An admission adds L when it is picked and stage 2 corrects the charge. A line
  // credited by a pop comes off at once, and the free of its half adds it back before the
  // chunk's charge is taken off.
  logic [COUNT_W-1:0] a_add;
  logic [COUNT_W-1:0] a_sub;

  always_comb begin
    a_add = sel_admit ? line_unit : '0;
    a_sub = COUNT_W'(credit_valid);
    if (e2_valid) begin
      a_add = a_add + (COUNT_W'(charge_after) << esz) + COUNT_W'(e2_credited);
      a_sub = a_sub + (COUNT_W'(charge_before) << esz) + (admitted ? line_unit : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_count <= '0;
    end else if (start) begin
      a_count <= COUNT_W'(E_LINES) + (COUNT_W'(num_runs) << esz);
    end else if (enable) begin
      a_count <= a_count + a_add - a_sub;
    end
  end

  // Stage 3: raised requests enter the fresh queue, urgent and admitted ones go out
  logic out_push;
  request_t out_in;
  logic out_pop;
  logic out_empty;
  logic out_full;
  logic out_drained;
  request_t out_head;
  logic out_urgent_in;
  logic out_urgent_head;

  always_ff @(posedge clk) begin
    if (!rst_n || start || flush) begin
      fresh_push <= 1'b0;
      out_push <= 1'b0;
      raise_pending <= '0;
    end else begin
      fresh_push <= e2_valid && raise_normal;
      out_push <= e2_valid && (raise_urgent || admitted);
      raise_pending <= {raise_pending[RAISE_WINDOW-2:0], e2_valid && raise_normal};
    end
  end

  always_ff @(posedge clk) begin
    fresh_in <= {e2_run, e2_half, e2_left, now};
    out_in <= {e2_run, e2_half};
    out_urgent_in <= raise_urgent;
  end

  // Hold every request that can be raised at once, one per run and key half, because an
  // urgent request raised by a pop cannot wait while the read scheduler's queues are full
  ibs_ram_fifo #(
      .WIDTH($bits(request_t) + 1),
      .DEPTH(2 * RUNS)
  ) u_out (
      .clk    (clk),
      .rst_n  (queue_rst_n),
      .push   (out_push),
      .wdata  ({out_in, out_urgent_in}),
      .pop    (out_pop),
      .rdata  ({out_head, out_urgent_head}),
      .full   (out_full),
      .empty  (out_empty),
      .drained(out_drained)
  );

  // Queue promotions of a dry leaf's next chunk. They are hints that the read scheduler may
  // drop, so a full queue drops them too. They pass the other requests, which keeps them ahead
  // of any request that the run raises later.
  logic promote_push;
  logic promote_pop;
  logic promote_full;
  logic promote_empty;
  request_t promote_in;
  request_t promote_head;

  always_ff @(posedge clk) begin
    if (!rst_n || start || flush) begin
      promote_push <= 1'b0;
    end else begin
      promote_push <= e2_valid && raise_promote;
    end
  end

  always_ff @(posedge clk) begin
    promote_in <= {e2_run, !e2_half};
  end

  /* verilator lint_off PINCONNECTEMPTY */
  ibs_fifo #(
      .WIDTH($bits(request_t)),
      .DEPTH(PROMOTE_DEPTH)
  ) u_promote (
      .clk  (clk),
      .rst_n(queue_rst_n),
      .push (promote_push && !promote_full),
      .wdata(promote_in),
      .pop  (promote_pop),
      .rdata(promote_head),
      .full (promote_full),
      .empty(promote_empty),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Send promotions first, but keep a request on the port once it has been offered
  logic out_offered;
  logic send_promote;

  always_ff @(posedge clk) begin
    if (!rst_n || start || flush) begin
      out_offered <= 1'b0;
    end else begin
      out_offered <= !send_promote && !out_empty && !refill.ready;
    end
  end

  assign send_promote = !promote_empty && !out_offered;
  assign promote_pop = send_promote && refill.ready;
  assign out_pop = !send_promote && !out_empty && refill.ready;
  assign refill.valid = send_promote || !out_empty;
  assign refill.run = send_promote ? promote_head.run : out_head.run;
  assign refill.half = send_promote ? promote_head.half : out_head.half;
  assign refill.urgent = !send_promote && out_urgent_head;
  assign refill.promote = send_promote;

  assign admit_count = a_count;
  assign admit_event = e2_valid && admitted;

  // Flag a waiting request that only the admission count holds back
  assign at_limit = enable && !sweeping && cand_valid && (!room || old_blocked);
  assign overflow = (out_push && out_full) || (first_valid && enable && first_full) ||
      (refill.drop_valid && enable && drop_full);
  assign idle = !sweeping && !e1_valid && !e2_valid && !fresh_push && !out_push && out_drained &&
      first_empty && drop_empty && !promote_push && promote_empty;


endmodule
