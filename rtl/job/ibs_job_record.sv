// Job completion and error records

module ibs_job_record
  import ibs_pkg::*;
  import ibs_job_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ibs_rec_wr_if.src rec,

    // Record contents
    input logic request,
    input reason_t reason,
    input logic [7:0] flags,
    input logic [15:0] tag,
    input logic [7:0] opcode,
    input logic [63:0] cycles,
    input logic started,
    input logic [CNT_W-1:0] in_count,
    input logic [CRC_W-1:0] in_sum,
    input logic [CNT_W-1:0] out_count,
    input logic [CRC_W-1:0] out_sum,

    // Result rings
    input logic [AXI_ADDR_W-1:0] eq_base,
    input logic [3:0] eq_size,
    input logic [RING_IDX_W-1:0] eq_head,
    input logic [AXI_ADDR_W-1:0] cq_base,
    input logic [3:0] cq_size,
    input logic [RING_IDX_W-1:0] cq_head,
    output logic [RING_IDX_W-1:0] eq_tail,
    output logic [RING_IDX_W-1:0] cq_tail,
    output logic eq_written,
    output logic eq_dropped,
    output logic cq_written,
    output logic cq_wait,
    output logic finish
);

  typedef enum logic [2:0] {
    R_IDLE,
    R_EQ_WRITE,
    R_EQ_WAIT,
    R_CQ_SLOT,
    R_CQ_WRITE,
    R_CQ_WAIT
  } rec_state_e;

  rec_state_e state;
  record_t record;
  logic rec_valid;
  logic [AXI_ADDR_W-1:0] rec_addr;
  record_t rec_data;
  logic eq_slot;
  logic [RING_IDX_W-1:0] eq_mask;
  logic [RING_IDX_W-1:0] cq_mask;
  logic eq_full;
  logic cq_full;
  logic eq_advance;
  logic eq_drop;
  logic cq_advance;
  logic [AXI_ADDR_W-1:0] eq_addr;
  logic [AXI_ADDR_W-1:0] cq_addr;

  // Ring masks and occupancy
  assign eq_mask = RING_IDX_W'((17'd1 << eq_size) - 17'd1);
  assign cq_mask = RING_IDX_W'((17'd1 << cq_size) - 17'd1);
  assign eq_full = ((eq_tail + 1'b1) & eq_mask) == (eq_head & eq_mask);
  assign cq_full = ((cq_tail + 1'b1) & cq_mask) == (cq_head & cq_mask);
  assign eq_addr = eq_base + AXI_ADDR_W'({eq_tail, 6'd0});
  assign cq_addr = cq_base + AXI_ADDR_W'({cq_tail, 6'd0});

  // Format the record
  always_comb begin
    record = '0;
    record.tag = tag;
    record.opcode = opcode;
    record.status = reason.valid ? reason.status : ST_GOOD;
    record.unit = reason.unit;
    record.code = reason.code;
    record.run = reason.run;
    record.offset = reason.offset;
    record.flags = flags;
    record.cycles = cycles;
    if (started) begin
      record.out_count = out_count;
      record.out_sum = out_sum;
      record.in_count = in_count;
      record.in_sum = in_sum;
    end
  end

  // The first cycle of a request takes the error-ring slot
  assign eq_slot = state == R_IDLE && request;
  assign eq_drop = eq_slot && reason.status == ST_FAILED && eq_full;
  assign eq_advance = state == R_EQ_WAIT && rec.done;
  assign cq_advance = state == R_CQ_WAIT && rec.done;
  assign cq_wait = state == R_CQ_SLOT && cq_full;
  assign finish = state == R_CQ_WAIT && (rec.done || rec.err);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= R_IDLE;
      rec_valid <= 1'b0;
    end else begin
      unique case (state)
        R_IDLE: begin
          if (eq_slot) begin
            if (reason.status != ST_FAILED || eq_full) begin
              state <= R_CQ_SLOT;
            end else begin
              rec_valid <= 1'b1;
              rec_addr <= eq_addr;
              rec_data <= record;
              state <= R_EQ_WRITE;
            end
          end
        end

        R_EQ_WRITE: begin
          if (rec.ready) begin
            rec_valid <= 1'b0;
            state <= R_EQ_WAIT;
          end
        end

        R_EQ_WAIT: begin
          if (rec.done || rec.err) begin
            state <= R_CQ_SLOT;
          end
        end

        R_CQ_SLOT: begin
          if (!cq_full) begin
            rec_valid <= 1'b1;
            rec_addr <= cq_addr;
            rec_data <= record;
            state <= R_CQ_WRITE;
          end
        end

        R_CQ_WRITE: begin
          if (rec.ready) begin
            rec_valid <= 1'b0;
            state <= R_CQ_WAIT;
          end
        end

        R_CQ_WAIT: begin
          if (rec.done || rec.err) begin
            state <= R_IDLE;
          end
        end

        default: state <= R_IDLE;
      endcase
    end
  end

  // Advance the result rings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eq_tail <= '0;
      cq_tail <= '0;
      eq_written <= 1'b0;
      eq_dropped <= 1'b0;
      cq_written <= 1'b0;
    end else begin
      eq_written <= eq_advance;
      eq_dropped <= eq_drop;
      cq_written <= cq_advance;
      if (eq_advance) begin
        eq_tail <= (eq_tail + 1'b1) & eq_mask;
      end
      if (cq_advance) begin
        cq_tail <= (cq_tail + 1'b1) & cq_mask;
      end
    end
  end

  assign rec.valid = rec_valid;
  assign rec.addr  = rec_addr;
  assign rec.data  = rec_data;
  assign rec.strb  = '1;
  assign rec.beats = 3'd1;
  assign rec.last  = 1'b1;

endmodule
