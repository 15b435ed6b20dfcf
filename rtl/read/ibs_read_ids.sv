// ARID pool

module ibs_read_ids
  import ibs_pkg::*;
#(
    parameter  int unsigned ID_COUNT = 128,
    localparam int unsigned SLOT_W   = $clog2(ID_COUNT)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                flush,
    input  logic                ar_load,
    input  logic                ar_load_ctrl,
    input  logic                ar_fire,
    input  logic                ar_pending_chunk,
    input  logic [AXI_ID_W-1:0] ar_id,
    input  logic                free_valid,
    input  logic [AXI_ID_W-1:0] free_id,
    input  logic                expire_valid,
    input  logic [AXI_ID_W-1:0] expire_id,
    input  logic                ctrl_expired,
    input  logic [AXI_ID_W-1:0] ctrl_id,
    output logic                cand_valid,
    output logic [AXI_ID_W-1:0] cand,
    output logic [ID_COUNT-1:0] r_open,
    output logic [ID_COUNT-1:0] stale,
    output logic [ID_COUNT-1:0] is_ctrl
);

  typedef logic [ID_COUNT-1:0] id_mask_t;

  id_mask_t id_busy;
  logic id_free;
  logic [AXI_ID_W-1:0] id_next;
  logic id_pick_valid;
  logic [SLOT_W-1:0] id_pick;
  id_mask_t id_alloc;
  id_mask_t id_release;
  id_mask_t stale_set;
  id_mask_t stale_keep;

  function automatic id_mask_t id_bit(input logic [AXI_ID_W-1:0] id);
    for (int i = 0; i < ID_COUNT; i++) begin
      id_bit[i] = SLOT_W'(id) == SLOT_W'(i);
    end
  endfunction

  // Pick the lowest free ARID a cycle ahead. The held candidate is left out of
  // the pick so the next one is ready when it is taken. With no candidate
  // held, an ARID returned by an RLAST handshake goes straight to the AR
  // register, so it is on the bus again in the next cycle.
  ibs_read_pick #(
      .COUNT(ID_COUNT)
  ) u_pick (
      .busy      (id_busy),
      .held      (id_free),
      .held_index(SLOT_W'(id_next)),
      .found     (id_pick_valid),
      .index     (id_pick)
  );

  assign cand_valid = id_free || free_valid;
  assign cand = id_free ? id_next : free_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_free <= 1'b0;
    end else if (!id_free || ar_load) begin
      id_free <= id_pick_valid || (free_valid && !(ar_load && !id_free));
    end
  end

  always_ff @(posedge clk) begin
    if (!id_free || ar_load) begin
      id_next <= id_pick_valid ? AXI_ID_W'(id_pick) : free_id;
    end
  end

  // Take ARIDs at AR load and return them at RLAST
  assign id_alloc   = ar_load ? id_bit(cand) : '0;
  assign id_release = free_valid ? id_bit(free_id) : '0;

  // An ID freed by RLAST in the cycle its deadline passes may already be
  // taken again, so the new burst must not inherit the stale mark.
  always_comb begin
    stale_set = '0;
    if (expire_valid && !(ar_load && cand == expire_id)) begin
      stale_set = stale_set | id_bit(expire_id);
    end
    if (ctrl_expired && !(ar_load && cand == ctrl_id)) begin
      stale_set = stale_set | id_bit(ctrl_id);
    end
  end

  assign stale_keep = (stale & ~id_alloc) | stale_set;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_busy <= '0;
      r_open  <= '0;
      stale   <= '0;
      is_ctrl <= '0;
    end else begin
      id_busy <= (id_busy & ~id_release) | id_alloc;
      is_ctrl <= (is_ctrl & ~id_alloc) | (ar_load_ctrl ? id_alloc : '0);
      r_open  <= (r_open | (ar_fire ? id_bit(ar_id) : '0)) & ~id_release;
      stale   <= stale_keep;

      // Leave every chunk burst still on the bus to return on its own RLAST
      if (flush) begin
        stale <= stale | (r_open & ~is_ctrl) | (ar_pending_chunk ? id_bit(ar_id) : '0);
      end
    end
  end

endmodule
