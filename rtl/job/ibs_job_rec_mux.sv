// Record port selection

module ibs_job_rec_mux (
    input logic ckpt_sel,
    input logic table_sel,
    ibs_rec_wr_if.src rec,
    ibs_rec_wr_if.wr record_rec,
    ibs_rec_wr_if.wr ckpt_rec,
    ibs_rec_wr_if.wr table_rec
);

  // Hand the port to the checkpoint writer or the run table while they run
  always_comb begin
    rec.valid = record_rec.valid;
    rec.addr  = record_rec.addr;
    rec.data  = record_rec.data;
    rec.strb  = record_rec.strb;
    rec.beats = record_rec.beats;
    rec.last  = record_rec.last;
    if (ckpt_sel) begin
      rec.valid = ckpt_rec.valid;
      rec.addr  = ckpt_rec.addr;
      rec.data  = ckpt_rec.data;
      rec.strb  = ckpt_rec.strb;
      rec.beats = ckpt_rec.beats;
      rec.last  = ckpt_rec.last;
    end else if (table_sel) begin
      rec.valid = table_rec.valid;
      rec.addr  = table_rec.addr;
      rec.data  = table_rec.data;
      rec.strb  = table_rec.strb;
      rec.beats = table_rec.beats;
      rec.last  = table_rec.last;
    end
  end

  assign ckpt_rec.ready = ckpt_sel && rec.ready;
  assign ckpt_rec.done = ckpt_sel && rec.done;
  assign ckpt_rec.err = ckpt_sel && rec.err;
  assign table_rec.ready = table_sel && rec.ready;
  assign table_rec.done = table_sel && rec.done;
  assign table_rec.err = table_sel && rec.err;
  assign record_rec.ready = !(ckpt_sel || table_sel) && rec.ready;
  assign record_rec.done = !(ckpt_sel || table_sel) && rec.done;
  assign record_rec.err = !(ckpt_sel || table_sel) && rec.err;

endmodule
