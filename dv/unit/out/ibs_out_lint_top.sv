// Output side with flat ports for lint

module ibs_out_lint_top
  import ibs_pkg::*;
#(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned KEY_W  = 132
) (
    input logic clk,
    input logic rst_n,
    input logic job_start,
    input logic job_stop,
    input logic job_flush,
    input job_cfg_t job_cfg,
    output logic out_idle,
    output logic wr_idle,
    output logic out_done,
    output logic [CNT_W-1:0] out_count,
    output logic [CRC_W-1:0] out_sum,
    output logic tree_req,
    input logic tree_valid,
    input logic [KEY_W-1:0] tree_key,
    input logic [LEVELS-1:0] tree_run,
    input logic [TAG_W-1:0] tree_tag,
    input logic tree_fin,
    input logic tree_eot,
    input logic tree_bad,
    output logic pay_req_valid,
    output logic [PTAG_LINE_W-1:0] pay_req_line,
    output logic [PTAG_POS_W-1:0] pay_req_pos,
    output logic pay_req_free,
    output logic [LEVELS-1:0] pay_req_run,
    output logic [RUN_LEN_W-1:0] pay_req_offset,
    input logic pay_rsp_valid,
    input logic [AXI_DATA_W-1:0] pay_rsp_data,
    input logic pay_rsp_err,
    input logic load_valid,
    input logic load_ready,
    input logic [LEVELS-1:0] load_run,
    input logic [RUN_LEN_W-1:0] load_first,
    input logic pop_valid,
    input logic [LEVELS-1:0] pop_run,
    input logic [2:0] pop_pos,
    input logic [KEY_W-1:0] pop_key,
    input logic [RUN_LEN_W-1:0] pop_offset,
    input logic seed_valid,
    input logic [LEVELS-1:0] seed_run,
    input logic [KEY_W-1:0] seed_key,
    output logic seed_ready,
    input job_seed_t job_seed,
    input logic rec_valid,
    output logic rec_ready,
    input logic [AXI_ADDR_W-1:0] rec_addr,
    input logic [AXI_DATA_W-1:0] rec_data,
    input logic [2:0] rec_beats,
    input logic rec_last,
    input logic [ibs_pkg::AXI_STRB_W-1:0] rec_strb,
    output logic rec_done,
    output logic rec_err,
    output err_t asm_err,
    output err_t chk_err,
    output err_t wr_err,
    output evt_t evt,
    output logic [AXI_ID_W-1:0] m_axi_wr_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_wr_awaddr,
    output logic [7:0] m_axi_wr_awlen,
    output logic [2:0] m_axi_wr_awsize,
    output logic [1:0] m_axi_wr_awburst,
    output logic [3:0] m_axi_wr_awcache,
    output logic [2:0] m_axi_wr_awprot,
    output logic m_axi_wr_awvalid,
    input logic m_axi_wr_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wr_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wr_wstrb,
    output logic m_axi_wr_wlast,
    output logic m_axi_wr_wvalid,
    input logic m_axi_wr_wready,
    input logic [AXI_ID_W-1:0] m_axi_wr_bid,
    input logic [1:0] m_axi_wr_bresp,
    input logic m_axi_wr_bvalid,
    output logic m_axi_wr_bready,
    output logic ckpt_line,
    output logic ckpt_close,
    output logic ckpt_commit,
    output logic [ibs_pkg::CRC_W-1:0] out_sum_settled
);

  ibs_job_if job ();
  ibs_tree_out_if #(
      .RUN_W(LEVELS),
      .KEY_W(KEY_W)
  ) tree ();
  ibs_payload_rd_if #(.RUN_W(LEVELS)) pay ();
  ibs_run_load_if #(.RUN_W(LEVELS)) load ();
  ibs_pop_if #(
      .RUN_W(LEVELS),
      .KEY_W(KEY_W)
  ) pop ();
  ibs_seed_if #(
      .RUN_W(LEVELS),
      .KEY_W(KEY_W)
  ) seed ();
  ibs_wr_stream_if line ();
  ibs_wr_stream_if checked ();
  ibs_rec_wr_if rec ();
  ibs_err_if asm_err_if ();
  ibs_err_if chk_err_if ();
  ibs_err_if wr_err_if ();
  evt_t asm_evt;
  evt_t chk_evt;
  evt_t wr_evt;

  // Tie the job, tree, payload, pop and record sides to ports
  assign job.start = job_start;
  assign job.stop = job_stop;
  assign job.flush = job_flush;
  assign job.cfg = job_cfg;
  assign job.seed = job_seed;
  assign job.rd_idle = 1'b1;
  assign job.stg_idle = 1'b1;
  assign job.tree_idle = 1'b1;
  assign job.in_count = '0;
  assign job.in_sum = '0;
  assign out_idle = job.out_idle;
  assign wr_idle = job.wr_idle;
  assign out_done = job.out_done;
  assign out_count = job.out_count;
  assign out_sum = job.out_sum;
  assign tree_req = tree.req;
  assign tree.valid = tree_valid;
  assign tree.key = tree_key;
  assign tree.run = tree_run;
  assign tree.tag = tree_tag;
  assign tree.fin = tree_fin;
  assign tree.eot = tree_eot;
  assign tree.bad = tree_bad;
  assign pay_req_valid = pay.req_valid;
  assign pay_req_line = pay.req_line;
  assign pay_req_pos = pay.req_pos;
  assign pay_req_free = pay.req_free;
  assign pay_req_run = pay.req_run;
  assign pay_req_offset = pay.req_offset;
  assign pay.rsp_valid = pay_rsp_valid;
  assign pay.rsp_data = pay_rsp_data;
  assign pay.rsp_err = pay_rsp_err;
  assign load.valid = load_valid;
  assign load.ready = load_ready;
  assign load.run = load_run;
  assign load.first = load_first;
  assign pop.valid = pop_valid;
  assign pop.run = pop_run;
  assign pop.pos = pop_pos;
  assign pop.key = pop_key;
  assign pop.offset = pop_offset;
  assign seed.valid = seed_valid;
  assign seed.run = seed_run;
  assign seed.key = seed_key;
  assign seed_ready = seed.ready;
  assign rec.valid = rec_valid;
  assign rec_ready = rec.ready;
  assign rec.addr = rec_addr;
  assign rec.data = rec_data;
  assign rec.beats = rec_beats;
  assign rec.last = rec_last;
  assign rec.strb = rec_strb;
  assign rec_done = rec.done;
  assign rec_err = rec.err;
  assign asm_err = asm_err_if.err;
  assign chk_err = chk_err_if.err;
  assign wr_err = wr_err_if.err;
  assign evt = asm_evt | chk_evt | wr_evt;

  ibs_out_asm #(
      .LEVELS(LEVELS),
      .KEY_W (KEY_W)
  ) u_asm (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job),
      .load (load),
      .tree (tree),
      .pay  (pay),
      .line (line),
      .err  (asm_err_if),
      .evt  (asm_evt)
  );

  ibs_integrity #(
      .LEVELS(LEVELS),
      .KEY_W (KEY_W)
  ) u_integrity (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job),
      .in   (line),
      .out  (checked),
      .pop  (pop),
      .seed (seed),
      .err  (chk_err_if),
      .evt  (chk_evt)
  );

  ibs_write_mgr u_write (
      .clk             (clk),
      .rst_n           (rst_n),
      .job             (job),
      .stream          (checked),
      .rec             (rec),
      .err             (wr_err_if),
      .evt             (wr_evt),
      .ckpt_line       (ckpt_line),
      .ckpt_close      (ckpt_close),
      .ckpt_commit     (ckpt_commit),
      .out_sum_settled (out_sum_settled),
      .m_axi_wr_awid   (m_axi_wr_awid),
      .m_axi_wr_awaddr (m_axi_wr_awaddr),
      .m_axi_wr_awlen  (m_axi_wr_awlen),
      .m_axi_wr_awsize (m_axi_wr_awsize),
      .m_axi_wr_awburst(m_axi_wr_awburst),
      .m_axi_wr_awcache(m_axi_wr_awcache),
      .m_axi_wr_awprot (m_axi_wr_awprot),
      .m_axi_wr_awvalid(m_axi_wr_awvalid),
      .m_axi_wr_awready(m_axi_wr_awready),
      .m_axi_wr_wdata  (m_axi_wr_wdata),
      .m_axi_wr_wstrb  (m_axi_wr_wstrb),
      .m_axi_wr_wlast  (m_axi_wr_wlast),
      .m_axi_wr_wvalid (m_axi_wr_wvalid),
      .m_axi_wr_wready (m_axi_wr_wready),
      .m_axi_wr_bid    (m_axi_wr_bid),
      .m_axi_wr_bresp  (m_axi_wr_bresp),
      .m_axi_wr_bvalid (m_axi_wr_bvalid),
      .m_axi_wr_bready (m_axi_wr_bready)
  );

endmodule
