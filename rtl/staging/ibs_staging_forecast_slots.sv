// Forecast tree slot banks

module ibs_staging_forecast_slots #(
    parameter  int unsigned LEVELS = 12,
    parameter  int unsigned KEY_W  = 132,
    parameter  int unsigned BANKS  = 2,
    localparam int unsigned NODE_W = KEY_W + LEVELS + 2,
    localparam int unsigned COL_W  = LEVELS < 6 ? LEVELS : 6,
    localparam int unsigned COLS   = 2 ** COL_W
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          kill,
    input  logic                          raise_take,
    input  logic [LEVELS-1:0]             raise_run,
    input  logic [ KEY_W-1:0]             raise_key,
    input  logic                          entry_valid,
    input  logic [LEVELS-1:0]             entry_run,
    input  logic                          e_valid,
    input  logic [LEVELS-1:0]             e_run,
    input  logic [  COLS-1:0]             e_row,
    input  logic                          last_pick_clear,
    input  logic [LEVELS-1:0]             last_pick_run,
    input  logic                          last_move_clear,
    input  logic [LEVELS-1:0]             last_move_run,
    output logic [ BANKS-1:0][NODE_W-1:0] slot_node,
    output logic                          slot_err,
    output logic [LEVELS-1:0]             slot_err_run
);

  localparam int unsigned SLOT_W = KEY_W + 1;
  localparam int unsigned DEPTH = 2 ** LEVELS / BANKS;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  // With two banks, bit 4 of the run selects the bank, so the pair of a slot is run xor 16
  localparam int unsigned BANK_BIT = 4;

  typedef logic [LEVELS-1:0] run_t;

  function automatic logic bank_of(run_t run);
    return BANKS > 1 ? 1'(32'(run) >> BANK_BIT) : 1'b0;
  endfunction

  function automatic logic [ADDR_W-1:0] slot_addr(run_t run);
    if (BANKS > 1) begin
      return ADDR_W'({32'(run) >> (BANK_BIT + 1), 4'(run)});
    end
    return ADDR_W'(run);
  endfunction

  function automatic run_t bank_run(run_t run, int unsigned bank);
    if (BANKS > 1) begin
      return (run & ~run_t'(1 << BANK_BIT)) | run_t'(bank << BANK_BIT);
    end
    return run;
  endfunction

  logic [SLOT_W-1:0] raise_word;
  logic [BANKS-1:0] slot_bad;
  run_t slot_run[BANKS];

  assign raise_word = {^raise_key, raise_key};

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic bank_we;
    logic bank_re;
    logic [ADDR_W-1:0] bank_waddr;
    logic [SLOT_W-1:0] bank_wdata;
    logic [ADDR_W-1:0] bank_raddr;
    logic [SLOT_W-1:0] slot_rdata;
    logic slot_valid;

    // Every bank registers its own ports, so that no flop drives the pins of both banks. The
    // keep attribute stops synthesis from merging the copies.
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n || kill) begin
        bank_we <= 1'b0;
        bank_re <= 1'b0;
      end else begin
        bank_we <= raise_take && bank_of(raise_run) == 1'(b);
        bank_re <= entry_valid;
      end
    end

    (* keep *)
    always_ff @(posedge clk) begin
      bank_waddr <= slot_addr(raise_run);
      bank_wdata <= raise_word;
      bank_raddr <= slot_addr(entry_run);
    end

    ibs_ram_1r1w #(
        .WIDTH(SLOT_W),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk  (clk),
        .we   (bank_we),
        .waddr(bank_waddr),
        .wdata(bank_wdata),
        .re   (bank_re),
        .raddr(bank_raddr),
        .rdata(slot_rdata)
    );

    // Forward the clears of the previous cycle. A raise that sets its waiting bit in the read
    // cycle is not forwarded, because its key is not in the read word yet. Its own replay reads
    // next and covers it.
    assign slot_run[b] = bank_run(e_run, b);
    assign slot_valid = e_row[slot_run[b][COL_W-1:0]] &&
        !(last_pick_clear && last_pick_run == slot_run[b]) &&
        !(last_move_clear && last_move_run == slot_run[b]);
    assign slot_node[b] = {
      ^{slot_valid, slot_rdata[KEY_W-1:0], slot_run[b]},
      slot_valid,
      slot_rdata[KEY_W-1:0],
      slot_run[b]
    };
    assign slot_bad[b] = e_valid && slot_valid && ^slot_rdata;
  end

  // Check the parity of the slot words of waiting runs
  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      slot_err <= 1'b0;
    end else begin
      slot_err <= |slot_bad;
    end
  end

  always_ff @(posedge clk) begin
    slot_err_run <= slot_bad[0] ? slot_run[0] : slot_run[BANKS-1];
  end

endmodule
