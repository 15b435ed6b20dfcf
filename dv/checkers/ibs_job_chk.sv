// Job engine checker

module ibs_job_chk #(
    parameter int unsigned LEVELS = 12
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic stop,
    input logic flush,
    input logic all_idle,
    input logic busy,
    input logic job_good,
    input logic job_failed,
    input logic ctrl_req_valid,
    input logic ctrl_req_ready,
    input logic [ibs_pkg::AXI_ADDR_W-1:0] ctrl_req_addr,
    input logic [2:0] ctrl_req_beats,
    input logic [ibs_pkg::CTRL_TAG_W-1:0] ctrl_req_tag,
    input logic ctrl_rsp_valid,
    input logic ctrl_rsp_last,
    input logic [ibs_pkg::CTRL_TAG_W-1:0] ctrl_rsp_tag,
    input logic [ibs_pkg::AXI_DATA_W-1:0] ctrl_rsp_data,
    input logic load_valid,
    input logic load_ready,
    input logic [ibs_pkg::AXI_ADDR_W-1:0] load_base,
    input logic [ibs_pkg::RUN_LEN_W-1:0] load_length,
    input logic [ibs_pkg::RUN_LEN_W-1:0] load_first,
    input logic [ibs_pkg::RUN_LEN_W-1:0] load_arrived,
    input logic rec_valid,
    input logic rec_ready,
    input logic [ibs_pkg::AXI_ADDR_W-1:0] rec_addr,
    input logic [2:0] rec_beats,
    input logic rec_last,
    input logic ckpt_writing,
    input logic desc_fetch,
    input logic wr_ids_retired,
    input logic status_ids_retired,
    input logic rf_opcode,
    input logic [39:0] rf_entries,
    input logic resume,
    input logic [7:0] rec_status,
    input logic [7:0] rec_flags,
    input logic ckpt_request,
    input logic ckpt_clear,
    input logic ckpt_done,
    input logic ckpt_ok,
    input logic stands
);

  localparam int unsigned PENDING_W = $clog2(ibs_pkg::CTRL_TAGS + 1);

  // No descriptor is fetched once every write ID is retired, and STATUS shows it
  assert property (@(posedge clk) disable iff (!rst_n) desc_fetch |-> !wr_ids_retired);
  assert property (@(posedge clk) disable iff (!rst_n) status_ids_retired == wr_ids_retired);

  // A run formation that starts fits the checkpoint's 4,096 tiles
  assert property (@(posedge clk) disable iff (!rst_n)
      start && rf_opcode |-> 64'(rf_entries) <= 64'(1) << (2 * LEVELS + 1));

  logic [PENDING_W-1:0] ctrl_outstanding;
  logic [ibs_pkg::CTRL_TAG_W-1:0] issue_tag;
  logic [ibs_pkg::CTRL_TAG_W-1:0] return_tag;
  logic ctrl_take;
  logic ctrl_done;

  assign ctrl_take = ctrl_req_valid && ctrl_req_ready;
  assign ctrl_done = ctrl_rsp_valid && ctrl_rsp_last;

  // Track accepted control reads and their tags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_outstanding <= '0;
      issue_tag <= '0;
      return_tag <= '0;
    end else begin
      ctrl_outstanding <= ctrl_outstanding + PENDING_W'(ctrl_take) - PENDING_W'(ctrl_done);
      if (ctrl_take) begin
        issue_tag <= issue_tag + 1'b1;
      end
      if (ctrl_done) begin
        return_tag <= return_tag + 1'b1;
      end
    end
  end

  // Control reads
  ctrl_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_req_valid && !ctrl_req_ready |=> ctrl_req_valid && $stable(
      ctrl_req_addr
  ) && $stable(
      ctrl_req_beats
  ) && $stable(
      ctrl_req_tag
  ));
  ctrl_tag_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_req_valid |-> ctrl_outstanding < PENDING_W'(ibs_pkg::CTRL_TAGS));
  ctrl_tag_order :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_req_valid |-> ctrl_req_tag == issue_tag);
  ctrl_rsp_order :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_rsp_valid |-> ctrl_rsp_tag == return_tag);
  ctrl_req_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_req_valid |-> ctrl_req_beats >= 3'd1 && ctrl_req_beats <= 3'd4
      && ctrl_req_addr[5:0] == '0 && 3'(ctrl_req_addr[7:6]) + ctrl_req_beats <= 3'd4);
  ctrl_no_stray_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_rsp_valid |-> ctrl_outstanding != '0);

  // Run loads
  load_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid && !load_ready |=> load_valid && $stable(
      load_base
  ) && $stable(
      load_length
  ));
  load_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid |-> load_first <= load_arrived && load_arrived <= load_length);

  // Records
  rec_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && !rec_ready |=> rec_valid && $stable(
      rec_addr
  ));
  rec_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && !ckpt_writing |-> rec_beats == 3'd1 && rec_last && rec_addr[5:0] == '0);

  // Job control
  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> all_idle && busy && !stop);
  start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> !start);
  flush_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !flush && !stop);
  stop_until_flush :
  assert property (@(posedge clk) disable iff (!rst_n) stop && !flush |=> stop);
  end_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(job_good && job_failed));
  end_with_flush :
  assert property (@(posedge clk) disable iff (!rst_n) (job_good || job_failed) |-> flush);

  // Track the start and the last record flags of the job
  logic job_started;
  logic ckpt_requested;
  logic record_beat;
  logic last_stands;

  assign record_beat = rec_valid && rec_ready && !ckpt_writing;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_started <= 1'b0;
      ckpt_requested <= 1'b0;
      last_stands <= 1'b0;
    end else begin
      if (ckpt_request) begin
        ckpt_requested <= 1'b1;
      end else if (flush) begin
        ckpt_requested <= 1'b0;
      end
      if (start) begin
        job_started <= 1'b1;
      end else if (flush) begin
        job_started <= 1'b0;
      end
      if (record_beat) begin
        last_stands <= rec_flags[1];
      end
    end
  end

  // Flag [1] marks a failed resume that wrote no checkpoint, and STANDS repeats it
  resume_unstarted_stands :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_beat && resume && !job_started |-> rec_flags[1]);
  resume_unwritten_stands :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_beat && resume && !ckpt_requested && rec_status != 8'(ibs_pkg::ST_GOOD) |-> rec_flags[1]);
  written_not_stands :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_beat && (rec_flags[0] || !resume) |-> !rec_flags[1]);
  stands_with_record :
  assert property (@(posedge clk) disable iff (!rst_n) record_beat |-> stands == rec_flags[1]);
  stands_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> stands == last_stands);

  // Track the descriptor's checkpoint areas and the job's checkpoint write
  localparam logic [63:0] CkptAreaBytes = 64'(256 + 8 * 2 ** LEVELS);

  logic desc_armed;
  logic desc_waiting;
  logic [ibs_pkg::CTRL_TAG_W-1:0] desc_tag;
  logic [63:0] desc_src_addr;
  logic [63:0] desc_ckpt_addr;
  logic counts_requested;
  logic cleared_requested;
  logic ckpt_refused;
  logic areas_apart;
  logic counts_refused;

  // Take src_addr and ckpt_addr from the response to the descriptor read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_armed <= 1'b0;
      desc_waiting <= 1'b0;
      counts_requested <= 1'b0;
      cleared_requested <= 1'b0;
      ckpt_refused <= 1'b0;
    end else begin
      if (desc_fetch) begin
        desc_armed <= 1'b1;
      end else if (desc_armed && ctrl_take) begin
        desc_armed <= 1'b0;
        desc_waiting <= 1'b1;
        desc_tag <= ctrl_req_tag;
      end
      if (desc_waiting && ctrl_rsp_valid && ctrl_rsp_tag == desc_tag) begin
        desc_waiting <= 1'b0;
        desc_src_addr <= ctrl_rsp_data[127:64];
        desc_ckpt_addr <= ctrl_rsp_data[255:192];
      end
      if (ckpt_request) begin
        counts_requested <= !ckpt_clear;
        cleared_requested <= ckpt_clear;
      end else if (flush) begin
        counts_requested <= 1'b0;
        cleared_requested <= 1'b0;
      end
      if (ckpt_done && !ckpt_ok) begin
        ckpt_refused <= 1'b1;
      end else if (flush) begin
        ckpt_refused <= 1'b0;
      end
    end
  end

  // Two areas of equal size are apart when their bases differ by at least that size
  assign areas_apart = desc_ckpt_addr >= desc_src_addr
      ? desc_ckpt_addr - desc_src_addr >= CkptAreaBytes
      : desc_src_addr - desc_ckpt_addr >= CkptAreaBytes;
  assign counts_refused = resume && job_started && counts_requested && ckpt_refused;

  // A started resume whose counts write failed leaves the loaded checkpoint standing only
  // when its own area lies apart from the loaded one. A failed cleared write sets no flag.
  resume_refused_apart_stands :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_beat && counts_refused && areas_apart |-> rec_flags[1:0] == 2'b10);
  resume_refused_shared_neither :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_beat && counts_refused && !areas_apart |-> rec_flags[1:0] == 2'b00);
  cleared_refused_neither :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_beat && cleared_requested && ckpt_refused |-> rec_flags[1:0] == 2'b00);

