// Staging key half state

module ibs_staging_half #(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned TAG_W  = 8
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              flush,
    output logic              sweeping,
    input  logic              chunk_valid,
    input  logic [LEVELS-1:0] chunk_run,
    input  logic              chunk_half,
    input  logic [       2:0] chunk_count,
    input  logic              chunk_last,
    input  logic [       1:0] esz,
    input  logic              pop_valid,
    input  logic [LEVELS-1:0] pop_run,
    input  logic              pop_half,
    input  logic              pop_odd,
    output logic              credit_valid,
    output logic              first_valid,
    output logic [LEVELS-1:0] first_run,
    output logic              first_half,
    output logic [       2:0] first_count,
    output logic              first_last,
    output logic              free_valid,
    output logic [LEVELS-1:0] free_run,
    output logic              free_half,
    output logic              free_last,
    output logic [       2:0] free_left,
    output logic [       2:0] free_credited
);

  typedef logic [LEVELS-1:0] run_t;
  typedef logic [TAG_W-1:0] tag_t;

  // Chunks seen per run, and whether the run has had one this job
  typedef struct packed {
    logic started;
    tag_t tag;
  } next_t;

  // Chunk held by a half
  typedef struct packed {
    logic valid;
    logic last;
    logic [2:0] count;
    tag_t tag;
  } key_half_t;

  // Keys popped from the chunk named by tag, and the lines of it credited early
  typedef struct packed {
    logic valid;
    tag_t tag;
    logic [2:0] used;
    logic [2:0] credited;
  } used_t;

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
  logic kq_valid;
  run_t kq_run;
  logic kq_half;
  logic kq_odd;

  always_ff @(posedge clk) begin
    if (!rst_n || sweeping) begin
      cq_valid <= 1'b0;
      kq_valid <= 1'b0;
    end else begin
      cq_valid <= chunk_valid;
      kq_valid <= pop_valid;
    end
  end

  always_ff @(posedge clk) begin
    cq_run   <= chunk_run;
    cq_half  <= chunk_half;
    cq_count <= chunk_count;
    cq_last  <= chunk_last;
    kq_run   <= pop_run;
    kq_half  <= pop_half;
    kq_odd   <= pop_odd;
  end

  // Count chunks per run for the tags
  logic c1_valid;
  run_t c1_run;
  logic c1_half;
  logic [2:0] c1_count;
  logic c1_last;
  logic c2_valid;
  run_t c2_run;
  next_t c2_next;
  logic c3_valid;
  run_t c3_run;
  next_t c3_next;
  next_t next_rdata;
  next_t c1_next;

  ibs_staging_table #(
      .WIDTH ($bits(next_t)),
      .LEVELS(LEVELS)
  ) u_next (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .sweep_addr(sweep_addr),
      .we        (c1_valid),
      .waddr     (c1_run),
      .wdata     ({1'b1, c1_next.tag + 1'b1}),
      .re        (chunk_valid),
      .raddr     (chunk_run),
      .rdata     (next_rdata)
  );

  // A table write lands two cycles after its stage-1 cycle, so the two counts written last are
  // forwarded, the newer first
  always_comb begin
    c1_next = next_rdata;
    if (c3_valid && c3_run == c1_run) begin
      c1_next = c3_next;
    end
    if (c2_valid && c2_run == c1_run) begin
      c1_next = c2_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || sweeping) begin
      c1_valid <= 1'b0;
      c2_valid <= 1'b0;
      c3_valid <= 1'b0;
      first_valid <= 1'b0;
    end else begin
      c1_valid <= cq_valid;
      c2_valid <= c1_valid;
      c3_valid <= c2_valid;
      first_valid <= c1_valid && !c1_next.started;
    end
  end

  always_ff @(posedge clk) begin
    c1_run <= cq_run;
    c1_half <= cq_half;
    c1_count <= cq_count;
    c1_last <= cq_last;
    c2_run <= c1_run;
    c2_next <= {1'b1, c1_next.tag + 1'b1};
    c3_run <= c2_run;
    c3_next <= c2_next;
    first_run <= c1_run;
    first_half <= c1_half;
    first_count <= c1_count;
    first_last <= c1_last;
  end

  // Keep the tables in one bank per half
  key_half_t [1:0] key_half;
  used_t [1:0] key_used;

  logic k1_valid;
  run_t k1_run;
  logic k1_half;
  logic k1_odd;
  logic k1_write;
  used_t k1_used;
  logic k1_done;

  for (genvar h = 0; h < 2; h++) begin : g_half
    ibs_staging_table #(
        .WIDTH ($bits(key_half_t)),
        .LEVELS(LEVELS)
    ) u_key_half (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (flush),
        .sweep_addr(sweep_addr),
        .we        (c1_valid && c1_half == 1'(h)),
        .waddr     (c1_run),
        .wdata     ({1'b1, c1_last, c1_count, c1_next.tag}),
        .re        (pop_valid),
        .raddr     (pop_run),
        .rdata     (key_half[h])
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
  end

  // Count key pops
  logic k2_write;
  run_t k2_run;
  logic k2_half;
  used_t k2_used;
  logic k3_write;
  run_t k3_run;
  logic k3_half;
  used_t k3_used;
  used_t k1_prev;
  key_half_t k1_hk;
  key_half_t k1_other;
  used_t k1_other_used;
  logic [2:0] k1_other_left;

  assign k1_hk = key_half[k1_half];
  assign k1_write = k1_valid && k1_hk.valid;

  logic k1_same;
  logic k1_line_done;
  logic k1_credit;

  always_comb begin
    k1_prev = key_used[k1_half];
    if (k3_write && k3_run == k1_run && k3_half == k1_half) begin
      k1_prev = k3_used;
    end
    if (k2_write && k2_run == k1_run && k2_half == k1_half) begin
      k1_prev = k2_used;
    end
    k1_same = k1_prev.valid && k1_prev.tag == k1_hk.tag;
    k1_used.valid = 1'b1;
    k1_used.tag = k1_hk.tag;
    k1_used.used = (k1_same ? k1_prev.used : 3'd0) + 3'd1;
    k1_used.credited = (k1_same ? k1_prev.credited : 3'd0) + 3'(k1_credit);
  end

  assign k1_done = k1_write && k1_used.used == k1_hk.count;

  // A pop that empties a line of a run whose next chunk has arrived gives the line back to the
  // admission count at once. The run is charged for two chunks until the half is freed, which
  // holds lines that the pops have already released. The final pop leaves the line to the free.
  always_comb begin
    case (esz)
      ibs_pkg::ESZ_64:  k1_line_done = 1'b1;
      ibs_pkg::ESZ_32:  k1_line_done = k1_odd;
      default: k1_line_done = 1'b0;
    endcase
  end

  assign k1_credit = k1_write && !k1_done && k1_line_done && k1_other_left != 3'd0;

  // Keys still staged in the other half, which orders the run's next request
  assign k1_other = key_half[!k1_half];
  assign k1_other_used = key_used[!k1_half];

  // The other half's last flag and credits play no part in the order
  logic unused_other;
  assign unused_other = k1_other.last ^ (^k1_other_used.credited);

  always_comb begin
    k1_other_left = '0;
    if (k1_other.valid) begin
      k1_other_left = k1_other.count;
      if (k1_other_used.valid && k1_other_used.tag == k1_other.tag) begin
        k1_other_left = k1_other.count - k1_other_used.used;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || sweeping) begin
      k1_valid <= 1'b0;
      k2_write <= 1'b0;
      k3_write <= 1'b0;
      free_valid <= 1'b0;
      credit_valid <= 1'b0;
    end else begin
      k1_valid <= kq_valid;
      k2_write <= k1_write;
      k3_write <= k2_write;
      free_valid <= k1_done;
      credit_valid <= k1_credit;
    end
  end

  always_ff @(posedge clk) begin
    k1_run <= kq_run;
    k1_half <= kq_half;
    k1_odd <= kq_odd;
    k2_run <= k1_run;
    k2_half <= k1_half;
    k2_used <= k1_used;
    k3_run <= k2_run;
    k3_half <= k2_half;
    k3_used <= k2_used;
    free_run <= k1_run;
    free_half <= k1_half;
    free_last <= k1_hk.last;
    free_left <= k1_other_left;
    free_credited <= k1_used.credited;
  end

endmodule
