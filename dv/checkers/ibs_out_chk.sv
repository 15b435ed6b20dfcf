// Output side checkers

module ibs_out_asm_chk #(
    parameter int unsigned CREDITS = 32,
    parameter int unsigned LINE_W  = 1
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic start,
    input logic active,
    input logic tree_req,
    input logic tree_valid,
    input logic take,
    input logic pay_req_valid,
    input logic pay_rsp_valid,
    input logic entry_valid,
    input logic entry_fin,
    input logic entry_damaged,
    input logic open_bad,
    input logic push,
    input logic fifo_full,
    input logic line_valid,
    input logic line_ready,
    input logic [LINE_W-1:0] line_fields,
    input logic [2:0] line_count,
    input logic [2:0] per_line,
    input logic line_eos,
    input logic place,
    input logic place_eot,
    input logic [2:0] fill
);
  int outstanding;

  // Count grants the tree has not used yet
  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + int'(tree_req) - int'(tree_valid && active);
    end
  end

  // Never more grants than credits
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= CREDITS);

  // Only granted entries arrive
  assert property (@(posedge clk) disable iff (!rst_n || flush || start)
      take |-> outstanding > 0 || tree_req);

  // Credits leave room for every line
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !fifo_full);

  // Payload answers line up with the requests
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      pay_req_valid |-> ##4 pay_rsp_valid);

  assert property (@(posedge clk) disable iff (!rst_n || flush)
      entry_valid && !entry_fin && !entry_damaged |-> $past(pay_rsp_valid));

  // Entries from a tree parity fault on read nothing and spoil their line
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      entry_valid && entry_damaged |-> !$past(pay_rsp_valid));

  assert property (@(posedge clk) disable iff (!rst_n || flush || start)
      place && entry_damaged && active |=> open_bad);

  // Stream rules
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      line_valid && !line_ready |=> line_valid && $stable(
      line_fields
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
      line_valid && !line_eos |-> line_count != '0 && line_count <= per_line);

  assert property (@(posedge clk) disable iff (!rst_n) line_valid && line_eos |-> line_count == '0);

  // A tile end closes its line, or only the job end follows it
  logic eot_open;
  logic line_full;

  assign line_full = fill == per_line ? per_line == 3'd1 : fill + 3'd1 == per_line;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      eot_open <= 1'b0;
    end else if (place) begin
      eot_open <= place_eot && !line_full;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || flush) eot_open |-> !place);
endmodule

module ibs_integrity_chk #(
    parameter int unsigned LINE_W = 1,
    parameter int unsigned LEVELS = 12
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic start,
    input logic sweeping,
    input logic check,
    input logic pop_valid,
    input logic [LEVELS-1:0] pop_run,
    input logic seed_valid,
    input logic [LEVELS-1:0] seed_run,
    input logic seed_push,
    input logic seed_full,
    input logic out_valid,
    input logic out_ready,
    input logic [LINE_W-1:0] out_fields,
    input logic push,
    input logic fifo_full,
    input logic stage_eos,
    input logic stage_valid,
    input logic norm4_valid,
    input logic in_fault,
    input logic ecc_fault,
    input logic out_fault,
    input logic err_valid
);

  // No line enters a full FIFO
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !fifo_full);

  // Keys return with their line
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      stage_valid && !stage_eos |-> norm4_valid);

  // Output stream holds its line until taken
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      out_valid && !out_ready |=> out_valid && $stable(
      out_fields
  ));

  // A fault is always reported
  assert property (@(posedge clk) disable iff (!rst_n) in_fault || ecc_fault || out_fault |=>
      err_valid);

  // The last-key table is clear before a job starts
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !sweeping);

  // Seed ready leaves room for every seed in flight
  assert property (@(posedge clk) disable iff (!rst_n || flush) seed_push |-> !seed_full);

  // Mark the runs that have popped in this job
  logic [2**LEVELS-1:0] popped;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      popped <= '0;
    end else if (pop_valid) begin
      popped[pop_run] <= 1'b1;
    end
  end

  // A seed arrives no later than the first pop of its run. The queue search in the cycle after
  // the pop covers a seed in the pop's own cycle, and nothing later.
  assert property (@(posedge clk) disable iff (!rst_n || flush || start)
      seed_valid && check |-> !popped[seed_run]);
