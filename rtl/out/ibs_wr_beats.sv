// Write data beats in AW order

module ibs_wr_beats #(
    parameter int unsigned ORDER_DEPTH = 4,
    localparam int unsigned FILL_W = $clog2(ORDER_DEPTH + 1)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           aw_fire,
    input  logic                           aw_record,
    input  logic [                    1:0] aw_len,
    input  logic                           data_valid,
    input  logic [ibs_pkg::AXI_DATA_W-1:0] data_data,
    input  logic [ibs_pkg::AXI_STRB_W-1:0] data_strb,
    input  logic                           data_blank,
    output logic                           data_pop,
    input  logic                           rec_valid,
    input  logic [ibs_pkg::AXI_DATA_W-1:0] rec_data,
    input  logic [ibs_pkg::AXI_STRB_W-1:0] rec_strb,
    output logic                           rec_pop,
    output logic [             FILL_W-1:0] order_fill,
    output logic                           order_empty,
    output logic                           busy,
    output logic [ibs_pkg::AXI_DATA_W-1:0] m_axi_wr_wdata,
    output logic [ibs_pkg::AXI_STRB_W-1:0] m_axi_wr_wstrb,
    output logic                           m_axi_wr_wlast,
    output logic                           m_axi_wr_wvalid,
    input  logic                           m_axi_wr_wready
);
  import ibs_pkg::*;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } beat_t;

  typedef struct packed {
    logic record;
    logic [1:0] len;
  } order_t;

  // Full flag read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic order_full;
  /* verilator lint_on UNUSEDSIGNAL */
  order_t order_head;
  logic order_pop;
  logic [1:0] beat;
  logic up_valid;
  logic up_ready;
  logic up_fire;
  beat_t up_beat;
  logic up_last;
  logic skid_valid;
  beat_t skid_beat;
  logic skid_last;
  logic w_take;

  // Queue W work in AW order
  ibs_fifo #(
      .WIDTH($bits(order_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk  (clk),
      .rst_n(rst_n),
      .push (aw_fire),
      .wdata({aw_record, aw_len}),
      .pop  (order_pop),
      .rdata(order_head),
      .full (order_full),
      .empty(order_empty),
      .count(order_fill)
  );

  // Take the next beat from the data FIFO or the record buffer
  always_comb begin
    up_valid = 1'b0;
    up_beat.data = data_data;
    up_beat.strb = data_blank ? '0 : data_strb;
    if (!order_empty) begin
      if (order_head.record) begin
        up_valid = rec_valid;
        up_beat.data = rec_data;
        up_beat.strb = rec_strb;
      end else begin
        up_valid = data_valid;
      end
    end
  end

  assign up_last   = beat == order_head.len;
  assign up_ready  = !skid_valid;
  assign up_fire   = up_valid && up_ready;
  assign data_pop  = up_fire && !order_head.record;
  assign rec_pop   = up_fire && order_head.record;
  assign order_pop = up_fire && up_last;

  // Count beats within the burst
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= '0;
    end else if (up_fire) begin
      beat <= up_last ? 2'd0 : beat + 1'b1;
    end
  end

  // Hold W in a skid pair so the sources never see WREADY
  assign w_take = m_axi_wr_wvalid && m_axi_wr_wready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_wr_wvalid <= 1'b0;
      skid_valid <= 1'b0;
    end else if (skid_valid) begin
      if (w_take) begin
        skid_valid <= 1'b0;
      end
    end else if (up_fire) begin
      if (m_axi_wr_wvalid && !w_take) begin
        skid_valid <= 1'b1;
      end else begin
        m_axi_wr_wvalid <= 1'b1;
      end
    end else if (w_take) begin
      m_axi_wr_wvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_valid) begin
      if (w_take) begin
        m_axi_wr_wdata <= skid_beat.data;
        m_axi_wr_wstrb <= skid_beat.strb;
        m_axi_wr_wlast <= skid_last;
      end
    end else if (up_fire) begin
      if (m_axi_wr_wvalid && !w_take) begin
        skid_beat <= up_beat;
        skid_last <= up_last;
      end else begin
        m_axi_wr_wdata <= up_beat.data;
        m_axi_wr_wstrb <= up_beat.strb;
        m_axi_wr_wlast <= up_last;
      end
    end
  end

  assign busy = m_axi_wr_wvalid || skid_valid;

endmodule
