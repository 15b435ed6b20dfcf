// Read scheduler checker

module ibs_read_chk
  import ibs_pkg::*;
#(
    parameter int unsigned ID_COUNT = RD_IDS
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [  AXI_ID_W-1:0] arid,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [           7:0] arlen,
    input logic                  arvalid,
    input logic                  arready,
    input logic [  AXI_ID_W-1:0] rid,
    input logic                  rlast,
    input logic                  rvalid,
    input logic                  rready,
    input logic                  beat_valid,
    input logic                  beat_ready,
    input logic [           1:0] beat_num,
    input logic                  chunk_valid,
    input logic [           1:0] chunk_first,
    input logic [           2:0] chunk_count,
    input logic                  arrive_valid,
    input logic                  rsp_valid,
    input logic                  rsp_last,
    input logic                  rsp_err,
    input logic [CTRL_TAG_W-1:0] rsp_tag,
    input err_t                  err,
    input logic [  ID_COUNT-1:0] id_busy,
    input logic [  ID_COUNT-1:0] r_open,
    input logic [           3:0] pick_ahead,
    input logic [           2:0] credits_out,
    input logic                  urgent_push,
    input logic                  urgent_full,
    input logic                  pick_valid,
    input logic [           2:0] picked_count,
    input logic                  burst_valid,
    input logic                  alloc_take,
    input logic [           3:0] line_valid
);

  localparam int unsigned SLOT_W = $clog2(ID_COUNT);

  logic [ID_COUNT-1:0] outstanding;

  // Track IDs from the AR handshake to an RLAST with that ID
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      for (int i = 0; i < ID_COUNT; i++) begin
        if (rvalid && rready && rlast && 32'(rid) == i) begin
          outstanding[i] <= 1'b0;
        end
        if (arvalid && arready && 32'(arid) == i) begin
          outstanding[i] <= 1'b1;
        end
      end
    end
  end

  // No ARID reused while outstanding
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> 32'(arid) < ID_COUNT && !outstanding[SLOT_W'(arid)])
  else $error("ARID %0d issued while outstanding", arid);

  // Ports quiet in reset
  assert property (@(posedge clk) !rst_n |=> !arvalid && !rready);

  // AR held stable until taken
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      arid
  ) && $stable(
      araddr
  ) && $stable(
      arlen
  ));

  // Chunk bursts and control reads stay inside one 256-byte block
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> araddr[5:0] == '0 && arlen < 8'd4 && 32'(araddr[7:6]) + 32'(arlen) < 4);

  // Beats to staging held until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !beat_ready |=> beat_valid && $stable(
      beat_num
  ));

  // Chunk events name at most the four slots of a chunk
  assert property (@(posedge clk) disable iff (!rst_n)
      chunk_valid |-> 32'(chunk_first) + 32'(chunk_count) <= 4);

  // Arrived counts move only with a chunk event
  assert property (@(posedge clk) disable iff (!rst_n) arrive_valid |-> chunk_valid);

  // A failed control read is one last response
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && rsp_err |-> rsp_last);

  // Beats of one control read follow each other under one tag
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !rsp_last |=> rsp_valid && $stable(
      rsp_tag
  ));

  // Errors name this unit
  assert property (@(posedge clk) disable iff (!rst_n) err.valid |-> err.unit == UNIT_READ);

  // An ID with a burst on the bus stays out of the pool
  assert property (@(posedge clk) disable iff (!rst_n) (r_open & ~id_busy) == '0);

  // The pick-ahead holds at most four bursts, and every pick finds its place
  assert property (@(posedge clk) disable iff (!rst_n) pick_ahead <= 4'd4);
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(picked_count) + 32'(credits_out) <= 4);
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> credits_out != '0)
  else $error("pick without a credit");

  // One urgent request per run fits the urgent queue
  assert property (@(posedge clk) disable iff (!rst_n) urgent_push |-> !urgent_full);

  // A burst that carries an entry to merge takes its lines with it
  assert property (@(posedge clk) disable iff (!rst_n) burst_valid && line_valid != '0 |->
      alloc_take);

endmodule

bind ibs_read_sched ibs_read_chk #(
    .ID_COUNT(ID_COUNT)
) u_read_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .arid        (m_axi_rd_arid),
    .araddr      (m_axi_rd_araddr),
    .arlen       (m_axi_rd_arlen),
    .arvalid     (m_axi_rd_arvalid),
    .arready     (m_axi_rd_arready),
    .rid         (m_axi_rd_rid),
    .rlast       (m_axi_rd_rlast),
    .rvalid      (m_axi_rd_rvalid),
    .rready      (m_axi_rd_rready),
    .beat_valid  (beat.valid),
    .beat_ready  (beat.ready),
    .beat_num    (beat.beat),
    .chunk_valid (chunk.valid),
    .chunk_first (chunk.first),
    .chunk_count (chunk.count),
    .arrive_valid(arrive.valid),
    .rsp_valid   (ctrl.rsp_valid),
    .rsp_last    (ctrl.rsp_last),
    .rsp_err     (ctrl.rsp_err),
    .rsp_tag     (ctrl.rsp_tag),
    .err         (err.err),
    .id_busy     (u_ids.id_busy),
    .r_open      (r_open),
    .pick_ahead  (u_issue.bursts),
    .credits_out (3'(u_issue.credits_out)),
    .urgent_push (u_issue.urgent_push),
    .urgent_full (u_issue.urgent_full),
    .pick_valid  (pick.valid),
    .picked_count(3'(u_issue.picked_count)),
    .burst_valid (u_issue.burst_valid),
    .alloc_take  (alloc.take),
    .line_valid  (u_issue.burst_info.line_valid)
);
