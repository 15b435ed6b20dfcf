// AR queues and AR stage

module ibs_read_ar
  import ibs_pkg::*;
  import ibs_read_pkg::*;
#(
    parameter  int unsigned AR_DEPTH = 4,
    localparam int unsigned AR_CNT_W = $clog2(AR_DEPTH + 1)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      stop,
    input  logic                      flush,
    input  logic                      burst_valid,
    input  logic                      burst_urgent,
    input  logic     [ TAG_IDX_W-1:0] burst_tag,
    input  logic     [    LINE_W-1:0] burst_line,
    input  logic     [           1:0] burst_len,
    input  logic                      retry_hold,
    input  request_t                  retry_hold_req,
    input  logic                      ctrl_send,
    input  logic                      ctrl_send_retry,
    input  logic     [CTRL_TAG_W-1:0] ctrl_slot,
    input  logic     [    LINE_W-1:0] ctrl_line,
    input  logic     [           1:0] ctrl_len,
    input  logic                      id_cand_valid,
    input  logic     [  AXI_ID_W-1:0] id_cand,
    output logic     [  AR_CNT_W-1:0] normal_count,
    output logic     [  AR_CNT_W-1:0] urgent_count,
    output logic                      queue_empty,
    output logic                      queue_drop,
    output logic     [ TAG_IDX_W-1:0] queue_tag,
    output logic                      load,
    output logic                      load_retry,
    output logic                      load_ctrl,
    output logic     [ TAG_IDX_W-1:0] load_tag,
    output logic                      fire,
    output logic                      valid_q,
    output logic     [  AXI_ID_W-1:0] id_q,
    output logic     [ TAG_IDX_W-1:0] tag_q,
    output logic                      retry_q,
    output logic                      ctrl_q,
    output logic     [  AXI_ID_W-1:0] m_axi_rd_arid,
    output logic     [AXI_ADDR_W-1:0] m_axi_rd_araddr,
    output logic     [           7:0] m_axi_rd_arlen,
    output logic     [           2:0] m_axi_rd_arsize,
    output logic     [           1:0] m_axi_rd_arburst,
    output logic     [           3:0] m_axi_rd_arcache,
    output logic     [           2:0] m_axi_rd_arprot,
    output logic                      m_axi_rd_arvalid,
    input  logic                      m_axi_rd_arready
);

  request_t req_q;
  logic pop;
  request_t head;
  request_t burst_req;
  logic normal_pop;
  request_t normal_head;
  logic normal_empty;
  logic urgent_pop;
  request_t urgent_head;
  logic urgent_empty;
  logic source;

  // Chunk bursts wait here for an ARID and the AR channel, urgent ones first
  assign burst_req = {burst_tag, burst_line, burst_len};
  assign queue_empty = urgent_empty && normal_empty;
  assign head = urgent_empty ? normal_head : urgent_head;
  assign queue_drop = stop && !queue_empty;
  assign queue_tag = head.tag;
  assign urgent_pop = pop && !urgent_empty;
  assign normal_pop = pop && urgent_empty;

  // Unused FIFO status outputs are left open.
  /* verilator lint_off PINCONNECTEMPTY */
  ibs_fifo #(
      .WIDTH($bits(request_t)),
      .DEPTH(AR_DEPTH)
  ) u_arq_urgent (
      .clk  (clk),
      .rst_n(rst_n && !flush),
      .push (burst_valid && burst_urgent && !flush),
      .wdata(burst_req),
      .pop  (urgent_pop),
      .rdata(urgent_head),
      .full (),
      .empty(urgent_empty),
      .count(urgent_count)
  );

  ibs_fifo #(
      .WIDTH($bits(request_t)),
      .DEPTH(AR_DEPTH)
  ) u_arq_normal (
      .clk  (clk),
      .rst_n(rst_n && !flush),
      .push (burst_valid && !burst_urgent && !flush),
      .wdata(burst_req),
      .pop  (normal_pop),
      .rdata(normal_head),
      .full (),
      .empty(normal_empty),
      .count(normal_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Retries go first, then control reads, then urgent and normal chunks
  assign load_retry = retry_hold;
  assign load_ctrl = !retry_hold && ctrl_send;
  assign source = retry_hold || ctrl_send || !queue_empty;
  assign load = (!valid_q || m_axi_rd_arready) && !stop && id_cand_valid && source;
  assign fire = valid_q && m_axi_rd_arready;
  assign pop = queue_drop || (load && !load_retry && !load_ctrl);
  assign load_tag = load_retry ? retry_hold_req.tag : load_ctrl ? TAG_IDX_W'(ctrl_slot) : head.tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (load) begin
      valid_q <= 1'b1;
    end else if (fire) begin
      valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      id_q <= id_cand;
      retry_q <= load_retry || (load_ctrl && ctrl_send_retry);
      ctrl_q <= load_ctrl;
      if (load_retry) begin
        req_q <= retry_hold_req;
      end else if (load_ctrl) begin
        req_q <= {TAG_IDX_W'(ctrl_slot), ctrl_line, ctrl_len};
      end else begin
        req_q <= head;
      end
    end
  end

  // Drive the AR channel from flops
  assign tag_q = req_q.tag;
  assign m_axi_rd_arvalid = valid_q;
  assign m_axi_rd_arid = id_q;
  assign m_axi_rd_araddr = {req_q.line, 6'd0};
  assign m_axi_rd_arlen = {6'd0, req_q.len};
  assign m_axi_rd_arsize = AXSIZE_64B;
  assign m_axi_rd_arburst = AXBURST_INCR;
  assign m_axi_rd_arcache = AXCACHE_NORMAL;
  assign m_axi_rd_arprot = AXPROT_DATA;

endmodule
