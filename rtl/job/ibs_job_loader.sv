// Job control reads and run loads

module ibs_job_loader
  import ibs_pkg::*;
  import ibs_job_pkg::*;
#(
    parameter int unsigned LEVELS = 12
) (
    input logic clk,
    input logic rst_n,
    ibs_ctrl_rd_if.engine ctrl,
    ibs_run_load_if.engine load,

    // Descriptor fetch
    input logic fetch,
    input logic [AXI_ADDR_W-1:0] fetch_addr,

    // Merge run table
    input logic [1:0] esz,
    input logic [LEVELS:0] num_runs,
    input logic [AXI_ADDR_W-1:0] table_base,
    input logic table_start,
    input logic fill,
    input logic active,

    // Checkpoint image, passed on raw
    input logic raw_start,
    input logic [AXI_ADDR_W-1:0] raw_base,
    input logic [LEVELS:0] raw_beats,
    output logic raw_valid,
    input logic flush,

    // Progress
    output logic [$clog2(CTRL_TAGS+1)-1:0] ctrl_pending,
    output logic table_done,
    output logic loads_done,
    output logic load_pending,
    output logic run_bad,
    output logic [LEVELS:0] run_bad_index
);

  localparam int unsigned RUN_W = LEVELS;
  localparam int unsigned RUN_COUNT_W = LEVELS + 1;
  localparam int unsigned TABLE_BURST_BEATS = 4;
  localparam int unsigned TABLE_BURST_BYTES = TABLE_BURST_BEATS * BEAT_BYTES;
  localparam int unsigned BEAT_BUF_DEPTH = CTRL_TAGS * TABLE_BURST_BEATS;
  localparam int unsigned BEAT_BUF_ADDR_W = $clog2(BEAT_BUF_DEPTH);
  localparam int unsigned BEAT_BUF_CNT_W = $clog2(BEAT_BUF_DEPTH + 1);
  localparam int unsigned CTRL_PENDING_W = $clog2(CTRL_TAGS + 1);

  // Control reads
  logic ctrl_req_valid;
  logic [AXI_ADDR_W-1:0] ctrl_req_addr;
  logic [2:0] ctrl_req_beats;
  logic [CTRL_TAG_W-1:0] ctrl_req_tag;
  logic [CTRL_TAG_W-1:0] ctrl_next_tag;
  logic ctrl_raise;
  logic ctrl_last;

  // Run-table fetch and load
  logic [AXI_ADDR_W-1:0] table_addr;
  logic [RUN_COUNT_W-1:0] table_beats_left;
  logic [2:0] table_next_beats;
  logic table_issue;
  run_beat_t parsed_beat;
  run_beat_t head_beat;
  run_entry_t head_entry;
  logic beat_push;
  logic beat_pop;
  logic beat_empty;
  logic beat_read;
  logic head_valid;
  logic [BEAT_BUF_ADDR_W-1:0] beat_waddr;
  logic [BEAT_BUF_ADDR_W-1:0] beat_raddr;
  logic [BEAT_BUF_CNT_W-1:0] beat_stored;
  logic [BEAT_BUF_CNT_W-1:0] beat_reserved;
  logic [1:0] load_slot;
  logic [RUN_COUNT_W-1:0] load_run;
  logic load_valid;
  logic load_advance;
  logic raw_mode;

  // Check run-table entries as they arrive
  always_comb begin
    for (int i = 0; i < RUNS_PER_BEAT; i++) begin
      table_entry_t entry;
      logic misaligned;
      entry = ctrl.rsp_data[128*i+:128];
      unique case (esz)
        ESZ_16:  misaligned = entry.base[5:0] != '0;
        ESZ_32:  misaligned = entry.base[6:0] != '0;
        default: misaligned = entry.base[7:0] != '0;
      endcase
      parsed_beat[i].bad = misaligned || entry.base[63:AXI_ADDR_W] != '0
          || entry.length[31:RUN_LEN_W] != '0 || entry.reserved != '0;
      parsed_beat[i].base = entry.base[AXI_ADDR_W-1:0];
      parsed_beat[i].length = entry.length[RUN_LEN_W-1:0];
    end
  end

  // Buffer run-table beats
  ibs_ram_1r1w #(
      .WIDTH($bits(run_beat_t)),
      .DEPTH(BEAT_BUF_DEPTH)
  ) u_beat_buf (
      .clk  (clk),
      .we   (beat_push),
      .waddr(beat_waddr),
      .wdata(parsed_beat),
      .re   (beat_read),
      .raddr(beat_raddr),
      .rdata(head_beat)
  );

  // The RAM output register is the head of the buffer. It holds between reads, so the next
  // word is read only when the head is empty or leaves in this cycle.
  assign beat_push = fill && !raw_mode && ctrl.rsp_valid && !ctrl.rsp_err;
  assign raw_valid = active && raw_mode && ctrl.rsp_valid && !ctrl.rsp_err;
  assign beat_read = beat_stored != '0 && (!head_valid || beat_pop);
  assign beat_empty = !head_valid;
  assign head_entry = head_beat[load_slot];
  assign ctrl_last = ctrl.rsp_valid && ctrl.rsp_last;
  assign table_next_beats = table_beats_left >= RUN_COUNT_W'(TABLE_BURST_BEATS) ?
      3'(TABLE_BURST_BEATS) : 3'(table_beats_left);

  // Raise the next table burst while a tag is free and the buffer can take every beat of the
  // bursts in flight, counted from issue.
  assign table_issue = fill && table_beats_left != '0
      && (!ctrl_req_valid || ctrl.req_ready)
      && ctrl_pending < CTRL_PENDING_W'(CTRL_TAGS)
      && (raw_mode
          || BEAT_BUF_CNT_W'(BEAT_BUF_DEPTH) - beat_reserved >= BEAT_BUF_CNT_W'(table_next_beats));
  assign ctrl_raise = table_issue || fetch;

  assign load_advance = active && !beat_empty
      && !head_entry.bad && load_run < num_runs
      && (!load_valid || load.ready);
  assign beat_pop = load_advance && (load_slot == 2'(RUNS_PER_BEAT - 1)
      || load_run + 1'b1 == num_runs);

  // Progress to the sequencer
  assign loads_done = load_run == num_runs && !load_valid;
  assign table_done = table_beats_left == '0;
  assign load_pending = load_valid;
  assign run_bad = !beat_empty && head_entry.bad && load_run < num_runs;
  assign run_bad_index = load_run;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_req_valid <= 1'b0;
      ctrl_next_tag <= '0;
      ctrl_pending <= '0;
      head_valid <= 1'b0;
      beat_waddr <= '0;
      beat_raddr <= '0;
      beat_stored <= '0;
      beat_reserved <= '0;
      table_beats_left <= '0;
      load_slot <= '0;
      load_run <= '0;
      load_valid <= 1'b0;
      raw_mode <= 1'b0;
    end else begin
      // Count control reads from raise to last response
      if (ctrl.req_valid && ctrl.req_ready) begin
        ctrl_req_valid <= 1'b0;
      end
      if (ctrl_raise) begin
        ctrl_req_tag  <= ctrl_next_tag;
        ctrl_next_tag <= ctrl_next_tag + 1'b1;
      end
      ctrl_pending <= ctrl_pending + CTRL_PENDING_W'(ctrl_raise) - CTRL_PENDING_W'(ctrl_last);

      // Fetch one descriptor line
      if (fetch) begin
        ctrl_req_valid <= 1'b1;
        ctrl_req_addr  <= fetch_addr;
        ctrl_req_beats <= 3'd1;
      end

      // Issue run-table bursts
      if (table_issue) begin
        ctrl_req_valid <= 1'b1;
        ctrl_req_addr <= table_addr;
        ctrl_req_beats <= table_next_beats;
        table_addr <= table_addr + AXI_ADDR_W'(TABLE_BURST_BYTES);
        table_beats_left <= table_beats_left - RUN_COUNT_W'(table_next_beats);
      end

      // Track buffer words and reserved beats
      if (flush) begin
        head_valid <= 1'b0;
        beat_waddr <= '0;
        beat_raddr <= '0;
        beat_stored <= '0;
        beat_reserved <= '0;
      end else begin
        if (beat_push) begin
          beat_waddr <= beat_waddr + 1'b1;
        end
        if (beat_read) begin
          beat_raddr <= beat_raddr + 1'b1;
          head_valid <= 1'b1;
        end else if (beat_pop) begin
          head_valid <= 1'b0;
        end
        beat_stored <= beat_stored + BEAT_BUF_CNT_W'(beat_push) - BEAT_BUF_CNT_W'(beat_read);
        beat_reserved <= beat_reserved
            + (table_issue && !raw_mode ? BEAT_BUF_CNT_W'(table_next_beats) : '0)
            - BEAT_BUF_CNT_W'(beat_pop);
      end

      // Send runs to the read scheduler
      if (load.valid && load.ready) begin
        load_valid <= 1'b0;
      end
      if (load_advance) begin
        load_valid <= 1'b1;
        load.run <= RUN_W'(load_run);
        load.base <= head_entry.base;
        load.length <= head_entry.length;
        load_run <= load_run + 1'b1;
        load_slot <= load_slot + 1'b1;
      end

      // Start and clear the table walk
      if (table_start) begin
        table_addr <= table_base;
        table_beats_left <= RUN_COUNT_W'((num_runs + RUN_COUNT_W'(3)) >> 2);
        load_run <= '0;
        load_slot <= '0;
        raw_mode <= 1'b0;
      end

      // Start a raw walk over a checkpoint image
      if (raw_start) begin
        table_addr <= raw_base;
        table_beats_left <= raw_beats;
        raw_mode <= 1'b1;
      end
      if (flush) begin
        load_run <= '0;
        table_beats_left <= '0;
        raw_mode <= 1'b0;
      end
    end
  end

  // Interface outputs
  assign ctrl.req_valid = ctrl_req_valid;
  assign ctrl.req_addr = ctrl_req_addr;
  assign ctrl.req_beats = ctrl_req_beats;
  assign ctrl.req_tag = ctrl_req_tag;
  assign load.valid = load_valid;
  assign load.first = '0;
  assign load.arrived = '0;

endmodule
