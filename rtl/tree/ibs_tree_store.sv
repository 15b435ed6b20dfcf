// Tree cell input FIFO storage

module ibs_tree_store #(
    parameter int unsigned LEVEL = 1,
    parameter int unsigned ENT_W = 152,
    parameter int unsigned FIN_BIT = 1,
    parameter int unsigned DEPTH = 8,
    parameter int unsigned LOOK = 3,
    localparam int unsigned CH_W = LEVEL > 1 ? LEVEL - 1 : 1,
    localparam int unsigned IN_W = CH_W + 1,
    localparam int unsigned LOOK_W = $clog2(LOOK + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Read of both inputs of one channel
    input  logic                         rd_valid,
    input  logic [  CH_W-1:0]            rd_chan,
    output logic [  LOOK-1:0][ENT_W-1:0] snap_a,
    output logic [  LOOK-1:0][ENT_W-1:0] snap_b,
    output logic [LOOK_W-1:0]            snap_cnt_a,
    output logic [LOOK_W-1:0]            snap_cnt_b,

    // Live state of one channel
    input  logic [CH_W-1:0] q_chan,
    output logic            q_a_some,
    output logic            q_a_fin,
    output logic            q_b_some,
    output logic            q_b_fin,

    // Pop decided by the cell
    input logic            pop_valid,
    input logic [IN_W-1:0] pop_idx,

    // Push from the cell below
    input logic             push_valid,
    input logic [ IN_W-1:0] push_idx,
    input logic [ENT_W-1:0] push_ent,

    // Channel touched by the push
    output logic            wake_valid,
    output logic [CH_W-1:0] wake_chan,
    output logic            wake_a_ok,
    output logic            wake_b_ok
);

  localparam int unsigned NIN = 2 ** IN_W;
  localparam int unsigned NB = LOOK > 2 ? 4 : 2;
  localparam int unsigned WPB = DEPTH / NB;
  localparam int unsigned WPB_W = WPB > 1 ? $clog2(WPB) : 1;
  localparam int unsigned BANK_DEPTH = (2 ** CH_W) * WPB;
  localparam int unsigned BA_W = $clog2(BANK_DEPTH);
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned NB_W = $clog2(NB);

  logic [PTR_W-1:0] rd_ptr[NIN];
  logic [CNT_W-1:0] count[NIN];
  logic fin[NIN];

  logic [IN_W-1:0] idx_a;
  logic [IN_W-1:0] idx_b;
  logic [NB_W-1:0] rot_a_q;
  logic [NB_W-1:0] rot_b_q;
  logic [ENT_W-1:0] bank_rd[2][NB];

  logic [PTR_W-1:0] wr_slot;
  logic push_store;

  assign idx_a = {rd_chan, 1'b0};
  assign idx_b = {rd_chan, 1'b1};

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
  assign wr_slot = PTR_W'(rd_ptr[push_idx] + PTR_W'(count[push_idx]));
  assign push_store = push_valid && !push_ent[FIN_BIT];

  for (genvar side = 0; side < 2; side++) begin : g_side
    for (genvar bank = 0; bank < NB; bank++) begin : g_bank
      logic [PTR_W-1:0] base;
      logic [PTR_W-1:0] slot;
      logic we;

      assign base = side == 0 ? rd_ptr[idx_a] : rd_ptr[idx_b];
      assign slot = PTR_W'(base + PTR_W'((NB_W'(bank) - NB_W'(base)) & NB_W'(NB - 1)));
      assign we   = push_store && push_idx[0] == 1'(side) && NB_W'(wr_slot) == NB_W'(bank);

      ibs_ram_1r1w #(
          .WIDTH(ENT_W),
          .DEPTH(BANK_DEPTH)
      ) u_ram (
          .clk  (clk),
          .we   (we),
          .waddr(bank_addr(push_idx[IN_W-1:1], wr_slot)),
          .wdata(push_ent),
          .re   (rd_valid),
          .raddr(bank_addr(rd_chan, slot)),
          .rdata(bank_rd[side][bank])
      );
    end
  end

  // Snapshot counts and rotation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_cnt_a <= '0;
      snap_cnt_b <= '0;
      rot_a_q <= '0;
      rot_b_q <= '0;
    end else begin
      snap_cnt_a <= count[idx_a] > CNT_W'(LOOK) ? LOOK_W'(LOOK) : LOOK_W'(count[idx_a]);
      snap_cnt_b <= count[idx_b] > CNT_W'(LOOK) ? LOOK_W'(LOOK) : LOOK_W'(count[idx_b]);
      rot_a_q <= NB_W'(rd_ptr[idx_a]);
      rot_b_q <= NB_W'(rd_ptr[idx_b]);
    end
  end

  // Order bank data from the head
  always_comb begin
    for (int unsigned o = 0; o < LOOK; o++) begin
      snap_a[o] = bank_rd[0][NB_W'(rot_a_q+NB_W'(o))];
      snap_b[o] = bank_rd[1][NB_W'(rot_b_q+NB_W'(o))];
    end
  end

  // Live state
  assign q_a_some = count[{q_chan, 1'b0}] != '0;
  assign q_b_some = count[{q_chan, 1'b1}] != '0;
  assign q_a_fin = fin[{q_chan, 1'b0}] && count[{q_chan, 1'b0}] == '0;
  assign q_b_fin = fin[{q_chan, 1'b1}] && count[{q_chan, 1'b1}] == '0;

  // Wake the pushed channel
  assign wake_valid = push_valid;
  assign wake_chan = push_idx[IN_W-1:1];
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

endmodule
