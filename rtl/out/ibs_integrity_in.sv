// Input-order check

module ibs_integrity_in #(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned KEY_W  = 132
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    flush,
    input  logic                                    check,
           ibs_pop_if.chk                           pop,
           ibs_seed_if.chk                          seed,
    output logic                                    sweeping,
    output logic                                    order_fault,
    output logic                                    ecc_fault,
    output logic                                    ecc_corrected,
    output logic           [            LEVELS-1:0] fault_run,
    output logic           [ibs_pkg::RUN_LEN_W-1:0] fault_offset
);
  import ibs_pkg::*;

  localparam int unsigned RUNS = 2 ** LEVELS;
  localparam int unsigned CW_W = KEY_W + ibs_secded_pkg::chk_bits(KEY_W);
  localparam int unsigned KEY_HALF_W = KEY_W / 2;
  localparam int unsigned SEED_DEPTH = 8;
  localparam int unsigned SEED_PTR_W = $clog2(SEED_DEPTH);
  localparam int unsigned SEED_CNT_W = $clog2(SEED_DEPTH + 1);
  // A seed beat taken by staging in cycle t is pushed here in t + KEYNORM_LAT + 1, so
  // ready leaves room for the seeds still on their way.
  localparam int unsigned SEED_SLACK = KEYNORM_LAT + 2;

  typedef struct packed {
    logic valid;
    logic [LEVELS-1:0] run;
    logic [KEY_W-1:0] key;
  } seed_t;

  // Pop pipeline, one slot per stage
  logic [3:0] pop_valid;
  logic [3:0][LEVELS-1:0] pop_run;
  logic [3:0][RUN_LEN_W-1:0] pop_offset;
  logic [2:0][KEY_W-1:0] pop_key;

  // Table ports
  logic table_we;
  logic [LEVELS-1:0] table_waddr;
  logic [KEY_W-1:0] table_wkey;
  logic [CW_W-1:0] table_wdata;
  logic [CW_W-1:0] table_rdata;
  logic bank_we;
  logic [LEVELS-1:0] bank_waddr;
  logic [CW_W-1:0] bank_wdata;
  logic [KEY_W-1:0] read_key;
  logic read_corrected;
  logic read_uncorr;

  // Seed queue
  seed_t seed_in;
  seed_t [SEED_DEPTH-1:0] seed_q;
  logic [SEED_PTR_W-1:0] seed_wr_ptr;
  logic [SEED_PTR_W-1:0] seed_rd_ptr;
  logic [SEED_CNT_W-1:0] seed_count;
  logic seed_drain;
  logic seed_in_hit;
  logic [SEED_DEPTH-1:0] seed_hit;
  logic [KEY_W-1:0] seed_hit_key;

  // Predecessor selection
  logic [LEVELS-1:0] sweep_addr;
  logic write_hit;
  logic [KEY_W-1:0] write_key;
  logic bank_hit;
  logic bank_hit_q;
  logic [KEY_W-1:0] bank_key_q;
  logic queue_hit;
  logic [KEY_W-1:0] queue_key;
  logic [KEY_W-1:0] table_key;
  logic table_uncorr;
  logic table_corr;
  logic prior_corr;
  logic write_hit_q;
  logic queue_hit_q;
  logic [KEY_W-1:0] write_key_q;
  logic [KEY_W-1:0] queue_key_q;
  logic prior_uncorr;
  logic key_high_lt;
  logic key_high_eq;
  logic key_low_lt;

  // Clear the table after reset and at every job end
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      sweeping   <= 1'b1;
      sweep_addr <= '0;
    end else if (sweeping) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (&sweep_addr) begin
        sweeping <= 1'b0;
      end
    end
  end

  // Register each pop
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pop_valid <= '0;
    end else begin
      pop_valid <= {pop_valid[2:0], pop.valid};
    end
  end

  always_ff @(posedge clk) begin
    pop_run[0] <= pop.run;
    pop_offset[0] <= pop.offset;
    pop_key[0] <= pop.key;
    for (int s = 1; s < 4; s++) begin
      pop_run[s] <= pop_run[s-1];
      pop_offset[s] <= pop_offset[s-1];
    end
    for (int s = 1; s < 3; s++) begin
      pop_key[s] <= pop_key[s-1];
    end
  end

  // Take seeds while the queue has room for those in flight
  assign seed.ready = !sweeping && seed_count < SEED_CNT_W'(SEED_DEPTH - SEED_SLACK);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      seed_in.valid <= 1'b0;
    end else begin
      seed_in.valid <= seed.valid;
    end
  end

  always_ff @(posedge clk) begin
    seed_in.run <= seed.run;
    seed_in.key <= seed.key;
  end

  // Find a queued seed for the run being read, at most one per run
  always_comb begin
    seed_in_hit  = seed_in.valid && seed_in.run == pop_run[0];
    seed_hit_key = '0;
    for (int i = 0; i < SEED_DEPTH; i++) begin
      seed_hit[i] = seed_q[i].valid && seed_q[i].run == pop_run[0];
      seed_hit_key |= seed_hit[i] ? seed_q[i].key : '0;
    end
    if (seed_in_hit) begin
      seed_hit_key = seed_in.key;
    end
  end

  // Write queued seeds in cycles without a pop write
  assign seed_drain = !sweeping && !pop_valid[1] && seed_count != '0;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      seed_wr_ptr <= '0;
      seed_rd_ptr <= '0;
      seed_count  <= '0;
      for (int i = 0; i < SEED_DEPTH; i++) begin
        seed_q[i].valid <= 1'b0;
      end
    end else begin
      // Drop a seed once its run has popped, or when a retried burst sends the run's seed again
      for (int i = 0; i < SEED_DEPTH; i++) begin
        if ((pop_valid[0] && seed_hit[i]) || (seed_in.valid && seed_q[i].run == seed_in.run)) begin
          seed_q[i].valid <= 1'b0;
        end
      end
      if (seed_drain) begin
        seed_q[seed_rd_ptr].valid <= 1'b0;
        seed_rd_ptr <= seed_rd_ptr + 1'b1;
      end
      if (seed_in.valid) begin
        seed_q[seed_wr_ptr] <= seed_in;
        seed_q[seed_wr_ptr].valid <= !(pop_valid[0] && seed_in_hit);
        seed_wr_ptr <= seed_wr_ptr + 1'b1;
      end
      seed_count <= seed_count + SEED_CNT_W'(seed_in.valid) - SEED_CNT_W'(seed_drain);
    end
  end

  // Pick the table write, sweep first, then the pop, then a seed
  always_comb begin
    table_we = 1'b0;
    table_waddr = sweep_addr;
    table_wkey = '0;
    if (sweeping) begin
      table_we = 1'b1;
    end else if (pop_valid[1]) begin
      table_we = 1'b1;
      table_waddr = pop_run[1];
      table_wkey = pop_key[1];
    end else if (seed_drain) begin
      table_we = seed_q[seed_rd_ptr].valid;
      table_waddr = seed_q[seed_rd_ptr].run;
      table_wkey = seed_q[seed_rd_ptr].key;
    end
  end

  ibs_secded_enc #(
      .DATA_W(KEY_W)
  ) u_enc (
      .data(table_wkey),
      .cw  (table_wdata)
  );

  // Register the table write port, so that the macro pins see flops rather than the write
  // select and the SECDED encoder
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_we <= 1'b0;
    end else begin
      bank_we <= table_we;
    end
  end

  always_ff @(posedge clk) begin
    bank_waddr <= table_waddr;
    bank_wdata <= table_wdata;
  end

  ibs_ram_1r1w #(
      .WIDTH(CW_W),
      .DEPTH(RUNS)
  ) u_last (
      .clk  (clk),
      .we   (bank_we),
      .waddr(bank_waddr),
      .wdata(bank_wdata),
      .re   (pop_valid[0]),
      .raddr(pop_run[0]),
      .rdata(table_rdata)
  );

  // Forward the two writes that the read misses: the one chosen in the read cycle and the one
  // still in the bank register, which lands on the same edge as the read
  assign write_hit = table_we && !sweeping && table_waddr == pop_run[0];
  assign write_key = table_wkey;
  assign bank_hit  = bank_we && bank_waddr == pop_run[0];
  assign queue_hit = seed_in_hit || seed_hit != '0;
  assign queue_key = seed_hit_key;

  always_ff @(posedge clk) begin
    write_hit_q <= write_hit;
    write_key_q <= write_key;
    bank_hit_q  <= bank_hit;
    bank_key_q  <= bank_wdata[KEY_W-1:0];
    queue_hit_q <= queue_hit;
    queue_key_q <= queue_key;
  end

  // Correct the table word
  ibs_secded_dec #(
      .DATA_W(KEY_W)
  ) u_dec (
      .cw           (table_rdata),
      .data         (read_key),
      .corrected    (read_corrected),
      .uncorrectable(read_uncorr)
  );

  always_ff @(posedge clk) begin
    table_key <= read_key;
    table_uncorr <= read_uncorr && !write_hit_q && !bank_hit_q && !queue_hit_q;
    table_corr <= read_corrected && !write_hit_q && !bank_hit_q && !queue_hit_q;
    // A queued seed is newer than a seed drained in the read cycle, which a retried burst can leave
    if (queue_hit_q) begin
      table_key <= queue_key_q;
    end else if (write_hit_q) begin
      table_key <= write_key_q;
    end else if (bank_hit_q) begin
      table_key <= bank_key_q;
    end
  end

  // Compare with the predecessor, upper and lower halves apart
  always_ff @(posedge clk) begin
    prior_uncorr <= table_uncorr;
    prior_corr   <= table_corr;
    key_high_lt  <= pop_key[2][KEY_W-1:KEY_HALF_W] < table_key[KEY_W-1:KEY_HALF_W];
    key_high_eq  <= pop_key[2][KEY_W-1:KEY_HALF_W] == table_key[KEY_W-1:KEY_HALF_W];
    key_low_lt   <= pop_key[2][KEY_HALF_W-1:0] < table_key[KEY_HALF_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      order_fault <= 1'b0;
      ecc_fault   <= 1'b0;
      ecc_corrected <= 1'b0;
    end else begin
      order_fault <= pop_valid[3] && check && !prior_uncorr &&
          (key_high_lt || (key_high_eq && key_low_lt));
      ecc_fault <= pop_valid[3] && check && prior_uncorr;
      ecc_corrected <= pop_valid[3] && check && prior_corr;
    end
  end

  always_ff @(posedge clk) begin
    fault_run <= pop_run[3];
    fault_offset <= pop_offset[3];
  end

  // A corrected word is only counted, because every pop rewrites its run's word
  logic unused;
  assign unused = |pop.pos;

endmodule