endmodule

module ibs_write_mgr_chk (
    input logic clk,
    input logic rst_n,
    input logic awvalid,
    input logic awready,
    input logic [6:0] awid,
    input logic [47:0] awaddr,
    input logic [7:0] awlen,
    input logic wvalid,
    input logic wready,
    input logic wlast,
    input logic [575:0] wfields,
    input logic bready,
    input logic [7:0] outstanding,
    input logic [3:0][7:0] owed,
    input logic [3:0] retired,
    input logic [1:0] cur_id,
    input logic load,
    input logic b_current,
    input logic b_late,
    input logic [6:0] b_id,
    input logic sink,
    input logic data_push,
    input logic data_full,
    input logic burst_push,
    input logic [4:0] burst_fill,
    input logic order_push,
    input logic order_full,
    input logic rec_valid,
    input logic rec_ready,
    input logic [627:0] rec_fields,
    input logic rec_push,
    input logic rec_full,
    input logic rec_pop,
    input logic rec_last,
    input logic up_last
);
  int aw_beats[$];
  int w_beat;

  // Hold AW and W until the handshake
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen}
  ));

  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wlast, wfields}
  ));

  // No VALID or BREADY after a reset edge, BREADY high from the second edge out of reset
  assert property (@(posedge clk) !rst_n |=> !awvalid && !wvalid && !bready);
  assert property (@(posedge clk) rst_n ##1 rst_n |-> bready);

  // At most 128 outstanding per AWID
  assert property (@(posedge clk) disable iff (!rst_n)
      outstanding <= 8'd128 && owed[0] <= 8'd128 && owed[1] <= 8'd128 && owed[2] <= 8'd128
      && owed[3] <= 8'd128);

  // A new AW never goes out on a retired ID, and nothing goes out once every ID is retired
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !retired[cur_id] && !sink);
  assert property (@(posedge clk) disable iff (!rst_n) sink |-> retired == 4'hF);

  // A B is matched to a burst only on the current ID while it is in use
  assert property (@(posedge clk) disable iff (!rst_n)
      b_current |-> b_id == 7'(cur_id) && !retired[cur_id]);
  assert property (@(posedge clk) disable iff (!rst_n)
      b_late |-> !b_current && retired[b_id[1:0]]);

  // The queue of the current ID never holds more than the ID owes
  assert property (@(posedge clk) disable iff (!rst_n)
      !retired[cur_id] |-> outstanding <= owed[cur_id]);

  // No FIFO overflow
  assert property (@(posedge clk) disable iff (!rst_n) data_push |-> !data_full);
  assert property (@(posedge clk) disable iff (!rst_n) burst_push |-> burst_fill != 5'd16);
  assert property (@(posedge clk) disable iff (!rst_n) order_push |-> !order_full);
  assert property (@(posedge clk) disable iff (!rst_n) rec_push |-> !rec_full);

  // A record source holds each beat until the write manager takes it
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid && !rec_ready |=> rec_valid && $stable(
      rec_fields
  ));

  // Record beats end where the record says
  assert property (@(posedge clk) disable iff (!rst_n) rec_pop |-> rec_last == up_last);

  // W beats follow AW order and AWLEN
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_beats.delete();
      w_beat <= 0;
    end else begin
      if (awvalid && awready) begin
        aw_beats.push_back(int'(awlen) + 1);
      end
      if (wvalid && wready) begin
        assert (aw_beats.size() > 0)
        else $error("W beat ahead of its AW");
        if (aw_beats.size() > 0) begin
          assert (wlast == (w_beat + 1 == aw_beats[0]))
          else $error("WLAST at beat %0d of %0d", w_beat, aw_beats[0]);
          if (wlast) begin
            void'(aw_beats.pop_front());
            w_beat <= 0;
          end else begin
            w_beat <= w_beat + 1;
          end
        end
      end
    end
  end
endmodule

bind ibs_out_asm ibs_out_asm_chk #(
    .LINE_W($bits(head))
) u_out_asm_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (job.flush),
    .start        (job.start),
    .active       (active),
    .tree_req     (tree.req),
    .tree_valid   (tree.valid),
    .take         (take),
    .pay_req_valid(pay.req_valid),
    .pay_rsp_valid(pay.rsp_valid),
    .entry_valid  (entry.valid),
    .entry_fin    (entry.fin),
    .entry_damaged(entry_damaged),
    .open_bad     (packed_line.bad),
    .push         (push),
    .fifo_full    (fifo_full),
    .line_valid   (line.valid),
    .line_ready   (line.ready),
    .line_fields  (head),
    .line_count   (line.count),
    .per_line     (per_line),
    .line_eos     (line.eos),
    .place        (entry.valid && !entry.fin),
    .place_eot    (entry.eot),
    .fill         (fill)
);

bind ibs_integrity ibs_integrity_chk #(
    .LINE_W($bits(head)),
    .LEVELS(LEVELS)
) u_integrity_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (job.flush),
    .check      (!runform),
    .pop_valid  (pop.valid),
    .pop_run    (pop.run),
    .seed_valid (seed.valid),
    .seed_run   (seed.run),
    .out_valid  (out.valid),
    .out_ready  (out.ready),
    .out_fields (head),
    .start      (job.start),
    .sweeping   (in_sweeping),
    .seed_push  (u_in.seed_in.valid),
    .seed_full  (u_in.seed_count == 4'd8 && !u_in.seed_drain),
    .push       (line_push),
    .fifo_full  (fifo_full),
    .stage_eos  (u_out.stage[3].eos),
    .stage_valid(u_out.stage_valid[3]),
    .norm4_valid(norm4_valid),
    .in_fault   (in_fault),
    .ecc_fault  (ecc_fault),
    .out_fault  (out_fault),
    .err_valid  (err.err.valid)
);

bind ibs_write_mgr ibs_write_mgr_chk u_write_mgr_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .awvalid        (m_axi_wr_awvalid),
    .awready        (m_axi_wr_awready),
    .awid           (m_axi_wr_awid),
    .awaddr         (m_axi_wr_awaddr),
    .awlen          (m_axi_wr_awlen),
    .wvalid         (m_axi_wr_wvalid),
    .wready         (m_axi_wr_wready),
    .wlast          (m_axi_wr_wlast),
    .wfields        ({m_axi_wr_wdata, m_axi_wr_wstrb}),
    .bready         (m_axi_wr_bready),
    .outstanding    (outstanding),
    .owed           (u_response.owed),
    .retired        (u_response.retired),
    .cur_id         (cur_id),
    .load           (load_record || load_output),
    .b_current      (u_response.b_current),
    .b_late         (u_response.b_late),
    .b_id           (u_response.b_id),
    .sink           (sink),
    .data_push      (line_keep),
    .data_full      (data_full),
    .burst_push     (close_burst),
    .burst_fill     (burst_fill),
    .order_push     (aw_fire),
    .order_full     (u_beats.order_full),
    .rec_valid      (rec.valid),
    .rec_ready      (rec.ready),
    .rec_fields     ({rec.addr, rec.data, rec.strb, rec.beats, rec.last}),
    .rec_push       (u_record.take),
    .rec_full       (u_record.full),
    .rec_pop        (rec_pop),
    .rec_last       (u_record.head_last),
    .up_last        (u_beats.up_last)
);
