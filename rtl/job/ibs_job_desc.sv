// Job descriptor check

module ibs_job_desc
  import ibs_pkg::*;
  import ibs_job_pkg::*;
#(
    parameter int unsigned LEVELS = 12
) (
    input logic clk,
    input logic capture,
    input logic clear,
    input logic [AXI_DATA_W-1:0] data,
    input logic check,
    output desc_t desc,
    output logic desc_ok
);

  localparam logic [15:0] MAX_RUNS = 16'(1 << LEVELS);

  // The checkpoint's count tables hold one count per tile of 2 x MAX_RUNS entries
  localparam logic [63:0] MAX_RF_ENTRIES = 64'(1) << (2 * LEVELS + 1);

  logic key_ok;
  logic src_chunk_aligned;
  logic opcode_ok;
  logic common_ok;
  logic merge_ok;
  logic runform_ok;
  logic resume_ok;

  // Hold the fetched descriptor
  always_ff @(posedge clk) begin
    if (clear) begin
      desc <= '0;
    end else if (capture) begin
      desc <= data;
    end
  end

  // Key column check
  ibs_key_check u_key_check (
      .cols(desc.cols),
      .num_cols(desc.num_cols[2:0]),
      .esz(desc.entry_size[1:0]),
      .ok(key_ok)
  );

  // Run-formation input is aligned to one chunk of four entries
  always_comb begin
    unique case (desc.entry_size[1:0])
      ESZ_16:  src_chunk_aligned = desc.src_addr[5:0] == '0;
      ESZ_32:  src_chunk_aligned = desc.src_addr[6:0] == '0;
      default: src_chunk_aligned = desc.src_addr[7:0] == '0;
    endcase
  end

  // Register the descriptor checks
  always_ff @(posedge clk) begin
    if (check) begin
      opcode_ok <= desc.opcode inside {OP_MERGE, OP_RUNFORM, OP_RESUME};
      common_ok <= desc.entry_size <= 8'(ESZ_64)
          && desc.num_cols >= 8'd1 && desc.num_cols <= 8'(MAX_COLS)
          && desc.flags == '0
          && key_ok
          && desc.out_addr[63:AXI_ADDR_W] == '0 && desc.out_addr[7:0] == '0
          && desc.ckpt_addr[63:AXI_ADDR_W] == '0 && desc.ckpt_addr[7:0] == '0;
      merge_ok <= desc.num_runs >= 16'd1 && desc.num_runs <= MAX_RUNS
          && desc.src_addr[63:AXI_ADDR_W] == '0 && desc.src_addr[7:0] == '0
          && desc.num_entries == '0
          && desc.table_out_addr == '0;
      runform_ok <= desc.num_runs == '0
          && desc.src_addr[63:AXI_ADDR_W] == '0 && src_chunk_aligned
          && desc.table_out_addr[63:AXI_ADDR_W] == '0 && desc.table_out_addr[7:0] == '0
          && desc.num_entries <= MAX_RF_ENTRIES;
      resume_ok <= desc.src_addr[63:AXI_ADDR_W] == '0 && desc.src_addr[7:0] == '0
          && desc.ckpt_addr[63:AXI_ADDR_W] == '0 && desc.ckpt_addr[7:0] == '0
          && desc.entry_size == '0 && desc.num_runs == '0 && desc.num_cols == '0
          && desc.flags == '0 && desc.out_addr == '0 && desc.cols == '0
          && desc.num_entries == '0 && desc.table_out_addr == '0;
    end
  end

  always_comb begin
    unique case (desc.opcode)
      OP_MERGE: desc_ok = opcode_ok && common_ok && merge_ok;
      OP_RUNFORM: desc_ok = opcode_ok && common_ok && runform_ok;
      OP_RESUME: desc_ok = opcode_ok && resume_ok;
      default: desc_ok = 1'b0;
    endcase
  end

endmodule
