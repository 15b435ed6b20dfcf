// Burst tag run and ARID table

module ibs_read_tag_fields
  import ibs_pkg::*;
  import ibs_read_pkg::*;
#(
    parameter int unsigned LEVELS = 12,
    parameter int unsigned TAGS = 256,
    localparam int unsigned TAG_SEL_W = $clog2(TAGS),
    localparam int unsigned SWEEP_W = TAG_SEL_W - 1,
    localparam int unsigned BANK = TAGS / 2
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 flush,
    input  logic                 name_valid,
    input  logic [TAG_IDX_W-1:0] name_tag,
    input  logic [   LEVELS-1:0] name_run,
    input  logic                 ar_fire_chunk,
    input  logic [TAG_SEL_W-1:0] ar_tag,
    input  logic [ AXI_ID_W-1:0] ar_id,
    input  logic                 end_open,
    input  logic [TAG_IDX_W-1:0] end_tag,
    input  logic [TAG_IDX_W-1:0] prev_early,
    input  logic [  SWEEP_W-1:0] sweep_row,
    output logic [MAX_RUN_W-1:0] prev_run,
    output logic [          1:0] sweep_open,
    output logic [ AXI_ID_W-1:0] sweep_id     [2],
    output logic [MAX_RUN_W-1:0] sweep_run    [2]
);

  typedef logic [TAGS-1:0] tag_mask_t;

  tag_mask_t open;
  tag_mask_t open_next;
  logic [TAGS-1:0][MAX_RUN_W-1:0] run_q;
  logic [TAGS-1:0][AXI_ID_W-1:0] tag_id;
  logic [TAGS-1:0][MAX_RUN_W-1:0] run_next;
  logic [TAGS-1:0][AXI_ID_W-1:0] id_next;
  // The performance checkers read the run of every tag here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MAX_RUN_W-1:0] tag_run[TAGS];
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic tag_mask_t tag_bit(input logic [TAG_SEL_W-1:0] index);
    for (int i = 0; i < TAGS; i++) begin
      tag_bit[i] = index == TAG_SEL_W'(i);
    end
  endfunction

  // Skip stale ARIDs, whose tag may already belong to a newer burst
  always_comb begin
    open_next = open;
    if (ar_fire_chunk) begin
      open_next = open_next | tag_bit(ar_tag);
    end
    if (end_open) begin
      open_next = open_next & ~tag_bit(TAG_SEL_W'(end_tag));
    end
    if (flush) begin
      open_next = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= '0;
    end else begin
      open <= open_next;
    end
  end

  // Per-tag fields
  always_comb begin
    for (int i = 0; i < TAGS; i++) begin
      run_next[i] = run_q[i];
      if (name_valid && TAG_SEL_W'(name_tag) == TAG_SEL_W'(i)) begin
        run_next[i] = MAX_RUN_W'(name_run);
      end
      id_next[i] = tag_id[i];
      if (ar_fire_chunk && ar_tag == TAG_SEL_W'(i)) begin
        id_next[i] = ar_id;
      end
    end
  end

  for (genvar i = 0; i < TAGS; i++) begin : g_run
    assign tag_run[i] = run_q[i];
  end

  always_ff @(posedge clk) begin
    run_q  <= run_next;
    tag_id <= id_next;
  end

  // Read the run of the predecessor a cycle ahead
  ibs_read_split #(
      .WIDTH(MAX_RUN_W),
      .COUNT(TAGS)
  ) u_prev_run (
      .clk    (clk),
      .entries(run_next),
      .index  (TAG_SEL_W'(prev_early)),
      .value  (prev_run)
  );

  // Read both tags of the timeout sweep row a cycle ahead
  for (genvar bank = 0; bank < 2; bank++) begin : g_sweep
    logic [BANK-1:0] bank_open;
    logic [BANK-1:0][AXI_ID_W-1:0] bank_id;
    logic [BANK-1:0][MAX_RUN_W-1:0] bank_run;

    for (genvar row = 0; row < BANK; row++) begin : g_row
      assign bank_open[row] = open_next[2*row+bank];
      assign bank_id[row]   = id_next[2*row+bank];
      assign bank_run[row]  = run_next[2*row+bank];
    end

    ibs_read_split #(
        .WIDTH(1),
        .COUNT(BANK)
    ) u_open (
        .clk    (clk),
        .entries(bank_open),
        .index  (sweep_row),
        .value  (sweep_open[bank])
    );

    ibs_read_split #(
        .WIDTH(AXI_ID_W),
        .COUNT(BANK)
    ) u_id (
        .clk    (clk),
        .entries(bank_id),
        .index  (sweep_row),
        .value  (sweep_id[bank])
    );

    ibs_read_split #(
        .WIDTH(MAX_RUN_W),
        .COUNT(BANK)
    ) u_run (
        .clk    (clk),
        .entries(bank_run),
        .index  (sweep_row),
        .value  (sweep_run[bank])
    );
  end

endmodule
