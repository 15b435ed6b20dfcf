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
  always_comb begin
    id_alloc   = '0;
    id_release = '0;
    if (ar_load) begin
      id_alloc[SLOT_W'(cand)] = 1'b1;
    end
    if (free_valid) begin
      id_release[SLOT_W'(free_id)] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_busy <= '0;
      r_open  <= '0;
      stale   <= '0;
      is_ctrl <= '0;
    end else begin
      id_busy <= (id_busy & ~id_release) | id_alloc;
      if (ar_load) begin
        is_ctrl[SLOT_W'(cand)] <= ar_load_ctrl;
        stale[SLOT_W'(cand)]   <= 1'b0;
      end
      if (ar_fire) begin
        r_open[SLOT_W'(ar_id)] <= 1'b1;
      end
      if (free_valid) begin
        r_open[SLOT_W'(free_id)] <= 1'b0;
      end

      // An ID freed by RLAST in the cycle its deadline passes may already be
      // taken again, so the new burst must not inherit the stale mark.
      if (expire_valid && !(ar_load && cand == expire_id)) begin
        stale[SLOT_W'(expire_id)] <= 1'b1;
      end
      if (ctrl_expired && !(ar_load && cand == ctrl_id)) begin
        stale[SLOT_W'(ctrl_id)] <= 1'b1;
      end

      // Leave every chunk burst still on the bus to return on its own RLAST
      if (flush) begin
        stale <= stale | (r_open & ~is_ctrl);
        if (ar_pending_chunk) begin
          stale[SLOT_W'(ar_id)] <= 1'b1;
        end
      end
    end
  end

endmodule
