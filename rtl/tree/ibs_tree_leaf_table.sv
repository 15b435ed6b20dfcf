// Leaf run tables

module ibs_tree_leaf_table #(
    parameter  int unsigned LEVELS = 12,
    localparam int unsigned CH_W   = LEVELS - 1,
    localparam int unsigned LOOK   = 2
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        clear,
    input  logic [12:0] num_runs,
    output logic        clearing,

    // Item read, answered one cycle later
    input  logic            rd_valid,
    input  logic [CH_W-1:0] rd_chan,
    input  logic [CH_W-1:0] rd_arrive_chan,
    input  logic [CH_W-1:0] rd_pop_chan,
    output logic            item_valid,
    output logic [CH_W-1:0] item_chan,
    output logic [     2:0] item_pos_a,
    output logic [     2:0] item_pos_b,
    output logic [     1:0] item_cnt_a,
    output logic [     1:0] item_cnt_b,
    output logic [LOOK-1:0] item_eot_a,
    output logic [LOOK-1:0] item_eot_b,

    // Live state of the channel in the decision stage
    output logic q_a_some,
    output logic q_a_more,
    output logic q_a_fin,
    output logic q_b_some,
    output logic q_b_more,
    output logic q_b_fin,

    // Pop decided in the same stage
    input logic              pop_valid,
    input logic [LEVELS-1:0] pop_idx,

    // Arrivals, and the channel they touch one cycle later
    input  logic              avail_valid,
    input  logic [LEVELS-1:0] avail_run,
    input  logic [       2:0] avail_first,
    input  logic [       2:0] avail_count,
    input  logic              avail_last,
    input  logic              avail_eot,
    output logic              wake_valid,
    output logic [  CH_W-1:0] wake_chan,
    output logic [  CH_W-1:0] wake_next_chan,
    output logic              wake_a_ok,
    output logic              wake_b_ok,
    output logic              wake_to_a,
    output logic              wake_to_b,

    // Word that failed parity
    output logic              table_bad,
    output logic [LEVELS-1:0] table_run
);

  localparam int unsigned NCH = 2 ** CH_W;
  localparam int unsigned PORTS = 3;
  localparam int unsigned PORT_ITEM = 0;
  localparam int unsigned PORT_LIVE = 1;
  localparam int unsigned PORT_ARRIVE = 2;
  localparam int unsigned LEAD = ibs_pkg::KEYSLOT_RD_LAT + 1;

  // Arrival side of a run, written only by arrivals
  typedef struct packed {
    logic [3:0] count;
    logic [2:0] start;
    logic seen;
    logic last;
    logic [1:0] eot_valid;
    logic [1:0][1:0] eot_slot;
  } arrive_t;

  typedef struct packed {
    logic parity;
    arrive_t f;
  } arrive_half_t;

  // Pop side of a run, written only by pops
  typedef struct packed {
    logic parity;
    logic [3:0] count;
  } pop_half_t;

  typedef arrive_half_t [1:0] arrive_word_t;
  typedef pop_half_t [1:0] pop_word_t;

  localparam int unsigned ARRIVE_W = $bits(arrive_word_t);
  localparam int unsigned POP_W = $bits(pop_word_t);

  // Write ports shared by every copy
  logic arrive_we;
  logic [CH_W-1:0] arrive_waddr;
  arrive_word_t arrive_wdata;
  logic pop_we;
  logic [CH_W-1:0] pop_waddr;
  pop_word_t pop_wdata;

  logic [LEAD-1:0][CH_W-1:0] lead_chan;
  logic [PORTS-1:0] port_re;
  logic [PORTS-1:0][CH_W-1:0] port_raddr;
  logic [PORTS-1:0][CH_W-1:0] arrive_raddr;
  logic [PORTS-1:0][CH_W-1:0] pop_raddr;
  arrive_word_t arrive_rdata[PORTS];
  pop_word_t pop_rdata[PORTS];

  assign port_re[PORT_ITEM] = rd_valid;
  assign port_raddr[PORT_ITEM] = rd_chan;
  assign port_re[PORT_LIVE] = 1'b1;
  assign port_raddr[PORT_LIVE] = lead_chan[LEAD-2];
  assign port_re[PORT_ARRIVE] = avail_valid;
  assign port_raddr[PORT_ARRIVE] = avail_run[LEVELS-1:1];

  // Address the item port of each table from a copy of the item channel of its own
  always_comb begin
    arrive_raddr = port_raddr;
    pop_raddr = port_raddr;
    arrive_raddr[PORT_ITEM] = rd_arrive_chan;
    pop_raddr[PORT_ITEM] = rd_pop_chan;
  end

  // Keep one copy of each table per read port, each written from registers of its own, so no
  // net drives the pins of more than one copy. The RAM is written a cycle after the write port.
  for (genvar p = 0; p < PORTS; p++) begin : g_copy
    (* keep *) logic arrive_we_r;
    (* keep *) logic [CH_W-1:0] arrive_waddr_r;
    (* keep *) arrive_word_t arrive_wdata_r;
    (* keep *) logic pop_we_r;
    (* keep *) logic [CH_W-1:0] pop_waddr_r;
    (* keep *) pop_word_t pop_wdata_r;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        arrive_we_r <= 1'b0;
        pop_we_r <= 1'b0;
      end else begin
        arrive_we_r <= arrive_we;
        pop_we_r <= pop_we;
      end
    end

    always_ff @(posedge clk) begin
      arrive_waddr_r <= arrive_waddr;
      arrive_wdata_r <= arrive_wdata;
      pop_waddr_r <= pop_waddr;
      pop_wdata_r <= pop_wdata;
    end

    ibs_ram_1r1w #(
        .WIDTH(ARRIVE_W),
        .DEPTH(NCH)
    ) u_arrive (
        .clk  (clk),
        .we   (arrive_we_r),
        .waddr(arrive_waddr_r),
        .wdata(arrive_wdata_r),
        .re   (port_re[p]),
        .raddr(arrive_raddr[p]),
        .rdata(arrive_rdata[p])
    );

    ibs_ram_1r1w #(
        .WIDTH(POP_W),
        .DEPTH(NCH)
    ) u_pop (
        .clk  (clk),
        .we   (pop_we_r),
        .waddr(pop_waddr_r),
        .wdata(pop_wdata_r),
        .re   (port_re[p]),
        .raddr(pop_raddr[p]),
        .rdata(pop_rdata[p])
    );
  end

  // Sweep every word to zero after reset and flush
  logic [CH_W-1:0] sweep_addr;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      clearing   <= 1'b1;
      sweep_addr <= '0;
    end else if (clearing) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (sweep_addr == CH_W'(NCH - 1)) begin
        clearing <= 1'b0;
      end
    end
  end

  // Register the writes that a read cannot see yet: the one of its own cycle, and the one of the
  // cycle before, which is still in the write registers of the copies
  logic arrive_we_q;
  logic [CH_W-1:0] arrive_waddr_q;
  arrive_word_t arrive_wdata_q;
  logic pop_we_q;
  logic [CH_W-1:0] pop_waddr_q;
  pop_word_t pop_wdata_q;
  logic arrive_we_late;
  logic [CH_W-1:0] arrive_waddr_late;
  arrive_word_t arrive_wdata_late;
  logic pop_we_late;
  logic [CH_W-1:0] pop_waddr_late;
  pop_word_t pop_wdata_late;
  logic swept_q;
  logic read_swept_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrive_we_q <= 1'b0;
      arrive_waddr_q <= '0;
      arrive_wdata_q <= '0;
      pop_we_q <= 1'b0;
      pop_waddr_q <= '0;
      pop_wdata_q <= '0;
      arrive_we_late <= 1'b0;
      arrive_waddr_late <= '0;
      arrive_wdata_late <= '0;
      pop_we_late <= 1'b0;
      pop_waddr_late <= '0;
      pop_wdata_late <= '0;
      swept_q <= 1'b0;
      read_swept_q <= 1'b0;
    end else begin
      arrive_we_q <= arrive_we;
      arrive_waddr_q <= arrive_waddr;
      arrive_wdata_q <= arrive_wdata;
      pop_we_q <= pop_we;
      pop_waddr_q <= pop_waddr;
      pop_wdata_q <= pop_wdata;
      arrive_we_late <= arrive_we_q;
      arrive_waddr_late <= arrive_waddr_q;
      arrive_wdata_late <= arrive_wdata_q;
      pop_we_late <= pop_we_q;
      pop_waddr_late <= pop_waddr_q;
      pop_wdata_late <= pop_wdata_q;
      swept_q <= clearing;
      read_swept_q <= swept_q;
    end
  end

  // Take the newest write to the word, or the stored word
  function automatic arrive_word_t arrive_fwd(logic [CH_W-1:0] addr, logic now, logic own,
                                              arrive_word_t stored);
    if (now && arrive_we && arrive_waddr == addr) return arrive_wdata;
    if (own && arrive_we_q && arrive_waddr_q == addr) return arrive_wdata_q;
    if (arrive_we_late && arrive_waddr_late == addr) return arrive_wdata_late;
    return stored;
  endfunction

  function automatic pop_word_t pop_fwd(logic [CH_W-1:0] addr, logic now, logic own,
                                        pop_word_t stored);
    if (now && pop_we && pop_waddr == addr) return pop_wdata;
    if (own && pop_we_q && pop_waddr_q == addr) return pop_wdata_q;
    if (pop_we_late && pop_waddr_late == addr) return pop_wdata_late;
    return stored;
  endfunction

  function automatic logic arrive_bad(arrive_word_t word);
    return (word[0].parity != ^word[0].f) || (word[1].parity != ^word[1].f);
  endfunction

  function automatic logic pop_bad(pop_word_t word);
    return (word[0].parity != ^word[0].count) || (word[1].parity != ^word[1].count);
  endfunction

  function automatic logic [3:0] visible(logic [3:0] arrived, logic [3:0] popped);
    return arrived - popped;
  endfunction

  function automatic logic half_fin(logic last, logic [3:0] arrived, logic [3:0] popped,
                                    logic [LEVELS-1:0] run);
    return 13'(run) >= num_runs || (last && visible(arrived, popped) == '0);
  endfunction

  // Item stage

  logic [CH_W-1:0] item_addr_q;
  logic item_check_q;
  arrive_word_t item_arrive;
  pop_word_t item_pop;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      item_valid  <= 1'b0;
      item_addr_q <= '0;
    end else begin
      item_valid  <= rd_valid;
      item_addr_q <= rd_chan;
    end
  end

  // Show the item read what a directly written RAM would hold. Pops of the read cycle and later
  // are counted by the cell. A pop reaches the write port a cycle after its decision, so the
  // item read takes both registered pop writes but only the older arrival write.
  assign item_arrive = arrive_fwd(item_addr_q, 1'b0, 1'b0, arrive_rdata[PORT_ITEM]);
  assign item_pop = pop_fwd(item_addr_q, 1'b0, 1'b1, pop_rdata[PORT_ITEM]);
  assign item_chan = item_addr_q;
  assign item_check_q = item_valid;

  always_comb begin
    logic [2:0] pos  [2];
    logic [3:0] count[2];
    for (int unsigned s = 0; s < 2; s++) begin
      pos[s]   = item_arrive[s].f.start + item_pop[s].count[2:0];
      count[s] = visible(item_arrive[s].f.count, item_pop[s].count);
    end
    item_pos_a = pos[0];
    item_pos_b = pos[1];
    item_cnt_a = count[0] > 4'd2 ? 2'd2 : 2'(count[0]);
    item_cnt_b = count[1] > 4'd2 ? 2'd2 : 2'(count[1]);
    for (int unsigned o = 0; o < LOOK; o++) begin
      logic [2:0] at_a;
      logic [2:0] at_b;
      at_a = pos[0] + 3'(o);
      at_b = pos[1] + 3'(o);
      item_eot_a[o] = item_arrive[0].f.eot_valid[at_a[2]]
          && item_arrive[0].f.eot_slot[at_a[2]] == at_a[1:0];
      item_eot_b[o] = item_arrive[1].f.eot_valid[at_b[2]]
          && item_arrive[1].f.eot_slot[at_b[2]] == at_b[1:0];
    end
  end

  // Live stage

  logic [CH_W-1:0] live_read_chan;
  logic live_check_q;
  arrive_word_t live_arrive_now;
  pop_word_t live_pop_now;
  pop_word_t live_pop_q;
  pop_word_t live_pop;
  logic [1:0] some_q;
  logic [1:0] more_q;
  logic [1:0] fin_q;
  logic [1:0] some_after_q;
  logic [1:0] more_after_q;
  logic [1:0] fin_after_q;
  logic pend_valid;
  logic pend_same_q;
  logic [CH_W-1:0] pend_addr;
  logic pend_side;
  pop_word_t pend_word;
  pop_word_t pop_next;
  logic [1:0] pend_taken;

  // Follow the item channel down the cell pipeline, cleared with it. The live read is issued
  // two cycles before the decision and its result is registered, so no macro read reaches the
  // decision.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      lead_chan <= '0;
    end else begin
      lead_chan[0] <= item_addr_q;
      for (int unsigned s = 1; s < LEAD; s++) begin
        lead_chan[s] <= lead_chan[s-1];
      end
    end
  end

  assign live_read_chan = lead_chan[LEAD-1];

  // Take every write up to the current one into the returned word
  assign live_arrive_now = arrive_fwd(live_read_chan, 1'b1, 1'b1, arrive_rdata[PORT_LIVE]);
  assign live_pop_now = pop_fwd(live_read_chan, 1'b1, 1'b1, pop_rdata[PORT_LIVE]);

  // Register the state of both runs as it is and as it will be after one more pop. A pop
  // decided while the word returns is on the write port only in the cycle of this decision.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_check_q <= 1'b0;
      live_pop_q <= '0;
      some_q <= '0;
      more_q <= '0;
      fin_q <= '0;
      some_after_q <= '0;
      more_after_q <= '0;
      fin_after_q <= '0;
      pend_same_q <= 1'b0;
    end else begin
      live_check_q <= !clearing;
      live_pop_q   <= live_pop_now;
      for (int unsigned side = 0; side < 2; side++) begin
        logic [3:0] held;
        logic [3:0] held_after;
        logic [3:0] arrived;
        logic [3:0] popped;
        logic last;
        arrived = live_arrive_now[side].f.count;
        popped = live_pop_now[side].count;
        last = live_arrive_now[side].f.last;
        held = visible(arrived, popped);
        held_after = visible(arrived, popped + 4'd1);
        some_q[side] <= held != '0;
        more_q[side] <= held > 4'd1;
        fin_q[side] <= half_fin(last, arrived, popped, {live_read_chan, 1'(side)});
        some_after_q[side] <= held_after != '0;
        more_after_q[side] <= held_after > 4'd1;
        fin_after_q[side] <= half_fin(last, arrived, popped + 4'd1, {live_read_chan, 1'(side)});
      end
      pend_same_q <= pop_idx[LEVELS-1:1] == live_read_chan;
    end
  end

  // Count the pop of the cycle before, which is on the write port now
  assign pend_taken[0] = pend_valid && pend_same_q && !pend_side;
  assign pend_taken[1] = pend_valid && pend_same_q && pend_side;
  assign live_pop = pend_valid && pend_same_q ? pop_next : live_pop_q;

  assign q_a_some = pend_taken[0] ? some_after_q[0] : some_q[0];
  assign q_b_some = pend_taken[1] ? some_after_q[1] : some_q[1];
  assign q_a_more = pend_taken[0] ? more_after_q[0] : more_q[0];
  assign q_b_more = pend_taken[1] ? more_after_q[1] : more_q[1];
  assign q_a_fin = pend_taken[0] ? fin_after_q[0] : fin_q[0];
  assign q_b_fin = pend_taken[1] ? fin_after_q[1] : fin_q[1];

  // Hold the pop for a cycle, so the decision drives only these registers
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pend_valid <= 1'b0;
    end else begin
      pend_valid <= pop_valid;
    end
  end

  always_ff @(posedge clk) begin
    pend_addr <= pop_idx[LEVELS-1:1];
    pend_side <= pop_idx[0];
    pend_word <= live_pop;
  end

  // Count the pop on its own side
  always_comb begin
    pop_next = pend_word;
    pop_next[pend_side].count = pend_word[pend_side].count + 1'b1;
    pop_next[pend_side].parity = ^pop_next[pend_side].count;
  end

  // Arrival stage

  logic arrive_valid_q;
  logic [LEVELS-1:0] arrive_run_q;
  logic [2:0] arrive_first_q;
  logic [2:0] arrive_count_q;
  logic arrive_last_q;
  logic arrive_eot_q;
  arrive_word_t arrive_now;
  pop_word_t arrive_pop;
  arrive_word_t arrive_next;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      arrive_valid_q <= 1'b0;
      arrive_run_q   <= '0;
      arrive_first_q <= '0;
      arrive_count_q <= '0;
      arrive_last_q  <= 1'b0;
      arrive_eot_q   <= 1'b0;
    end else begin
      arrive_valid_q <= avail_valid;
      arrive_run_q   <= avail_run;
      arrive_first_q <= avail_first;
      arrive_count_q <= avail_count;
      arrive_last_q  <= avail_last;
      arrive_eot_q   <= avail_eot;
    end
  end

  // A stale pop count only makes the wake more eager, which costs a retry at most
  assign arrive_now = arrive_fwd(arrive_run_q[LEVELS-1:1], 1'b0, 1'b1, arrive_rdata[PORT_ARRIVE]);
  assign arrive_pop = pop_fwd(arrive_run_q[LEVELS-1:1], 1'b0, 1'b1, pop_rdata[PORT_ARRIVE]);

  // Add the chunk to its side
  always_comb begin
    arrive_half_t half;
    logic [1:0] eot_at;
    half   = arrive_now[arrive_run_q[0]];
    eot_at = arrive_first_q[1:0] + arrive_count_q[1:0] - 2'd1;
    if (!half.f.seen) begin
      half.f.seen  = 1'b1;
      half.f.start = arrive_first_q;
    end
    half.f.count = half.f.count + 4'(arrive_count_q);
    half.f.last = half.f.last || arrive_last_q;
    half.f.eot_valid[arrive_first_q[2]] = arrive_eot_q && arrive_count_q != '0;
    half.f.eot_slot[arrive_first_q[2]] = eot_at;
    half.parity = ^half.f;
    arrive_next = arrive_now;
    arrive_next[arrive_run_q[0]] = half;
  end

  // Wake the channel, counting the chunk itself
  logic [1:0] side_ready;
  logic chunk_ready;

  assign chunk_ready = arrive_count_q != '0 || arrive_last_q;

  always_comb begin
    for (int unsigned side = 0; side < 2; side++) begin
      side_ready[side] = (arrive_run_q[0] == 1'(side) && chunk_ready) || visible(
        arrive_now[side].f.count, arrive_pop[side].count
      ) != '0 || half_fin(
        arrive_now[side].f.last,
        arrive_now[side].f.count,
        arrive_pop[side].count,
        {arrive_run_q[LEVELS-1:1], 1'(side)}
      );
    end
  end

  assign wake_valid = arrive_valid_q;
  assign wake_chan = arrive_run_q[LEVELS-1:1];
  assign wake_next_chan = avail_run[LEVELS-1:1];
  assign wake_a_ok = side_ready[0];
  assign wake_b_ok = side_ready[1];
  assign wake_to_a = !arrive_run_q[0] && chunk_ready;
  assign wake_to_b = arrive_run_q[0] && chunk_ready;

  // Write ports, the sweep first
  always_comb begin
    if (clearing) begin
      arrive_we = 1'b1;
      arrive_waddr = sweep_addr;
      arrive_wdata = '0;
      pop_we = 1'b1;
      pop_waddr = sweep_addr;
      pop_wdata = '0;
    end else begin
      arrive_we = arrive_valid_q;
      arrive_waddr = arrive_run_q[LEVELS-1:1];
      arrive_wdata = arrive_next;
      pop_we = pend_valid;
      pop_waddr = pend_addr;
      pop_wdata = pop_next;
    end
  end

  // Check parity on every read that is used, on the stored word. The last swept word is still
  // being written in the first cycle after the sweep, so reads issued then are not checked.
  logic item_bad;
  logic live_bad;
  logic wake_bad;

  assign item_bad = item_check_q && !read_swept_q && (arrive_bad(
      arrive_rdata[PORT_ITEM]
  ) || pop_bad(
      pop_rdata[PORT_ITEM]
  ));
  assign live_bad = live_check_q && !read_swept_q && (arrive_bad(
      arrive_rdata[PORT_LIVE]
  ) || pop_bad(
      pop_rdata[PORT_LIVE]
  ));
  assign wake_bad = arrive_valid_q && !read_swept_q && (arrive_bad(
      arrive_rdata[PORT_ARRIVE]
  ) || pop_bad(
      pop_rdata[PORT_ARRIVE]
  ));

  function automatic logic odd_bad(arrive_half_t arrived, pop_half_t popped);
    return (arrived.parity != ^arrived.f) || (popped.parity != ^popped.count);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_bad <= 1'b0;
      table_run <= '0;
    end else begin
      table_bad <= item_bad || live_bad || wake_bad;
      if (wake_bad) begin
        table_run <= {wake_chan, odd_bad(arrive_rdata[PORT_ARRIVE][1], pop_rdata[PORT_ARRIVE][1])};
      end
      if (live_bad) begin
        table_run <= {live_read_chan, odd_bad(arrive_rdata[PORT_LIVE][1], pop_rdata[PORT_LIVE][1])};
      end
      if (item_bad) begin
        table_run <= {item_chan, odd_bad(arrive_rdata[PORT_ITEM][1], pop_rdata[PORT_ITEM][1])};
      end
    end
  end

endmodule
