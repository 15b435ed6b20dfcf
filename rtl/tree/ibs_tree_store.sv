// Tree cell input FIFO storage

module ibs_tree_store #(
    parameter int unsigned LEVEL = 1,
    parameter int unsigned ENT_W = 152,
    parameter int unsigned FIN_BIT = 1,
    parameter int unsigned DEPTH = 8,
    parameter int unsigned LOOK = 3,
    parameter int unsigned TABLE_MAX = 256,
    parameter int unsigned PARTS = 1,
    parameter int unsigned READ_COPIES = 1,
    parameter int unsigned PUSH_COPIES = 1,
    localparam int unsigned CH_W = LEVEL > 1 ? LEVEL - 1 : 1,
    localparam int unsigned IN_W = CH_W + 1,
    localparam int unsigned LOOK_W = $clog2(LOOK + 1)
) (
    input  logic clk,
    input  logic rst_n,
    input  logic clear,
    output logic clearing,

    // Read of both inputs of one channel
    input  logic                              rd_valid,
    input  logic [       CH_W-1:0]            rd_chan,
    input  logic [READ_COPIES-1:0][ CH_W-1:0] rd_chan_copy,
    output logic [       LOOK-1:0][ENT_W-1:0] snap_a,
    output logic [       LOOK-1:0][ENT_W-1:0] snap_b,
    output logic [     LOOK_W-1:0]            snap_cnt_a,
    output logic [     LOOK_W-1:0]            snap_cnt_b,

    // Live state of one channel, and its address a cycle ahead
    input  logic [CH_W-1:0] q_chan,
    input  logic [CH_W-1:0] q_next_chan,
    output logic            q_a_some,
    output logic            q_a_more,
    output logic            q_a_fin,
    output logic            q_b_some,
    output logic            q_b_more,
    output logic            q_b_fin,

    // Pop decided by the cell
    input logic            pop_valid,
    input logic [IN_W-1:0] pop_idx,

    // Push from the cell below, and its input a cycle ahead
    input logic                             push_valid,
    input logic [       IN_W-1:0]           push_idx,
    input logic [PUSH_COPIES-1:0][CH_W-1:0] push_chan_copy,
    input logic [      ENT_W-1:0]           push_ent,
    input logic [       IN_W-1:0]           push_next_idx,

    // Channel touched by the push
    output logic            wake_valid,
    output logic [CH_W-1:0] wake_chan,
    output logic [CH_W-1:0] wake_next_chan,
    output logic            wake_a_ok,
    output logic            wake_b_ok,
    output logic            wake_to_a,
    output logic            wake_to_b,

    // Table word that failed parity
    output logic            table_bad,
    output logic [CH_W-1:0] table_chan
);

  localparam int unsigned NIN = 2 ** IN_W;
  localparam int unsigned NCH = 2 ** CH_W;
  localparam int unsigned NB = LOOK > 2 ? 4 : 2;
  localparam int unsigned WPB = DEPTH / NB;
  localparam int unsigned WPB_W = WPB > 1 ? $clog2(WPB) : 1;
  localparam int unsigned BANK_DEPTH = NCH * WPB;
  localparam int unsigned BA_W = $clog2(BANK_DEPTH);
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned NB_W = $clog2(NB);
  localparam bit TABLE_RAM = NIN > TABLE_MAX;
  localparam int unsigned PART_W = (ENT_W + PARTS - 1) / PARTS;
  localparam int unsigned LOW_W = PARTS > 1 ? PART_W : ENT_W;

  // Bank read and write positions, set by the table form below
  logic bank_re;
  logic [2*NB*PARTS-1:0][CH_W-1:0] bank_chan;
  logic [2*NB-1:0][PTR_W-1:0] bank_head;
  logic [1:0][CNT_W-1:0] bank_count;
  logic [PTR_W-1:0] wr_slot;
  logic push_store;

  logic [1:0][NB_W-1:0] snap_rot;
  logic [ENT_W-1:0] bank_rd[2][NB];

  assign push_store = push_valid && !push_ent[FIN_BIT];

  // Bank address of slot
  function automatic logic [BA_W-1:0] bank_addr(logic [CH_W-1:0] chan, logic [PTR_W-1:0] slot);
    logic [WPB_W-1:0] word;
    logic [  PTR_W:0] wide;
    wide = {1'b0, slot};
    word = WPB_W'(wide >> NB_W);
    if (WPB > 1) return BA_W'({chan, word});
    else return BA_W'(chan);
  endfunction

  // Bank arrays, one per side and slot residue
  for (genvar side = 0; side < 2; side++) begin : g_side
    for (genvar bank = 0; bank < NB; bank++) begin : g_bank
      localparam int unsigned PUSH_COPY = PUSH_COPIES > side * NB + bank ? side * NB + bank : 0;

      logic [PTR_W-1:0] base;
      logic [PTR_W-1:0] slot;
      logic we;

      assign base = bank_head[side*NB+bank];
      assign slot = PTR_W'(base + PTR_W'((NB_W'(bank) - NB_W'(base)) & NB_W'(NB - 1)));
      assign we   = push_store && push_idx[0] == 1'(side) && NB_W'(wr_slot) == NB_W'(bank);

      logic [ENT_W-1:0] rd_word;

      // Keep the low part in u_ram and split the rest by width, each part read from its own
      // channel copy, so that no copy drives the address pins of a whole macro tile
      ibs_ram_1r1w #(
          .WIDTH(LOW_W),
          .DEPTH(BANK_DEPTH)
      ) u_ram (
          .clk  (clk),
          .we   (we),
          .waddr(bank_addr(push_chan_copy[PUSH_COPY], wr_slot)),
          .wdata(push_ent[LOW_W-1:0]),
          .re   (bank_re),
          .raddr(bank_addr(bank_chan[(side*NB+bank)*PARTS], slot)),
          .rdata(rd_word[LOW_W-1:0])
      );

      for (genvar part = 1; part < PARTS; part++) begin : g_part
        localparam int unsigned LSB = part * PART_W;
        localparam int unsigned WIDTH = ENT_W - LSB < PART_W ? ENT_W - LSB : PART_W;

        ibs_ram_1r1w #(
            .WIDTH(WIDTH),
            .DEPTH(BANK_DEPTH)
        ) u_ram (
            .clk  (clk),
            .we   (we),
            .waddr(bank_addr(push_chan_copy[PUSH_COPY], wr_slot)),
            .wdata(push_ent[LSB+:WIDTH]),
            .re   (bank_re),
            .raddr(bank_addr(bank_chan[(side*NB+bank)*PARTS+part], slot)),
            .rdata(rd_word[LSB+:WIDTH])
        );
      end

      assign bank_rd[side][bank] = rd_word;
    end
  end

  function automatic logic [LOOK_W-1:0] visible(logic [CNT_W-1:0] count);
    return count > CNT_W'(LOOK) ? LOOK_W'(LOOK) : LOOK_W'(count);
  endfunction

  // Order bank data from the head
  always_comb begin
    for (int unsigned o = 0; o < LOOK; o++) begin
      snap_a[o] = bank_rd[0][NB_W'(snap_rot[0]+NB_W'(o))];
      snap_b[o] = bank_rd[1][NB_W'(snap_rot[1]+NB_W'(o))];
    end
  end

  assign wake_chan = push_idx[IN_W-1:1];
  assign wake_next_chan = push_next_idx[IN_W-1:1];
  assign wake_to_a = !push_idx[0];
  assign wake_to_b = push_idx[0];

  if (!TABLE_RAM) begin : g_flop
    logic [PTR_W-1:0] rd_ptr[NIN];
    logic [CNT_W-1:0] count[NIN];
    logic fin[NIN];

    // Read the pointers with the banks, each bank from its own channel copy
    localparam int unsigned TABLE_COPY = READ_COPIES > 2 * NB ? 2 * NB : 0;

    if (PARTS != 1) begin : g_parts
      $error("a store with flop tables keeps its banks whole");
    end

    logic [CH_W-1:0] table_rd_chan;
    logic [1:0][PTR_W-1:0] bank_base;

    assign bank_re = rd_valid;
    assign table_rd_chan = rd_chan_copy[TABLE_COPY];

    for (genvar b = 0; b < 2 * NB; b++) begin : g_bank_chan
      localparam int unsigned READ_COPY = READ_COPIES > b ? b : 0;
      assign bank_chan[b] = rd_chan_copy[READ_COPY];
      assign bank_head[b] = rd_ptr[{bank_chan[b], 1'(b/NB)}];
    end

    assign bank_base[0] = rd_ptr[{table_rd_chan, 1'b0}];
    assign bank_base[1] = rd_ptr[{table_rd_chan, 1'b1}];
    assign bank_count[0] = count[{table_rd_chan, 1'b0}];
    assign bank_count[1] = count[{table_rd_chan, 1'b1}];
    assign wr_slot = PTR_W'(rd_ptr[push_idx] + PTR_W'(count[push_idx]));

    // Snapshot counts and rotation
    logic [1:0][NB_W-1:0] rot_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        snap_cnt_a <= '0;
        snap_cnt_b <= '0;
        rot_q <= '0;
      end else begin
        snap_cnt_a <= visible(bank_count[0]);
        snap_cnt_b <= visible(bank_count[1]);
        rot_q[0]   <= NB_W'(bank_base[0]);
        rot_q[1]   <= NB_W'(bank_base[1]);
      end
    end

    assign snap_rot = rot_q;

    // Live state
    assign q_a_some = count[{q_chan, 1'b0}] != '0;
    assign q_b_some = count[{q_chan, 1'b1}] != '0;
    assign q_a_more = count[{q_chan, 1'b0}] > CNT_W'(1);
    assign q_b_more = count[{q_chan, 1'b1}] > CNT_W'(1);
    assign q_a_fin = fin[{q_chan, 1'b0}] && count[{q_chan, 1'b0}] == '0;
    assign q_b_fin = fin[{q_chan, 1'b1}] && count[{q_chan, 1'b1}] == '0;

    // Wake the pushed channel
    assign wake_valid = push_valid;
    assign wake_a_ok = !push_idx[0] || count[{push_idx[IN_W-1:1], 1'b0}] != '0
        || fin[{push_idx[IN_W-1:1], 1'b0}];
    assign wake_b_ok = push_idx[0] || count[{push_idx[IN_W-1:1], 1'b1}] != '0
        || fin[{push_idx[IN_W-1:1], 1'b1}];

    // Pointer, count and finished tables
    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        for (int unsigned i = 0; i < NIN; i++) begin
          rd_ptr[i] <= '0;
          count[i] <= '0;
          fin[i] <= 1'b0;
        end
      end else begin
        if (pop_valid) begin
          rd_ptr[pop_idx] <= rd_ptr[pop_idx] + 1'b1;
        end
        for (int unsigned i = 0; i < NIN; i++) begin
          count[i] <= count[i] + CNT_W'(push_store && push_idx == IN_W'(i))
              - CNT_W'(pop_valid && pop_idx == IN_W'(i));
        end
        if (push_valid && push_ent[FIN_BIT]) begin
          fin[push_idx] <= 1'b1;
        end
      end
    end

    assign clearing   = 1'b0;
    assign table_bad  = 1'b0;
    assign table_chan = '0;

    logic unused_next;
    assign unused_next = ^{q_next_chan, push_next_idx, rd_chan, push_chan_copy};
  end else begin : g_ram
    localparam int unsigned PORTS = 3;
    localparam int unsigned PORT_ITEM = 0;
    localparam int unsigned PORT_LIVE = 1;
    localparam int unsigned PORT_PUSH = 2;

    // Read pointers, written only by pops
    typedef struct packed {logic [1:0][CNT_W-1:0] ptr;} pop_word_t;

    // Write pointers and finished marks, written only by pushes
    typedef struct packed {
      logic [1:0] fin;
      logic [1:0][CNT_W-1:0] ptr;
    } push_word_t;

    logic pop_clearing;
    logic push_clearing;
    logic pop_we;
    pop_word_t pop_wdata;
    logic push_we;
    push_word_t push_wdata;

    logic [PORTS-1:0] port_re;
    logic [PORTS-1:0][CH_W-1:0] port_raddr;
    pop_word_t [PORTS-1:0] pop_rdata;
    push_word_t [PORTS-1:0] push_rdata;
    logic [PORTS-1:0] pop_bad;
    logic [PORTS-1:0] push_bad;

    // Read each bank and the item port of the tables from a channel copy of their own
    localparam int unsigned TABLE_COPY = READ_COPIES > 2 * NB * PARTS ? 2 * NB * PARTS : 0;

    assign port_re[PORT_ITEM] = rd_valid;
    assign port_raddr[PORT_ITEM] = rd_chan_copy[TABLE_COPY];
    assign port_re[PORT_LIVE] = 1'b1;
    assign port_raddr[PORT_LIVE] = q_next_chan;
    assign port_re[PORT_PUSH] = 1'b1;
    assign port_raddr[PORT_PUSH] = push_next_idx[IN_W-1:1];

    // The item read takes no bypass, because the banks it runs beside see only earlier
    // pushes and the cell counts its own pops still in flight
    ibs_tree_table #(
        .WIDTH  ($bits(pop_word_t)),
        .DEPTH  (NCH),
        .PORTS  (PORTS),
        .FORWARD(3'b110)
    ) u_pop (
        .clk     (clk),
        .rst_n   (rst_n),
        .clear   (clear),
        .clearing(pop_clearing),
        .we      (pop_we),
        .waddr   (pop_idx[IN_W-1:1]),
        .wdata   (pop_wdata),
        .re      (port_re),
        .raddr   (port_raddr),
        .rdata   (pop_rdata),
        .rbad    (pop_bad)
    );

    ibs_tree_table #(
        .WIDTH  ($bits(push_word_t)),
        .DEPTH  (NCH),
        .PORTS  (PORTS),
        .FORWARD(3'b110)
    ) u_push (
        .clk     (clk),
        .rst_n   (rst_n),
        .clear   (clear),
        .clearing(push_clearing),
        .we      (push_we),
        .waddr   (push_idx[IN_W-1:1]),
        .wdata   (push_wdata),
        .re      (port_re),
        .raddr   (port_raddr),
        .rdata   (push_rdata),
        .rbad    (push_bad)
    );

    assign clearing = pop_clearing || push_clearing;

    logic unused_next;
    assign unused_next = push_next_idx[0];

    function automatic logic [CNT_W-1:0] held(logic [1:0][CNT_W-1:0] pushed,
                                              logic [1:0][CNT_W-1:0] popped, logic side);
      return pushed[side] - popped[side];
    endfunction

    // With one slot per bank word the bank address is the channel alone, so the banks are read
    // beside the tables and only the head rotation waits for the table word
    if (WPB != 1) begin : g_deep
      $error("a register-file store needs depth 2 and two entries read ahead");
    end

    // Item stage
    logic [CH_W-1:0] item_chan;

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        item_chan <= '0;
      end else begin
        item_chan <= rd_chan;
      end
    end

    assign bank_re   = rd_valid;
    assign bank_head = '0;

    for (genvar b = 0; b < 2 * NB * PARTS; b++) begin : g_bank_chan
      localparam int unsigned READ_COPY = READ_COPIES > b ? b : 0;
      assign bank_chan[b] = rd_chan_copy[READ_COPY];
    end

    always_comb begin
      for (int unsigned s = 0; s < 2; s++) begin
        bank_count[s] = held(push_rdata[PORT_ITEM].ptr, pop_rdata[PORT_ITEM].ptr, 1'(s));
        snap_rot[s]   = NB_W'(pop_rdata[PORT_ITEM].ptr[s]);
      end
    end

    assign snap_cnt_a = visible(bank_count[0]);
    assign snap_cnt_b = visible(bank_count[1]);

    // Live stage
    pop_word_t  live_pop;
    push_word_t live_push;

    assign live_pop  = pop_rdata[PORT_LIVE];
    assign live_push = push_rdata[PORT_LIVE];
    assign q_a_some  = held(live_push.ptr, live_pop.ptr, 1'b0) != '0;
    assign q_b_some  = held(live_push.ptr, live_pop.ptr, 1'b1) != '0;
    assign q_a_more  = held(live_push.ptr, live_pop.ptr, 1'b0) > CNT_W'(1);
    assign q_b_more  = held(live_push.ptr, live_pop.ptr, 1'b1) > CNT_W'(1);
    assign q_a_fin   = live_push.fin[0] && held(live_push.ptr, live_pop.ptr, 1'b0) == '0;
    assign q_b_fin   = live_push.fin[1] && held(live_push.ptr, live_pop.ptr, 1'b1) == '0;

    // Advance the popped side
    always_comb begin
      pop_we = pop_valid;
      pop_wdata = live_pop;
      pop_wdata.ptr[pop_idx[0]] = live_pop.ptr[pop_idx[0]] + 1'b1;
    end

    // Push stage
    pop_word_t  push_pop;
    push_word_t push_now;

    assign push_pop = pop_rdata[PORT_PUSH];
    assign push_now = push_rdata[PORT_PUSH];
    assign wr_slot  = PTR_W'(push_now.ptr[push_idx[0]]);

    // Store the entry or mark the input finished
    always_comb begin
      push_we = push_valid && !clearing;
      push_wdata = push_now;
      if (push_ent[FIN_BIT]) begin
        push_wdata.fin[push_idx[0]] = 1'b1;
      end else begin
        push_wdata.ptr[push_idx[0]] = push_now.ptr[push_idx[0]] + 1'b1;
      end
    end

    // Wake the pushed channel
    assign wake_valid = push_valid && !clearing;
    assign wake_a_ok = !push_idx[0] || held(
        push_now.ptr, push_pop.ptr, 1'b0
    ) != '0 || push_now.fin[0];
    assign wake_b_ok = push_idx[0] || held(
        push_now.ptr, push_pop.ptr, 1'b1
    ) != '0 || push_now.fin[1];

    // Check parity on every read that is used
    logic item_bad;
    logic live_bad;
    logic wake_bad;

    assign item_bad = pop_bad[PORT_ITEM] || push_bad[PORT_ITEM];
    assign live_bad = pop_bad[PORT_LIVE] || push_bad[PORT_LIVE];
    assign wake_bad = wake_valid && (pop_bad[PORT_PUSH] || push_bad[PORT_PUSH]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        table_bad  <= 1'b0;
        table_chan <= '0;
      end else begin
        table_bad <= item_bad || live_bad || wake_bad;
        if (wake_bad) begin
          table_chan <= wake_chan;
        end
        if (live_bad) begin
          table_chan <= q_chan;
        end
        if (item_bad) begin
          table_chan <= item_chan;
        end
      end
    end
  end

endmodule
