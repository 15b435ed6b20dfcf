// Staging admission count and chunk requests

module ibs_staging_admit #(
    parameter  int unsigned LEVELS  = 12,
    parameter  int unsigned LINES   = 32768,
    parameter  int unsigned E_LINES = 9824,
    parameter  int unsigned PICK_LAT = 3,
    localparam int unsigned COUNT_W = $clog2(LINES) + 2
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
    input  logic                    first_half,
    input  logic [             2:0] first_count,
    input  logic                    first_last,
           ibs_refill_if.stg        refill,
    input  logic                    pick_credit,
    input  logic                    pick_valid,
    input  logic [      LEVELS-1:0] pick_run,
    input  logic                    pick_dry,
    output logic                    pick_enable,
    output logic                    pick_room,
    output logic                    raise_push,
    output logic [      LEVELS-1:0] raise_run,
    output logic                    raise_half,
    output logic                    move_push,
    output logic                    dry_push,
    output logic [     COUNT_W-1:0] admit_count,
    output logic                    admit_event,
    output logic                    at_limit,
    output logic                    overflow,
    output logic                    idle
);
  import ibs_pkg::*;

  localparam int unsigned RUNS = 2 ** LEVELS;
  localparam int unsigned CREDIT_W = 3;

  typedef logic [LEVELS-1:0] run_t;

  typedef enum logic [1:0] {
    EV_FREE  = 2'd0,
    EV_DROP  = 2'd1,
    EV_FIRST = 2'd2,
    EV_PICK  = 2'd3
  } event_e;

  // Per-run account: chunks charged and not yet freed (h, stored as h ^ 1 so that the sweep
  // leaves every run holding its first chunk), whether the run's last chunk is freed, and the
  // half whose request waits for the pick of a dry run
  typedef struct packed {
    logic owed;
    logic owed_half;
    logic done;
    logic [2:0] held_x;
  } account_t;

  typedef struct packed {
    run_t run;
    logic dry;
  } pick_t;

  typedef struct packed {
    run_t run;
    logic half;
    logic last;
    logic [2:0] left;
    logic [2:0] credited;
  } free_t;

  typedef struct packed {
    run_t run;
    logic half;
    logic [2:0] count;
    logic last;
  } first_t;

  // Charge of a run in chunks of L lines
  function automatic logic [2:0] charge(logic done, logic [2:0] held);
    return done ? held : (held == 3'd0 ? 3'd1 : held);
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

  // Queue every event for the engine. Picks go first, so that a free never sees a run's account
  // without a pick made before it. A first chunk goes ahead of the frees, so that the request
  // for the second chunk is raised before the first chunk's half is freed.
  logic queue_rst_n;
  logic pick_pop;
  logic pick_empty;
  logic pick_full;
  pick_t pick_head;
  logic drop_pop;
  logic drop_empty;
  logic drop_full;
  run_t drop_head;
  logic first_pop;
  logic first_empty;
  logic first_full;
  first_t first_head;
  logic free_pop;
  logic free_empty;
  logic free_full;
  free_t free_head;

  assign queue_rst_n = rst_n && !start && !flush;

  /* verilator lint_off PINCONNECTEMPTY */
  ibs_fifo #(
      .WIDTH($bits(pick_t)),
      .DEPTH(4)
  ) u_pick (
      .clk  (clk),
      .rst_n(queue_rst_n),
      .push (pick_valid && enable),
      .wdata({pick_run, pick_dry}),
      .pop  (pick_pop),
      .rdata(pick_head),
      .full (pick_full),
      .empty(pick_empty),
      .count()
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

  ibs_ram_fifo #(
      .WIDTH($bits(first_t)),
      .DEPTH(RUNS)
  ) u_first (
      .clk    (clk),
      .rst_n  (queue_rst_n),
      .push   (first_valid && enable),
      .wdata  ({first_run, first_half, first_count, first_last}),
      .pop    (first_pop),
      .rdata  (first_head),
      .full   (first_full),
      .empty  (first_empty),
      .drained()
  );

  ibs_ram_fifo #(
      .WIDTH($bits(free_t)),
      .DEPTH(2 * RUNS)
  ) u_free (
      .clk    (clk),
      .rst_n  (queue_rst_n),
      .push   (free_valid && enable),
      .wdata  ({free_run, free_half, free_last, free_left, free_credited}),
      .pop    (free_pop),
      .rdata  (free_head),
      .full   (free_full),
      .empty  (free_empty),
      .drained()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Engine stage 0: one event per cycle
  logic e0_valid;
  event_e e0_kind;
  run_t e0_run;

  assign pick_pop = enable && !pick_empty;
  assign drop_pop = enable && pick_empty && !drop_empty;
  assign first_pop = enable && pick_empty && drop_empty && !first_empty;
  assign free_pop = enable && pick_empty && drop_empty && first_empty && !free_empty;
  assign e0_valid = pick_pop || drop_pop || first_pop || free_pop;

  always_comb begin
    e0_kind = EV_FREE;
    e0_run = free_head.run;
    if (pick_pop) begin
      e0_kind = EV_PICK;
      e0_run = pick_head.run;
    end else if (drop_pop) begin
      e0_kind = EV_DROP;
      e0_run = drop_head;
    end else if (first_pop) begin
      e0_kind = EV_FIRST;
      e0_run = first_head.run;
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
  logic e1_dry;
  logic e2_dry;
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
    e1_half <= first_pop ? first_head.half : free_head.half;
    e1_last <= first_pop ? first_head.last : free_head.last;
    e1_left <= first_pop ? first_head.count : free_head.left;
    e1_credited <= free_pop ? free_head.credited : 3'd0;
    e1_dry <= pick_pop && pick_head.dry;
    e2_kind <= e1_kind;
    e2_run <= e1_run;
    e2_half <= e1_half;
    e2_last <= e1_last;
    e2_left <= e1_left;
    e2_credited <= e1_credited;
    e2_dry <= e1_dry;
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

  logic [2:0] held_before;
  logic [2:0] held_after;
  logic done_after;
  logic owed_after;
  logic owed_half_after;
  logic do_raise;
  logic raise_other;
  logic raise_owed;
  logic do_move;
  logic do_dry;
  logic picked;
  logic [2:0] charge_before;
  logic [2:0] charge_after;

  always_comb begin
    held_before = e2_acct.held_x ^ 3'b001;
    held_after = held_before;
    done_after = e2_acct.done;
    owed_after = e2_acct.owed;
    owed_half_after = e2_acct.owed_half;
    do_raise = 1'b0;
    raise_other = 1'b0;
    raise_owed = 1'b0;
    do_move = 1'b0;
    do_dry = 1'b0;
    picked = 1'b0;
    unique case (e2_kind)
      EV_FREE: begin
        if (e2_last) begin
          held_after = held_before - 1'b1;
          done_after = 1'b1;
          // A request still waiting can only fetch nothing, so take it off the tree
          do_move = 1'b1;
        end else if (held_before >= 3'd2) begin
          held_after = held_before - 1'b1;
          do_raise = 1'b1;
          raise_other = e2_left != 3'd0;
        end else begin
          // The run holds no line. Its waiting request stays in the tree and is marked dry, and
          // the request of this half is raised when that one is picked, because a run waits
          // in the tree only once.
          held_after = 3'd0;
          do_dry = 1'b1;
          owed_after = 1'b1;
          owed_half_after = e2_half;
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
          do_raise = 1'b1;
        end
      end
      default: begin
        held_after = held_before + 1'b1;
        picked = 1'b1;
        do_raise = e2_acct.owed;
        raise_owed = e2_acct.owed;
        owed_after = 1'b0;
      end
    endcase
    e2_next.owed = owed_after;
    e2_next.owed_half = owed_half_after;
    e2_next.done = done_after;
    e2_next.held_x = held_after ^ 3'b001;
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

  // Keep A. A pick adds L when it leaves the forecast tree and stage 2 corrects the charge. A
  // line credited by a pop comes off at once, and the free of its half adds it back before the
  // chunk's charge is taken off. A dry run already counts L, so its pick adds nothing.
  logic [COUNT_W-1:0] a_count;
  logic [COUNT_W-1:0] a_add;
  logic [COUNT_W-1:0] a_sub;
  logic [COUNT_W-1:0] line_unit;

  assign line_unit = COUNT_W'(1) << esz;

  always_comb begin
    a_add = pick_valid && !pick_dry ? line_unit : '0;
    a_sub = COUNT_W'(credit_valid);
    if (e2_valid) begin
      a_add = a_add + (COUNT_W'(charge_after) << esz) + COUNT_W'(e2_credited);
      a_sub = a_sub + (COUNT_W'(charge_before) << esz) + (picked && !e2_dry ? line_unit : '0);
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

  // Hold the credits of the read scheduler and let the forecast tree pick while one is held.
  // Room for one more chunk is flagged apart, because a dry run is picked without it. A pick
  // leaves the forecast tree PICK_LAT cycles after the enable that let it go, so every enabled
  // cycle still inside that window keeps a credit, and every one that also had room keeps a
  // chunk of room. The room is taken from A and this cycle's pick only, to keep the engine's
  // adders out of the path. What the engine changes in the same cycle never adds to A, so the
  // room is never overstated.
  logic [CREDIT_W-1:0] credits;
  logic [CREDIT_W-1:0] credits_next;
  logic [PICK_LAT-2:0] enabled;
  logic [PICK_LAT-2:0] roomed;
  logic [CREDIT_W-1:0] in_flight;
  logic [CREDIT_W-1:0] room_flight;
  logic [COUNT_W-1:0] room_need;

  always_comb begin
    in_flight = CREDIT_W'(pick_enable);
    room_flight = CREDIT_W'(pick_enable && pick_room);
    for (int unsigned i = 0; i < PICK_LAT - 1; i++) begin
      in_flight = in_flight + CREDIT_W'(enabled[i]);
      room_flight = room_flight + CREDIT_W'(roomed[i]);
    end
  end

  assign credits_next = credits + CREDIT_W'(pick_credit) - CREDIT_W'(pick_valid);
  assign room_need = (COUNT_W'(room_flight) + COUNT_W'(pick_valid && !pick_dry) + 1'b1) << esz;

  always_ff @(posedge clk) begin
    if (!rst_n || start || flush) begin
      credits <= '0;
      enabled <= '0;
      roomed <= '0;
      pick_enable <= 1'b0;
      pick_room <= 1'b0;
    end else begin
      credits <= credits_next;
      enabled <= {enabled[PICK_LAT-3:0], pick_enable};
      roomed <= {roomed[PICK_LAT-3:0], pick_enable && pick_room};
      pick_enable <= enable && !sweeping && credits_next > in_flight;
      pick_room <= a_count + room_need <= COUNT_W'(LINES);
    end
  end

  // Stage 3: requests, take-off moves and dry marks go to the forecast tree in order
  always_ff @(posedge clk) begin
    if (!rst_n || start || flush) begin
      raise_push <= 1'b0;
      move_push <= 1'b0;
      dry_push <= 1'b0;
    end else begin
      raise_push <= e2_valid && do_raise;
      move_push <= e2_valid && do_move;
      dry_push <= e2_valid && do_dry;
    end
  end

  always_ff @(posedge clk) begin
    raise_run <= e2_run;
    raise_half <= raise_owed ? e2_acct.owed_half : (raise_other ? !e2_half : e2_half);
  end

  assign admit_count = a_count;
  assign admit_event = e2_valid && picked;

  // Flag a held credit that only the admission count holds back
  assign at_limit = pick_enable && !pick_room;
  assign overflow = (pick_valid && enable && pick_full) ||
      (refill.drop_valid && enable && drop_full) || (first_valid && enable && first_full) ||
      (free_valid && enable && free_full);
  assign idle = !sweeping && !e1_valid && !e2_valid && !raise_push && !move_push && !dry_push &&
      pick_empty && drop_empty && first_empty && free_empty;

endmodule
