// Record beat buffer

module ibs_wr_record #(
    localparam int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    ibs_rec_wr_if.wr rec,
    input logic aw_open,
    input logic sink,
    input logic beat_pop,
    input logic retire,
    input logic retire_okay,
    output logic waiting,
    output logic load,
    output logic [ibs_pkg::AXI_ADDR_W-1:0] aw_addr,
    output logic [1:0] aw_len,
    output logic empty,
    output logic [ibs_pkg::AXI_DATA_W-1:0] head_data,
    output logic [ibs_pkg::AXI_STRB_W-1:0] head_strb
);
  import ibs_pkg::*;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
  } rec_beat_t;

  logic open;
  logic take;
  logic full;
  rec_beat_t head;
  // The count goes unread, and the head's last flag is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(DEPTH+1)-1:0] fill;
  logic head_last;
  /* verilator lint_on UNUSEDSIGNAL */

  // Offer the first beat for an AW, then take the rest of the record
  assign waiting = rec.valid && !open;
  assign load = waiting && aw_open && !full;
  assign take = load || (open && rec.valid && !full);
  assign aw_addr = rec.addr;
  assign aw_len = 2'(rec.beats - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= 1'b0;
    end else if (load && !rec.last) begin
      open <= 1'b1;
    end else if (take && rec.last) begin
      open <= 1'b0;
    end
  end

  // Buffer beats from the AW on, so the next record's AW can go out while these beats
  // still wait for W. Back-to-back checkpoint bursts then keep W busy in every cycle.
  ibs_fifo #(
      .WIDTH($bits(rec_beat_t)),
      .DEPTH(DEPTH)
  ) u_beats (
      .clk  (clk),
      .rst_n(rst_n),
      .push (take),
      .wdata({rec.data, rec.strb, rec.last}),
      .pop  (beat_pop),
      .rdata(head),
      .full (full),
      .empty(empty),
      .count(fill)
  );

  assign head_data = head.data;
  assign head_strb = head.strb;
  assign head_last = head.last;

  // Report each record's outcome, failing it at its last beat when no ID is left
  assign rec.ready = take || sink;
  assign rec.done  = retire && retire_okay;
  assign rec.err   = (retire && !retire_okay) || (sink && rec.valid && rec.last);

endmodule