endmodule

bind ibs_job_engine ibs_job_chk #(
    .LEVELS(LEVELS)
) u_job_chk (
    .clk(clk),
    .rst_n(rst_n),
    .start(job.start),
    .stop(job.stop),
    .flush(job.flush),
    .all_idle(job.rd_idle && job.stg_idle && job.tree_idle && job.out_idle && job.wr_idle),
    .busy(csr.busy),
    .job_good(csr.job_good),
    .job_failed(csr.job_failed),
    .ctrl_req_valid(ctrl.req_valid),
    .ctrl_req_ready(ctrl.req_ready),
    .ctrl_req_addr(ctrl.req_addr),
    .ctrl_req_beats(ctrl.req_beats),
    .ctrl_req_tag(ctrl.req_tag),
    .ctrl_rsp_valid(ctrl.rsp_valid),
    .ctrl_rsp_last(ctrl.rsp_last),
    .ctrl_rsp_tag(ctrl.rsp_tag),
    .ctrl_rsp_data(ctrl.rsp_data),
    .load_valid(load.valid),
    .load_ready(load.ready),
    .load_base(load.base),
    .load_length(load.length),
    .load_first(load.first),
    .load_arrived(load.arrived),
    .rec_valid(rec.valid),
    .rec_ready(rec.ready),
    .rec_addr(rec.addr),
    .rec_beats(rec.beats),
    .rec_last(rec.last),
    .ckpt_writing(csr.ckpt_info[3] || state == S_TABLE),
    .desc_fetch(desc_fetch),
    .wr_ids_retired(job.wr_ids_retired),
    .status_ids_retired(csr.wr_ids_retired),
    .rf_opcode(job.cfg.opcode == ibs_pkg::OP_RUNFORM),
    .rf_entries(job.cfg.num_entries),
    .resume(resume_job),
    .rec_status(rec.data[31:24]),
    .rec_flags(rec.data[55:48]),
    .ckpt_request(ckpt_write_req),
    .ckpt_clear(ckpt_write_clear),
    .ckpt_done(ckpt_write_done),
    .ckpt_ok(ckpt_write_ok),
    .stands(csr.ckpt_info[1])
);
