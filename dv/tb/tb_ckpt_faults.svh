// Output assembler count-table plants

  `define TB_OFFSET_COUNTS u_dut.u_out_asm.u_counts
  localparam int unsigned OFFSET_FLIP_LOW = 3;
  localparam int unsigned OFFSET_FLIP_HIGH = 17;

  // Flip count bits of a run's word once the output has reached an offset.
  // At a falling edge the RAM's write port names the write of the coming rising
  // edge, and the flip waits while that write is the run's own, because it would
  // replace the changed word.
  task automatic offset_flip_after(int unsigned bits, int unsigned run, longint unsigned offset);
    addr_t out_addr = addr_t'(original_desc[191:128]);
    while (!(out_aw_seen && out_aw_top >= out_addr + 48'(offset)) && record_b_cycle < 0)
      @(negedge clk);
    do
      @(negedge clk);
    while (`TB_OFFSET_COUNTS.we && int'(`TB_OFFSET_COUNTS.waddr) == int'(run) &&
           record_b_cycle < 0);
    if (record_b_cycle >= 0) return;
    `TB_OFFSET_COUNTS.g_model.mem[run][OFFSET_FLIP_LOW] ^= 1'b1;
    if (bits > 1) `TB_OFFSET_COUNTS.g_model.mem[run][OFFSET_FLIP_HIGH] ^= 1'b1;
    offset_flipped_run = int'(run);
    progress($sformatf("%0d bit(s) flipped in the output assembler count word of run %0d", bits, run
             ));
  endtask

  `undef TB_OFFSET_COUNTS

  // Byte offset of the output burst that holds the run's first entry in the model's order
  function automatic longint unsigned first_entry_burst(int unsigned run);
    foreach (order_run[n]) begin
      if (order_run[n] == run) return longint'(n) * entry_bytes_of_job() / 256 * 256;
    end
    fail_now($sformatf("run %0d has no entry in order.txt", run));
    return 0;
  endfunction

  // Check that nothing from the burst of the run's first entry on was issued or committed
  function automatic void check_offset_ecc(int attempt, int unsigned run, record_t record);
    addr_t out_addr = addr_t'(original_desc[191:128]);
    longint unsigned burst_offset = first_entry_burst(run);
    if (record.out_count * entry_bytes_of_job() > burst_offset)
      error($sformatf(
            "job %0d: %0d entries committed, past the burst at offset %0d with run %0d's first entry",
            attempt,
            record.out_count,
            burst_offset,
            run
            ));
    if (out_aw_seen && out_aw_top >= out_addr + 48'(burst_offset))
      error($sformatf(
            "job %0d: output AW at %h issued, the burst of run %0d's first entry starts at %h",
            attempt,
            out_aw_top,
            run,
            out_addr + 48'(burst_offset)
            ));
    progress($sformatf(
             "job %0d: %0d entries committed, none from the burst at offset %0d on",
             attempt,
             record.out_count,
             burst_offset
             ));
  endfunction

// Output area scrub and write stop

  localparam logic [7:0] SCRUB_BYTE = 8'hA5;

  // Fill the output area in the memory model without recording a write, so the final
  // compare sees only what later jobs wrote
  function automatic void scrub_output(int attempt);
    addr_t out_addr = addr_t'(original_desc[191:128]);
    longint unsigned bytes = total_out_count * entry_bytes_of_job();
    for (longint unsigned offset = 0; offset < bytes; offset += 64)
      mem_lines[out_addr+48'(offset)] = {64{SCRUB_BYTE}};
    progress($sformatf("job %0d: output area %h scrubbed over %0d bytes", attempt, out_addr,
                       bytes));
  endfunction

  // Check that no output burst at or past the offset was issued or committed
  function automatic void check_write_stop(int attempt, longint unsigned stop_offset,
                                           record_t record);
    addr_t out_addr = addr_t'(original_desc[191:128]);
    bit clean = 1'b1;
    if (record.out_count * entry_bytes_of_job() > stop_offset) begin
      error($sformatf(
            "job %0d: %0d entries committed, past the output burst at offset %0d",
            attempt,
            record.out_count,
            stop_offset
            ));
      clean = 1'b0;
    end
    if (out_aw_seen && out_aw_top >= out_addr + 48'(stop_offset)) begin
      error($sformatf(
            "job %0d: output AW at %h issued, nothing may go out from %h on",
            attempt,
            out_aw_top,
            out_addr + 48'(stop_offset)
            ));
      clean = 1'b0;
    end
    if (clean)
      progress($sformatf(
               "job %0d: %0d entries committed, %0d output bursts issued, none from offset %0d on",
               attempt,
               record.out_count,
               out_aws,
               stop_offset
               ));
  endfunction
