// Staging half state

module ibs_staging_half #(
    parameter int unsigned LEVELS  = 12,
    parameter int unsigned CHUNK_W = 28,
    parameter int unsigned TAG_W   = 8
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               flush,
    output logic               sweeping,
    input  logic               chunk_valid,
    input  logic [ LEVELS-1:0] chunk_run,
    input  logic               chunk_half,
    input  logic [        2:0] chunk_count,
    input  logic               chunk_last,
    input  logic [CHUNK_W-1:0] chunk_number,
    input  logic               pop_valid,
    input  logic [ LEVELS-1:0] pop_run,
    input  logic               pop_half,
    input  logic               rd_valid,
    input  logic [ LEVELS-1:0] rd_run,
    input  logic               rd_half,
    output logic [CHUNK_W-1:0] rd_chunk,
    output logic               pay_rel_valid,
    output logic [ LEVELS-1:0] pay_rel_run,
    output logic               pay_rel_half,
    output logic               pay_rel_urgent,
    output logic               key_rel_valid,
    output logic [ LEVELS-1:0] key_rel_run,
    output logic               key_rel_half,
    output logic               key_rel_urgent
);

  typedef logic [LEVELS-1:0] run_t;
  typedef logic [TAG_W-1:0] tag_t;

  // Chunk held by a half, as the payload side sees it
  typedef struct packed {
    logic valid;
    logic last;
    logic [2:0] count;
    tag_t tag;
    logic [CHUNK_W-1:0] chunk;
  } pay_half_t;

  // Chunk held by a half, as the key side sees it
  typedef struct packed {
    logic valid;
    logic last;
    logic [2:0] count;
    tag_t tag;
  } key_half_t;

  // Entries consumed from the chunk named by tag
  typedef struct packed {
    logic valid;
    tag_t tag;
    logic [2:0] used;
  } used_t;

  // Chunk whose keys or payload entries have all been used
  typedef struct packed {
    logic valid;
    tag_t tag;
  } done_t;

  // Clear the tables after reset and flush
  run_t sweep_addr;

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

  // Register every request once, because the tables register their read ports as well
  logic cq_valid;
  run_t cq_run;
  logic cq_half;
  logic [2:0] cq_count;
  logic cq_last;
  logic [CHUNK_W-1:0] cq_chunk;
  logic rq_valid;
  run_t rq_run;
  logic rq_half;
  logic kq_valid;
  run_t kq_run;
  logic kq_half;

  always_ff @(posedge clk) begin
    if (!rst_n || sweeping) begin
      cq_valid <= 1'b0;
      rq_valid <= 1'b0;
      kq_valid <= 1'b0;
    end else begin
      cq_valid <= chunk_valid;
      rq_valid <= rd_valid;
      kq_valid <= pop_valid;
    end
  end

  always_ff @(posedge clk) begin
    cq_run   <= chunk_run;
    cq_half  <= chunk_half;
    cq_count <= chunk_count;
    cq_last  <= chunk_last;
    cq_chunk <= chunk_number;
    rq_run   <= rd_run;
    rq_half  <= rd_half;
    kq_run   <= pop_run;
    kq_half  <= pop_half;
  end

  // Count chunks per run for the tags, which must not depend on the chunk numbers received
  logic c1_valid;
  run_t c1_run;
  logic c1_half;
  logic [2:0] c1_count;
  logic c1_last;
  logic [CHUNK_W-1:0] c1_chunk;
  logic c2_valid;
  run_t c2_run;
  tag_t c2_next;
  logic c3_valid;
  run_t c3_run;
  tag_t c3_next;
  tag_t next_rdata;
  tag_t c1_tag;

  ibs_staging_table #(
      .WIDTH (TAG_W),
      .LEVELS(LEVELS)
  ) u_next (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .sweep_addr(sweep_addr),
      .we        (c1_valid),
      .waddr     (c1_run),
      .wdata     (c1_tag + 1'b1),
      .re        (chunk_valid),
      .raddr     (chunk_run),
      .rdata     (next_rdata)
  );

  // A table write lands two cycles after its stage-1 cycle, so the two counts written last are
  // forwarded, the newer first
  always_comb begin
    c1_tag = next_rdata;
    if (c3_valid && c3_run == c1_run) begin
      c1_tag = c3_next;
    end
    if (c2_valid && c2_run == c1_run) begin
      c1_tag = c2_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || sweeping) begin
      c1_valid <= 1'b0;
      c2_valid <= 1'b0;
      c3_valid <= 1'b0;
    end else begin
      c1_valid <= cq_valid;
      c2_valid <= c1_valid;
      c3_valid <= c2_valid;
    end
  end

  always_ff @(posedge clk) begin
    c1_run   <= cq_run;
    c1_half  <= cq_half;
    c1_count <= cq_count;
    c1_last  <= cq_last;
    c1_chunk <= cq_chunk;
    c2_run   <= c1_run;
    c2_next  <= c1_tag + 1'b1;
    c3_run   <= c2_run;
    c3_next  <= c2_next;
  end

  // Keep the tables in one bank per half
  pay_half_t [1:0] pay_half;
  key_half_t [1:0] key_half;
  used_t [1:0] pay_used;
  used_t [1:0] key_used;
  done_t [1:0] key_done;
  done_t [1:0] pay_done;

  logic k1_valid;
  run_t k1_run;
  logic k1_half;
  logic k1_write;
  used_t k1_used;
  logic k1_done;
  logic p1_valid;
  run_t p1_run;
  logic p1_half;
  logic p1_write;
  used_t p1_used;
  logic p1_pay_done;
  logic p2_write;
  logic p2_done;
  run_t p2_run;
  logic p2_half;
  used_t p2_used;
  logic p3_write;
  logic p3_done;
  run_t p3_run;
  logic p3_half;
  used_t p3_used;

  for (genvar h = 0; h < 2; h++) begin : g_half
    logic chunk_we;
    assign chunk_we = c1_valid && c1_half == 1'(h);

    ibs_staging_table #(
        .WIDTH ($bits(pay_half_t)),
        .LEVELS(LEVELS)
    ) u_pay_half (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (flush),
        .sweep_addr(sweep_addr),
        .we        (chunk_we),
        .waddr     (c1_run),
        .wdata     ({1'b1, c1_last, c1_count, c1_tag, c1_chunk}),
        .re        (rd_valid),
        .raddr     (rd_run),
        .rdata     (pay_half[h])
    );

    ibs_staging_table #(
        .WIDTH ($bits(key_half_t)),
        .LEVELS(LEVELS)
    ) u_key_half (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (flush),
        .sweep_addr(sweep_addr),
        .we        (chunk_we),
        .waddr     (c1_run),
        .wdata     ({1'b1, c1_last, c1_count, c1_tag}),
        .re        (pop_valid),
        .raddr     (pop_run),
        .rdata     (key_half[h])
    );

    ibs_staging_table #(
        .WIDTH ($bits(used_t)),
        .LEVELS(LEVELS)
    ) u_pay_used (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (flush),
        .sweep_addr(sweep_addr),
        .we        (p1_write && p1_half == 1'(h)),
        .waddr     (p1_run),
        .wdata     (p1_used),
        .re        (rd_valid),
        .raddr     (rd_run),
        .rdata     (pay_used[h])
    );

    ibs_staging_table #(
        .WIDTH ($bits(used_t)),
        .LEVELS(LEVELS)
    ) u_key_used (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (flush),
        .sweep_addr(sweep_addr),
        .we        (k1_write && k1_half == 1'(h)),
        .waddr     (k1_run),
        .wdata     (k1_used),
        .re        (pop_valid),
        .raddr     (pop_run),
        .rdata     (key_used[h])
    );

    ibs_staging_table #(
        .WIDTH ($bits(done_t)),
        .LEVELS(LEVELS)
    ) u_key_done (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (flush),
        .sweep_addr(sweep_addr),
        .we        (k1_done && k1_half == 1'(h)),
        .waddr     (k1_run),
        .wdata     ({1'b1, k1_used.tag}),
        .re        (rd_valid),
        .raddr     (rd_run),
        .rdata     (key_done[h])
    );

    ibs_staging_table #(
        .WIDTH ($bits(done_t)),
        .LEVELS(LEVELS)
    ) u_pay_done (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (flush),
        .sweep_addr(sweep_addr),
        .we        (p1_pay_done && p1_half == 1'(h)),
        .waddr     (p1_run),
        .wdata     ({1'b1, p1_used.tag}),
        .re        (pop_valid),
        .raddr     (pop_run),
        .rdata     (pay_done[h])
    );
  end

  // Count key pops
  logic k2_write;
  run_t k2_run;
  logic k2_half;
  used_t k2_used;
  logic k2_done;
  logic k3_write;
  run_t k3_run;
  logic k3_half;
  used_t k3_used;
  logic k3_done;
  used_t k1_prev;
  key_half_t k1_hk;

  assign k1_hk = key_half[k1_half];
  assign k1_write = k1_valid && k1_hk.valid;

  always_comb begin
    k1_prev = key_used[k1_half];
    if (k3_write && k3_run == k1_run && k3_half == k1_half) begin
      k1_prev = k3_used;
    end
    if (k2_write && k2_run == k1_run && k2_half == k1_half) begin
      k1_prev = k2_used;
    end
    k1_used.valid = 1'b1;
    k1_used.tag   = k1_hk.tag;
    k1_used.used  = (k1_prev.valid && k1_prev.tag == k1_hk.tag ? k1_prev.used : 3'd0) + 3'd1;
  end

  assign k1_done = k1_write && k1_used.used == k1_hk.count;

  // Payload already done, from the table or from the two reads before.
  // A payload finish in this same cycle is released by the payload side.
  logic k1_pay_done;
  logic k1_other_open;
  logic k1_other_valid;
  logic [2:0] k1_other_count;
  tag_t k1_other_tag;
  used_t k1_other_used;

  assign k1_pay_done = (pay_done[k1_half].valid && pay_done[k1_half].tag == k1_hk.tag) ||
      (p2_done && p2_run == k1_run && p2_half == k1_half && p2_used.tag == k1_hk.tag) ||
      (p3_done && p3_run == k1_run && p3_half == k1_half && p3_used.tag == k1_hk.tag);

  assign k1_other_valid = key_half[!k1_half].valid;
  assign k1_other_count = key_half[!k1_half].count;
  assign k1_other_tag = key_half[!k1_half].tag;
  assign k1_other_used = key_used[!k1_half];
  assign k1_other_open = k1_other_valid && k1_other_count != 3'd0 &&
      !(k1_other_used.valid && k1_other_used.tag == k1_other_tag &&
        k1_other_used.used == k1_other_count);

  always_ff @(posedge clk) begin
    if (!rst_n || sweeping) begin
      k1_valid <= 1'b0;
      k2_write <= 1'b0;
      k2_done <= 1'b0;
      k3_write <= 1'b0;
      k3_done <= 1'b0;
      key_rel_valid <= 1'b0;
    end else begin
      k1_valid <= kq_valid;
      k2_write <= k1_write;
      k2_done <= k1_done;
      k3_write <= k2_write;
      k3_done <= k2_done;
      key_rel_valid <= k1_done && k1_pay_done && !k1_hk.last;
    end
  end

  always_ff @(posedge clk) begin
    k1_run <= kq_run;
    k1_half <= kq_half;
    k2_run <= k1_run;
    k2_half <= k1_half;
    k2_used <= k1_used;
    k3_run <= k2_run;
    k3_half <= k2_half;
    k3_used <= k2_used;
    key_rel_run <= k1_run;
    key_rel_half <= k1_half;
    key_rel_urgent <= !k1_other_open;
  end

  // Count payload reads
  used_t p1_prev;
  pay_half_t p1_hp;
  logic p1_other_valid;
  logic [2:0] p1_other_count;
  tag_t p1_other_tag;
  done_t p1_kd;
  done_t p1_other_kd;
  tag_t p1_tag;
  logic p1_key_done;
  logic p1_other_open;

  assign p1_hp = pay_half[p1_half];
  assign p1_other_valid = pay_half[!p1_half].valid;
  assign p1_other_count = pay_half[!p1_half].count;
  assign p1_other_tag = pay_half[!p1_half].tag;
  assign p1_kd = key_done[p1_half];
  assign p1_other_kd = key_done[!p1_half];
  assign p1_tag = p1_hp.tag;
  assign p1_write = p1_valid && p1_hp.valid;
  assign rd_chunk = p1_hp.chunk;

  always_comb begin
    p1_prev = pay_used[p1_half];
    if (p3_write && p3_run == p1_run && p3_half == p1_half) begin
      p1_prev = p3_used;
    end
    if (p2_write && p2_run == p1_run && p2_half == p1_half) begin
      p1_prev = p2_used;
    end
    p1_used.valid = 1'b1;
    p1_used.tag   = p1_tag;
    p1_used.used  = (p1_prev.valid && p1_prev.tag == p1_tag ? p1_prev.used : 3'd0) + 3'd1;
  end

  // Keys done, including pops whose table write is still in flight
  always_comb begin
    p1_key_done = p1_kd.valid && p1_kd.tag == p1_tag;
    if (k1_done && k1_run == p1_run && k1_half == p1_half && k1_used.tag == p1_tag) begin
      p1_key_done = 1'b1;
    end
    if (k2_done && k2_run == p1_run && k2_half == p1_half && k2_used.tag == p1_tag) begin
      p1_key_done = 1'b1;
    end
    if (k3_done && k3_run == p1_run && k3_half == p1_half && k3_used.tag == p1_tag) begin
      p1_key_done = 1'b1;
    end
  end

  assign p1_pay_done = p1_write && p1_used.used == p1_hp.count;
  assign p1_other_open = p1_other_valid && p1_other_count != 3'd0 &&
      !(p1_other_kd.valid && p1_other_kd.tag == p1_other_tag);

  always_ff @(posedge clk) begin
    if (!rst_n || sweeping) begin
      p1_valid <= 1'b0;
      p2_write <= 1'b0;
      p2_done <= 1'b0;
      p3_write <= 1'b0;
      p3_done <= 1'b0;
      pay_rel_valid <= 1'b0;
    end else begin
      p1_valid <= rq_valid;
      p2_write <= p1_write;
      p2_done <= p1_pay_done;
      p3_write <= p2_write;
      p3_done <= p2_done;
      pay_rel_valid <= p1_pay_done && p1_key_done && !p1_hp.last;
    end
  end

  always_ff @(posedge clk) begin
    p1_run <= rq_run;
    p1_half <= rq_half;
    p2_run <= p1_run;
    p2_half <= p1_half;
    p2_used <= p1_used;
    p3_run <= p2_run;
    p3_half <= p2_half;
    p3_used <= p2_used;
    pay_rel_run <= p1_run;
    pay_rel_half <= p1_half;
    pay_rel_urgent <= !p1_other_open;
  end

endmodule
