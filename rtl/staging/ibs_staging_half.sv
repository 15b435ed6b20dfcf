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
  tag_t next_rdata;
  tag_t c1_tag;

  ibs_ram_1r1w #(
      .WIDTH(TAG_W),
      .DEPTH(2 ** LEVELS)
  ) u_next (
      .clk  (clk),
      .we   (sweeping || c1_valid),
      .waddr(sweeping ? sweep_addr : c1_run),
      .wdata(sweeping ? '0 : c1_tag + 1'b1),
      .re   (chunk_valid),
      .raddr(chunk_run),
      .rdata(next_rdata)
  );

  // Forward the count written last cycle, the RAM still returns the old one
  assign c1_tag = c2_valid && c2_run == c1_run ? c2_next : next_rdata;

  always_ff @(posedge clk) begin
    if (!rst_n || sweeping) begin
      c1_valid <= 1'b0;
      c2_valid <= 1'b0;
    end else begin
      c1_valid <= chunk_valid;
      c2_valid <= c1_valid;
    end
  end

  always_ff @(posedge clk) begin
    c1_run   <= chunk_run;
    c1_half  <= chunk_half;
    c1_count <= chunk_count;
    c1_last  <= chunk_last;
    c1_chunk <= chunk_number;
    c2_run   <= c1_run;
    c2_next  <= c1_tag + 1'b1;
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

  for (genvar h = 0; h < 2; h++) begin : g_half
    logic chunk_we;
    assign chunk_we = c1_valid && c1_half == 1'(h);

    ibs_ram_1r1w #(
        .WIDTH($bits(pay_half_t)),
        .DEPTH(2 ** LEVELS)
    ) u_pay_half (
        .clk  (clk),
        .we   (sweeping || chunk_we),
        .waddr(sweeping ? sweep_addr : c1_run),
        .wdata(sweeping ? '0 : {1'b1, c1_last, c1_count, c1_tag, c1_chunk}),
        .re   (rd_valid),
        .raddr(rd_run),
        .rdata(pay_half[h])
    );

    ibs_ram_1r1w #(
        .WIDTH($bits(key_half_t)),
        .DEPTH(2 ** LEVELS)
    ) u_key_half (
        .clk  (clk),
        .we   (sweeping || chunk_we),
        .waddr(sweeping ? sweep_addr : c1_run),
        .wdata(sweeping ? '0 : {1'b1, c1_last, c1_count, c1_tag}),
        .re   (pop_valid),
        .raddr(pop_run),
        .rdata(key_half[h])
    );

    ibs_ram_1r1w #(
        .WIDTH($bits(used_t)),
        .DEPTH(2 ** LEVELS)
    ) u_pay_used (
        .clk  (clk),
        .we   (sweeping || (p1_write && p1_half == 1'(h))),
        .waddr(sweeping ? sweep_addr : p1_run),
        .wdata(sweeping ? '0 : p1_used),
        .re   (rd_valid),
        .raddr(rd_run),
        .rdata(pay_used[h])
    );

    ibs_ram_1r1w #(
        .WIDTH($bits(used_t)),
        .DEPTH(2 ** LEVELS)
    ) u_key_used (
        .clk  (clk),
        .we   (sweeping || (k1_write && k1_half == 1'(h))),
        .waddr(sweeping ? sweep_addr : k1_run),
        .wdata(sweeping ? '0 : k1_used),
        .re   (pop_valid),
        .raddr(pop_run),
        .rdata(key_used[h])
    );

    ibs_ram_1r1w #(
        .WIDTH($bits(done_t)),
        .DEPTH(2 ** LEVELS)
    ) u_key_done (
        .clk  (clk),
        .we   (sweeping || (k1_done && k1_half == 1'(h))),
        .waddr(sweeping ? sweep_addr : k1_run),
        .wdata(sweeping ? '0 : {1'b1, k1_used.tag}),
        .re   (rd_valid),
        .raddr(rd_run),
        .rdata(key_done[h])
    );

    ibs_ram_1r1w #(
        .WIDTH($bits(done_t)),
        .DEPTH(2 ** LEVELS)
    ) u_pay_done (
        .clk  (clk),
        .we   (sweeping || (p1_pay_done && p1_half == 1'(h))),
        .waddr(sweeping ? sweep_addr : p1_run),
        .wdata(sweeping ? '0 : {1'b1, p1_used.tag}),
        .re   (pop_valid),
        .raddr(pop_run),
        .rdata(pay_done[h])
    );
  end

  // Count key pops
  logic k2_write;
  run_t k2_run;
  logic k2_half;
  used_t k2_used;
  logic k2_done;
  used_t k1_prev;
  key_half_t k1_hk;

  assign k1_hk = key_half[k1_half];
  assign k1_write = k1_valid && k1_hk.valid;

  always_comb begin
    k1_prev = key_used[k1_half];
    if (k2_write && k2_run == k1_run && k2_half == k1_half) begin
      k1_prev = k2_used;
    end
    k1_used.valid = 1'b1;
    k1_used.tag   = k1_hk.tag;
    k1_used.used  = (k1_prev.valid && k1_prev.tag == k1_hk.tag ? k1_prev.used : 3'd0) + 3'd1;
  end

  assign k1_done = k1_write && k1_used.used == k1_hk.count;

  // Payload already done, from the table or from the read one cycle earlier.
  // A payload finish in this same cycle is released by the payload side.
  logic k1_pay_done;
  logic k1_other_open;
  logic k1_other_valid;
  logic [2:0] k1_other_count;
  tag_t k1_other_tag;
  used_t k1_other_used;

  assign k1_pay_done = (pay_done[k1_half].valid && pay_done[k1_half].tag == k1_hk.tag) ||
      (p2_done && p2_run == k1_run && p2_half == k1_half && p2_used.tag == k1_hk.tag);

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
      key_rel_valid <= 1'b0;
    end else begin
      k1_valid <= pop_valid;
      k2_write <= k1_write;
      k2_done <= k1_done;
      key_rel_valid <= k1_done && k1_pay_done && !k1_hk.last;
    end
  end

  always_ff @(posedge clk) begin
    k1_run <= pop_run;
    k1_half <= pop_half;
    k2_run <= k1_run;
    k2_half <= k1_half;
    k2_used <= k1_used;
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
  end

  assign p1_pay_done = p1_write && p1_used.used == p1_hp.count;
  assign p1_other_open = p1_other_valid && p1_other_count != 3'd0 &&
      !(p1_other_kd.valid && p1_other_kd.tag == p1_other_tag);

  always_ff @(posedge clk) begin
    if (!rst_n || sweeping) begin
      p1_valid <= 1'b0;
      p2_write <= 1'b0;
      p2_done <= 1'b0;
      pay_rel_valid <= 1'b0;
    end else begin
      p1_valid <= rd_valid;
      p2_write <= p1_write;
      p2_done <= p1_pay_done;
      pay_rel_valid <= p1_pay_done && p1_key_done && !p1_hp.last;
    end
  end

  always_ff @(posedge clk) begin
    p1_run <= rd_run;
    p1_half <= rd_half;
    p2_run <= p1_run;
    p2_half <= p1_half;
    p2_used <= p1_used;
    pay_rel_run <= p1_run;
    pay_rel_half <= p1_half;
    pay_rel_urgent <= !p1_other_open;
  end

endmodule
