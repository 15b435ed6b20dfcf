// Output assembler

module ibs_out_asm #(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned KEY_W  = 132
) (
    input logic clk,
    input logic rst_n,
    ibs_job_if.out job,
    ibs_run_load_if.monitor load,
    ibs_tree_out_if.out tree,
    ibs_payload_rd_if.out pay,
    ibs_wr_stream_if.src line,
    ibs_err_if.src err,
    output ibs_pkg::evt_t evt
);
  import ibs_pkg::*;

  localparam int unsigned RUN_W = LEVELS;
  localparam int unsigned LAT = PAYLOAD_RD_LAT;
  localparam int unsigned FIFO_DEPTH = 32;
  localparam int unsigned CREDITS = 32;
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);
  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_W = AXI_DATA_W / LANES;
  localparam int unsigned RUNS = 2 ** RUN_W;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic [2:0] count;
    logic [LANES-1:0][MAX_RUN_W-1:0] runs;
    logic [LANES-1:0][RUN_LEN_W-1:0] offsets;
    logic [KEY_W_DEF-1:0] key;
    logic last;
    logic eot;
    logic eos;
    logic bad;
  } line_t;

  typedef struct packed {
    logic valid;
    logic fin;
    logic eot;
    logic [RUN_W-1:0] run;
    logic [PTAG_POS_W-1:0] pos;
    logic [KEY_W-1:0] key;
  } meta_t;

  // Entries read from a run, and in run formation the tile pair they belong to
  typedef struct packed {
    logic tile;
    logic [RUN_LEN_W-1:0] count;
  } count_t;

  // Job state
  logic active;
  logic [1:0] esz;
  logic [2:0] per_line;

  // Credits
  logic [CREDIT_W-1:0] credits;
  logic request;
  logic [CREDIT_W-1:0] returned;

  // Entry pipeline
  logic take;
  meta_t issue;
  ptag_t tree_tag;
  logic [PTAG_LINE_W-1:0] issue_line;
  logic issue_free;
  logic issue_tile;
  logic issue_damaged;
  meta_t ask;
  logic [RUN_LEN_W-1:0] ask_offset;
  meta_t delay[LAT];
  logic [LAT-1:0][RUN_LEN_W-1:0] delay_offset;
  logic [LAT-1:0] delay_lost;
  logic [LAT-1:0] delay_damaged;
  meta_t entry;
  logic [RUN_LEN_W-1:0] entry_offset;
  logic [AXI_DATA_W-1:0] entry_word;
  logic entry_err;
  logic entry_lost;
  logic entry_damaged;
  logic entry_bad;
  logic [AXI_DATA_W-1:0] entry_data;

  // Line packing
  line_t packed_line;
  logic [2:0] fill;
  logic [1:0] burst_line;
  logic eos_pending;
  logic push;
  logic push_eos;
  line_t push_line;
  logic fifo_full;
  logic fifo_empty;
  logic head_empty;
  line_t head;
  logic pop;
  logic pipe_busy;
  logic sweeping;

  assign take = tree.valid && active && !job.stop;
  assign tree_tag = ptag_t'(tree.tag);

  // Track the job
  always_ff @(posedge clk) begin
    if (!rst_n || job.flush) begin
      active <= 1'b0;
      esz <= ESZ_64;
    end else if (job.start) begin
      active <= 1'b1;
      esz <= job.cfg.esz;
    end else if (job.stop || (pop && head.eos)) begin
      active <= 1'b0;
    end
  end

  assign per_line = entries_per_beat(esz);

  // Grant one tree entry per free credit
  always_comb begin
    returned = '0;
    if (pop) begin
      returned = CREDIT_W'(head.count) + CREDIT_W'(head.eos);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job.flush || job.start) begin
      credits <= CREDIT_W'(CREDITS);
      request <= 1'b0;
    end else begin
      request <= active && !job.stop && credits != '0;
      credits <= credits - CREDIT_W'(active && !job.stop && credits != '0) + returned;
    end
  end

  assign tree.req = request;

  // Register the tree entry
  logic runform;

  assign runform = job.cfg.opcode == OP_RUNFORM;

  always_ff @(posedge clk) begin
    if (!rst_n || job.flush) begin
      issue.valid <= 1'b0;
    end else begin
      issue.valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    issue.fin <= tree.fin;
    issue.eot <= tree.eot;
    issue.run <= tree.run;
    issue.pos <= tree_tag.pos;
    issue.key <= tree.key;
    issue_line <= tree_tag.line;
    issue_free <= tree_tag.last;
    issue_damaged <= tree.bad;
  end

  // Count tile ends, so that a run-formation leaf starts from 0 in every second tile
  logic [1:0] tiles_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || job.flush || job.start) begin
      tiles_seen <= '0;
    end else if (take && !tree.fin && tree.eot) begin
      tiles_seen <= tiles_seen + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    issue_tile <= tiles_seen[1];
  end

  // Per-run count of entries read
  localparam int unsigned COUNT_W = $bits(count_t);
  localparam int unsigned COUNT_CW = COUNT_W + ibs_secded_pkg::chk_bits(COUNT_W);
  localparam int unsigned FORWARDS = 3;

  logic count_we;
  logic [RUN_W-1:0] count_waddr;
  count_t count_wdata;
  logic [COUNT_CW-1:0] count_rdata;
  count_t read_count;
  logic read_corrected;
  logic read_uncorrectable;
  logic [FORWARDS-1:0] write_we;
  logic [FORWARDS-1:0][RUN_W-1:0] write_addr;
  count_t write_data[FORWARDS];
  logic [COUNT_CW-1:0] write_cw;
  logic [RUN_LEN_W-1:0] offset;
  logic seed;
  logic [RUN_W-1:0] sweep_addr;

  ibs_ram_1r1w #(
      .WIDTH(COUNT_CW),
      .DEPTH(RUNS)
  ) u_counts (
      .clk  (clk),
      .we   (write_we[0]),
      .waddr(write_addr[0]),
      .wdata(write_cw),
      .re   (take),
      .raddr(tree.run),
      .rdata(count_rdata)
  );

  // Decode the word read for the entry in issue
  ibs_secded_dec #(
      .DATA_W(COUNT_W)
  ) u_count_dec (
      .cw           (count_rdata),
      .data         (read_count),
      .corrected    (read_corrected),
      .uncorrectable(read_uncorrectable)
  );

  // Register the decoded word and the writes that its read missed
  meta_t counted;
  logic [PTAG_LINE_W-1:0] counted_line;
  logic counted_free;
  logic counted_tile;
  logic counted_damaged;
  count_t stored_count;
  logic stored_corrected;
  logic stored_uncorrectable;
  logic [FORWARDS-1:0] forward_hit;

  always_ff @(posedge clk) begin
    if (!rst_n || job.flush) begin
      counted.valid <= 1'b0;
    end else begin
      counted.valid <= issue.valid;
    end
  end

  always_ff @(posedge clk) begin
    counted.fin <= issue.fin;
    counted.eot <= issue.eot;
    counted.run <= issue.run;
    counted.pos <= issue.pos;
    counted.key <= issue.key;
    counted_line <= issue_line;
    counted_free <= issue_free;
    counted_tile <= issue_tile;
    counted_damaged <= issue_damaged;
    stored_count <= read_count;
    stored_corrected <= read_corrected;
    stored_uncorrectable <= read_uncorrectable;
    forward_hit[0] <= count_we && count_waddr == issue.run;
    for (int i = 1; i < FORWARDS; i++) begin
      forward_hit[i] <= write_we[i-1] && write_addr[i-1] == issue.run;
    end
  end

  count_t count_word;
  logic count_lost;
  logic count_fixed;

  // Take the newest write of the run over the stored word
  always_comb begin
    count_word = stored_count;
    for (int i = FORWARDS - 1; i >= 0; i--) begin
      if (forward_hit[i]) begin
        count_word = write_data[i];
      end
    end
    offset = count_word.count;
    if (runform && count_word.tile != counted_tile) begin
      offset = '0;
    end
  end

  // Judge the stored word only when no write replaced it
  assign count_fixed = counted.valid && !counted.fin && forward_hit == '0 && stored_corrected;
  assign count_lost = counted.valid && !counted.fin && forward_hit == '0 && stored_uncorrectable;

  // Clear after reset and flush, seed from the run loads, then count every entry
  assign seed = load.valid && load.ready && active && !runform;

  always_comb begin
    count_we = 1'b0;
    count_waddr = counted.run;
    count_wdata.tile = counted_tile;
    count_wdata.count = offset + 1'b1;
    if (sweeping) begin
      count_we = 1'b1;
      count_waddr = sweep_addr;
      count_wdata = '0;
    end else if (seed) begin
      count_we = 1'b1;
      count_waddr = load.run;
      count_wdata.tile = 1'b0;
      count_wdata.count = load.first;
    end else if (counted.valid && !counted.fin) begin
      count_we = 1'b1;
    end
  end

  // Encode and write one cycle after the choice, and keep the last writes for forwarding
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_we <= '0;
    end else begin
      write_we <= {write_we[FORWARDS-2:0], count_we};
    end
  end

  always_ff @(posedge clk) begin
    write_addr <= {write_addr[FORWARDS-2:0], count_waddr};
    write_data[0] <= count_wdata;
    for (int i = 1; i < FORWARDS; i++) begin
      write_data[i] <= write_data[i-1];
    end
  end

  ibs_secded_enc #(
      .DATA_W(COUNT_W)
  ) u_count_enc (
      .data(write_data[0]),
      .cw  (write_cw)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || job.flush) begin
      sweeping <= 1'b1;
      sweep_addr <= '0;
    end else if (sweeping) begin
      sweep_addr <= sweep_addr + 1'b1;
      sweeping <= sweep_addr != RUN_W'(RUNS - 1);
    end
  end

  // Report an unreadable count, whose offset is then unknown
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.err <= '0;
    end else begin
      err.err <= '0;
      if (count_lost && active) begin
        err.err.valid <= 1'b1;
        err.err.unit <= UNIT_OUT;
        err.err.code <= ERR_OFFSET_ECC;
        err.err.run <= 32'(counted.run);
        err.err.offset <= '1;
      end
    end
  end

  // Issue the payload read with the entry's offset
  logic [PTAG_LINE_W-1:0] ask_line;
  logic ask_free;
  logic ask_lost;
  logic ask_damaged;

  always_ff @(posedge clk) begin
    if (!rst_n || job.flush) begin
      ask.valid <= 1'b0;
    end else begin
      ask.valid <= counted.valid;
    end
  end

  always_ff @(posedge clk) begin
    ask.fin <= counted.fin;
    ask.eot <= counted.eot;
    ask.run <= counted.run;
    ask.pos <= counted.pos;
    ask_offset <= offset;
    ask_lost <= count_lost;
    ask.key <= counted.key;
    ask_line <= counted_line;
    ask_free <= counted_free;
    ask_damaged <= counted_damaged;
  end

  // Entries from a tree parity fault on may name a line they do not hold, so they read none
  assign pay.req_valid  = ask.valid && !ask.fin && !ask_damaged;
  assign pay.req_line   = ask_line;
  assign pay.req_pos    = ask.pos;
  assign pay.req_free   = ask_free;
  assign pay.req_run    = ask.run;
  assign pay.req_offset = ask_offset;

  // Carry the entry alongside the payload read
  always_ff @(posedge clk) begin
    if (!rst_n || job.flush) begin
      for (int i = 0; i < LAT; i++) begin
        delay[i].valid <= 1'b0;
      end
      entry.valid <= 1'b0;
    end else begin
      delay[0].valid <= ask.valid;
      for (int i = 1; i < LAT; i++) begin
        delay[i].valid <= delay[i-1].valid;
      end
      entry.valid <= delay[LAT-1].valid && active;
    end
  end

  always_ff @(posedge clk) begin
    delay[0].fin <= ask.fin;
    delay[0].eot <= ask.eot;
    delay[0].run <= ask.run;
    delay[0].pos <= ask.pos;
    delay[0].key <= ask.key;
    for (int i = 1; i < LAT; i++) begin
      delay[i].fin <= delay[i-1].fin;
      delay[i].eot <= delay[i-1].eot;
      delay[i].run <= delay[i-1].run;
      delay[i].pos <= delay[i-1].pos;
      delay[i].key <= delay[i-1].key;
    end
    entry.fin <= delay[LAT-1].fin;
    entry.eot <= delay[LAT-1].eot;
    entry.run <= delay[LAT-1].run;
    entry.pos <= delay[LAT-1].pos;
    entry.key <= delay[LAT-1].key;
    delay_offset <= {delay_offset[LAT-2:0], ask_offset};
    entry_offset <= delay_offset[LAT-1];
    delay_lost <= {delay_lost[LAT-2:0], ask_lost};
    entry_lost <= delay_lost[LAT-1];
    delay_damaged <= {delay_damaged[LAT-2:0], ask_damaged};
    entry_damaged <= delay_damaged[LAT-1];
    entry_word <= pay.rsp_data;
    entry_err <= pay.rsp_err && pay.rsp_valid;
  end

  // Mark the line of an entry whose payload or offset cannot be trusted
  assign entry_bad = entry_err || entry_lost || entry_damaged;

  // Select the entry from its payload word
  always_comb begin
    entry_data = '0;
    case (esz)
      ESZ_16:  entry_data[LANE_W-1:0] = entry_word[LANE_W*entry.pos+:LANE_W];
      ESZ_32:  entry_data[2*LANE_W-1:0] = entry_word[2*LANE_W*entry.pos[0]+:2*LANE_W];
      default: entry_data = entry_word;
    endcase
  end

  // Pack entries into lines
  always_ff @(posedge clk) begin
    if (!rst_n || job.flush || job.start || !active) begin
      fill <= '0;
      burst_line <= '0;
      eos_pending <= 1'b0;
      packed_line <= '0;
    end else begin
      if (push_eos) begin
        eos_pending <= 1'b0;
      end

      if (entry.valid && entry.fin) begin
        fill <= '0;
        burst_line <= '0;
        eos_pending <= 1'b1;
      end else if (entry.valid) begin
        if (fill == per_line) begin
          burst_line <= burst_line + 1'b1;
          packed_line <= '0;
          packed_line.bad <= entry_bad;
          fill <= 3'd1;
          place(2'd0);
        end else begin
          packed_line.bad <= packed_line.bad || entry_bad;
          fill <= fill + 1'b1;
          place(fill[1:0]);
        end
      end
    end
  end

  // Write one entry into its lane of the open line
  task automatic place(input logic [1:0] position);
    case (esz)
      ESZ_16:  packed_line.data[LANE_W*position+:LANE_W] <= entry_data[LANE_W-1:0];
      ESZ_32:  packed_line.data[2*LANE_W*position[0]+:2*LANE_W] <= entry_data[2*LANE_W-1:0];
      default: packed_line.data <= entry_data;
    endcase
    packed_line.runs[position] <= MAX_RUN_W'(entry.run);
    packed_line.offsets[position] <= entry_offset;
    packed_line.key <= KEY_W_DEF'(entry.key);
    packed_line.eot <= entry.eot;
  endtask

  // Pick the line or end marker to push
  always_comb begin
    push = 1'b0;
    push_eos = 1'b0;
    push_line = packed_line;
    push_line.count = fill;
    push_line.last = 1'b0;
    push_line.eos = 1'b0;
    push_line.strb = strobes(fill);
    if (active && entry.valid && fill != '0 && (entry.fin || fill == per_line)) begin
      push = 1'b1;
      push_line.last = entry.fin || burst_line == 2'd3;
    end else if (active && eos_pending && !fifo_full) begin
      push = 1'b1;
      push_eos = 1'b1;
      push_line = '0;
      push_line.eos = 1'b1;
    end
  end

  // Byte enables for the filled entries
  function automatic logic [AXI_STRB_W-1:0] strobes(logic [2:0] entries);
    logic [LANES-1:0] lane_on;
    logic [AXI_STRB_W-1:0] strb;
    for (int i = 0; i < LANES; i++) begin
      case (esz)
        ESZ_16:  lane_on[i] = 3'(i) < entries;
        ESZ_32:  lane_on[i] = 3'(i / 2) < entries;
        default: lane_on[i] = entries != '0;
      endcase
    end
    for (int i = 0; i < LANES; i++) begin
      strb[i*(AXI_STRB_W/LANES)+:AXI_STRB_W/LANES] = {(AXI_STRB_W / LANES) {lane_on[i]}};
    end
    return strb;
  endfunction

  ibs_ram_fifo #(
      .WIDTH($bits(line_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n && !job.flush),
      .push   (push),
      .wdata  (push_line),
      .pop    (pop),
      .rdata  (head),
      .full   (fifo_full),
      .empty  (head_empty),
      .drained(fifo_empty)
  );

  assign line.valid = !head_empty;
  assign pop = line.valid && line.ready;
  assign line.data = head.data;
  assign line.strb = head.strb;
  assign line.count = head.count;
  assign line.sum = '0;
  assign line.runs = head.runs;
  assign line.key = head.key;
  assign line.offsets = head.offsets;
  assign line.last = head.last;
  assign line.eot = head.eot;
  assign line.eos = head.eos;
  assign line.bad = head.bad;

  // Report idle once nothing is in flight
  always_comb begin
    pipe_busy = issue.valid || counted.valid || ask.valid || entry.valid || eos_pending;
    for (int i = 0; i < LAT; i++) begin
      pipe_busy = pipe_busy || delay[i].valid;
    end
  end

  assign job.out_idle = !active && !pipe_busy && fifo_empty && !sweeping;

  // Count entries taken from the tree
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt <= '0;
    end else begin
      evt <= '0;
      evt.out_entry <= take && !tree.fin;
      evt.offset_corr <= count_fixed;
    end
  end

endmodule
