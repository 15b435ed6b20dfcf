// Output order and checksum pipeline

module ibs_integrity_out
  import ibs_pkg::*;
#(
    parameter  int unsigned KEY_W      = 132,
    parameter  int unsigned FIFO_DEPTH = 16,
    localparam int unsigned LANES      = 4
) (
    input logic clk,
    input logic rst_n,

    // Job
    input logic start,
    input logic flush,
    input logic [1:0] esz,
    input logic runform,
    input logic seed_last_valid,
    input logic [MAX_RUN_W-1:0] seed_last_run,
    input logic [KEY_W_DEF-1:0] seed_last_key,

    // Lines in
    input logic in_valid,
    output logic in_ready,
    input logic [AXI_DATA_W-1:0] in_data,
    input logic [AXI_STRB_W-1:0] in_strb,
    input logic [2:0] in_count,
    input logic [LANES-1:0][MAX_RUN_W-1:0] in_runs,
    input logic [LANES-1:0][RUN_LEN_W-1:0] in_offsets,
    input logic [KEY_W_DEF-1:0] in_key,
    input logic in_last,
    input logic in_eot,
    input logic in_eos,
    input logic in_bad,

    // Lines taken from the output FIFO
    input logic out_fire,

    // Keys derived again from the payload, three cycles after the data
    output logic norm_valid,
    output logic [AXI_DATA_W-1:0] norm_data,
    input logic [LANES-1:0][KEY_W-1:0] norm_key,

    // Checked lines into the output FIFO
    output logic push,
    output logic [AXI_DATA_W-1:0] push_data,
    output logic [AXI_STRB_W-1:0] push_strb,
    output logic [2:0] push_count,
    output logic [CRC_W-1:0] push_sum,
    output logic [LANES-1:0][MAX_RUN_W-1:0] push_runs,
    output logic [LANES-1:0][RUN_LEN_W-1:0] push_offsets,
    output logic [KEY_W-1:0] push_key,
    output logic push_last,
    output logic push_eot,
    output logic push_eos,
    output logic push_bad,

    // First out-of-order entry of a line
    output logic out_fault,
    output logic [MAX_RUN_W-1:0] out_fault_run,
    output logic [RUN_LEN_W-1:0] out_fault_offset
);

  localparam int unsigned LANE_W = AXI_DATA_W / LANES;
  localparam int unsigned PAIR_W = KEY_W + MAX_RUN_W;
  localparam int unsigned HALF_W = PAIR_W / 2;
  localparam int unsigned STAGES = 6;
  localparam int unsigned HELD_W = $clog2(FIFO_DEPTH + 1);

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic [2:0] count;
    logic [CRC_W-1:0] checksum;
    logic [LANES-1:0][MAX_RUN_W-1:0] runs;
    logic [LANES-1:0][RUN_LEN_W-1:0] offsets;
    logic [KEY_W-1:0] key;
    logic last;
    logic eot;
    logic eos;
    logic bad;
  } line_t;

  // Line pipeline, kept in flops rather than a memory because every stage is read at once
  logic in_fire;
  logic [HELD_W-1:0] held;
  logic [STAGES-1:0] stage_valid;
  line_t [STAGES-1:0] stage;
  logic [STAGES-1:0] tile_start;
  logic after_eot;

  // Checksums
  logic [LANES-1:0][CRC_W-1:0] crc16;
  logic [1:0][CRC_W-1:0] crc32;
  logic [CRC_W-1:0] crc64;
  logic [LANES-1:0][CRC_W-1:0] crc;
  logic [1:0][CRC_W-1:0] crc_pair;
  logic [CRC_W-1:0] crc_sum;

  // Output order
  logic [LANES-1:0][PAIR_W-1:0] pair;
  logic [PAIR_W-1:0] last_pair;
  logic last_valid;
  logic [LANES-1:0] order_check;
  logic [LANES-1:0] high_lt;
  logic [LANES-1:0] high_eq;
  logic [LANES-1:0] low_lt;
  logic [LANES-1:0] order_fault;
  logic [LANES-1:0][MAX_RUN_W-1:0] fault_runs;
  logic [LANES-1:0][RUN_LEN_W-1:0] fault_offsets;
  logic line_fault;
  logic [MAX_RUN_W-1:0] fault_run;
  logic [RUN_LEN_W-1:0] fault_offset;
  logic [KEY_W-1:0] line_key;

  // Admit a line only if the output FIFO can hold it
  assign in_ready = held < HELD_W'(FIFO_DEPTH);
  assign in_fire  = in_valid && in_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      held <= '0;
    end else begin
      held <= held + HELD_W'(in_fire) - HELD_W'(out_fire);
    end
  end

  // Advance the line pipeline every cycle
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-2:0], in_fire};
    end
  end

  always_ff @(posedge clk) begin
    stage[0].data <= in_data;
    stage[0].strb <= in_strb;
    stage[0].count <= in_count;
    stage[0].checksum <= '0;
    stage[0].runs <= in_runs;
    stage[0].offsets <= in_offsets;
    stage[0].key <= KEY_W'(in_key);
    stage[0].last <= in_last;
    stage[0].eot <= in_eot;
    stage[0].eos <= in_eos;
    stage[0].bad <= in_bad;
    tile_start[0] <= after_eot;
    for (int s = 1; s < STAGES; s++) begin
      stage[s] <= stage[s-1];
      tile_start[s] <= tile_start[s-1];
    end
    stage[4].checksum <= crc_sum;
    stage[4].key <= line_key;
    stage[5].bad <= stage[4].bad || line_fault;
  end

  // Forget the predecessor after a tile end
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      after_eot <= 1'b0;
    end else if (in_fire && !in_eos) begin
      after_eot <= in_eot;
    end
  end

  // Compute one CRC per entry
  for (genvar i = 0; i < LANES; i++) begin : g_crc16
    ibs_crc64 #(
        .BYTES(16)
    ) u_crc (
        .data(stage[0].data[LANE_W*i+:LANE_W]),
        .crc (crc16[i])
    );
  end

  for (genvar i = 0; i < 2; i++) begin : g_crc32
    ibs_crc64 #(
        .BYTES(32)
    ) u_crc (
        .data(stage[0].data[2*LANE_W*i+:2*LANE_W]),
        .crc (crc32[i])
    );
  end

  ibs_crc64 #(
      .BYTES(64)
  ) u_crc64 (
      .data(stage[0].data),
      .crc (crc64)
  );

  // Add the CRCs of the entries present
  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) begin
      crc[i] <= '0;
      if (!stage[0].eos && 3'(i) < stage[0].count) begin
        case (esz)
          ESZ_16:  crc[i] <= crc16[i];
          ESZ_32:  crc[i] <= i < 2 ? crc32[i] : '0;
          default: crc[i] <= i == 0 ? crc64 : '0;
        endcase
      end
    end
    crc_pair[0] <= crc[0] + crc[1];
    crc_pair[1] <= crc[2] + crc[3];
    crc_sum <= crc_pair[0] + crc_pair[1];
  end

  // Send the payload to the normalizer
  assign norm_valid = stage_valid[0] && !stage[0].eos;
  assign norm_data  = stage[0].data;

  // Pair each entry key with its run
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      case (esz)
        ESZ_16:  pair[i] = {norm_key[i], stage[3].runs[i]};
        ESZ_32:  pair[i] = {i == 1 ? norm_key[1] : norm_key[0], stage[3].runs[i]};
        default: pair[i] = {norm_key[0], stage[3].runs[i]};
      endcase
    end
  end

  // Compare each pair with its predecessor, upper and lower halves apart
  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) begin
      logic [PAIR_W-1:0] previous;
      previous = i == 0 ? last_pair : pair[i-1];
      order_check[i] <= stage_valid[3] && !stage[3].eos && !stage[3].bad
          && 3'(i) < stage[3].count && (i != 0 || (last_valid && !tile_start[3]));
      high_lt[i] <= pair[i][PAIR_W-1:HALF_W] < previous[PAIR_W-1:HALF_W];
      high_eq[i] <= pair[i][PAIR_W-1:HALF_W] == previous[PAIR_W-1:HALF_W];
      low_lt[i] <= pair[i][HALF_W-1:0] < previous[HALF_W-1:0];
    end
    fault_runs <= stage[3].runs;
    fault_offsets <= stage[3].offsets;
  end

  // Keep the last pair of every line, starting from the committed pair on resume
  assign line_key = pair[2'(stage[3].count-1'b1)][PAIR_W-1:MAX_RUN_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
    end else if (start) begin
      last_valid <= seed_last_valid && !runform;
    end else if (stage_valid[3] && !stage[3].eos && stage[3].count != '0) begin
      last_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      last_pair <= PAIR_W'({seed_last_key, seed_last_run});
    end else if (stage_valid[3] && !stage[3].eos && stage[3].count != '0) begin
      last_pair <= pair[2'(stage[3].count-1'b1)];
    end
  end

  // Resolve the compare and name the first faulty entry
  always_comb begin
    order_fault = order_check & (high_lt | (high_eq & low_lt));
    line_fault = order_fault != '0;
    fault_run = '0;
    fault_offset = '0;
    for (int i = LANES - 1; i >= 0; i--) begin
      if (order_fault[i]) begin
        fault_run = fault_runs[i];
        fault_offset = fault_offsets[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_fault <= 1'b0;
    end else begin
      out_fault <= stage_valid[4] && line_fault;
    end
  end

  always_ff @(posedge clk) begin
    out_fault_run <= fault_run;
    out_fault_offset <= fault_offset;
  end

  // Pass the checked line to the FIFO
  assign push = stage_valid[5];
  assign push_data = stage[5].data;
  assign push_strb = stage[5].strb;
  assign push_count = stage[5].count;
  assign push_sum = stage[5].checksum;
  assign push_runs = stage[5].runs;
  assign push_offsets = stage[5].offsets;
  assign push_key = stage[5].key;
  assign push_last = stage[5].last;
  assign push_eot = stage[5].eot;
  assign push_eos = stage[5].eos;
  assign push_bad = stage[5].bad;

endmodule
