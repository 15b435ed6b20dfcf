// Forecast tree replay level

module ibs_staging_forecast_level #(
    parameter  int unsigned LEVELS       = 12,
    parameter  int unsigned KEY_W        = 132,
    parameter  int unsigned GROUP_LEVELS = 8,
    parameter  int unsigned LEVEL        = 1,
    parameter  bit          CHECK_IN     = 1'b1,
    localparam int unsigned PAIR_W       = KEY_W + LEVELS,
    localparam int unsigned NODE_W       = PAIR_W + 2,
    localparam bit          HAS_RAM      = LEVEL < GROUP_LEVELS,
    localparam int unsigned DEPTH        = 16 * 2 ** (GROUP_LEVELS - LEVEL),
    localparam int unsigned ADDR_W       = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              kill,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              sweep,
    input  logic [ADDR_W-1:0] sweep_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              in_valid,
    input  logic [LEVELS-1:0] in_run,
    input  logic              in_release,
    input  logic [NODE_W-1:0] in_own,
    input  logic [NODE_W-1:0] in_sibling,
    output logic              out_valid,
    output logic [LEVELS-1:0] out_run,
    output logic              out_release,
    output logic [NODE_W-1:0] out_own,
    output logic [NODE_W-1:0] out_sibling,
    output logic              err_valid,
    output logic [LEVELS-1:0] err_run
);

  localparam int unsigned HI_W = (PAIR_W + 1) / 2;
  localparam int unsigned LO_W = PAIR_W - HI_W;
  localparam int unsigned VALID_BIT = PAIR_W;

  logic              a_valid;
  logic [LEVELS-1:0] a_run;
  logic              a_release;
  logic [NODE_W-1:0] a_own;
  logic [NODE_W-1:0] a_sibling;
  logic              a_hi_lt;
  logic              a_hi_eq;
  logic              own_lt;
  logic              own_wins;
  logic [NODE_W-1:0] winner;

  // Compare the upper halves of the pairs
  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      a_valid <= 1'b0;
    end else begin
      a_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    a_run     <= in_run;
    a_release <= in_release;
    a_own     <= in_own;
    a_sibling <= in_sibling;
    a_hi_lt   <= in_own[PAIR_W-1-:HI_W] < in_sibling[PAIR_W-1-:HI_W];
    a_hi_eq   <= in_own[PAIR_W-1-:HI_W] == in_sibling[PAIR_W-1-:HI_W];
  end

  // Check the word read from the level below
  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      err_valid <= 1'b0;
    end else begin
      err_valid <= CHECK_IN && in_valid && ^in_sibling;
    end
  end

  always_ff @(posedge clk) begin
    err_run <= in_sibling[LEVELS-1:0];
  end

  // Compare the lower halves and take the winner
  assign own_lt   = a_hi_lt || (a_hi_eq && a_own[LO_W-1:0] < a_sibling[LO_W-1:0]);
  assign own_wins = !a_sibling[VALID_BIT] || (a_own[VALID_BIT] && own_lt);
  assign winner   = own_wins ? a_own : a_sibling;

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= a_valid;
    end
  end

  always_ff @(posedge clk) begin
    out_run     <= a_run;
    out_release <= a_release;
    out_own     <= winner;
  end

  // Write the node RAM from the replay or the sweep
  if (HAS_RAM) begin : g_ram
    logic              we;
    logic              re;
    logic              sweeping;
    logic [ADDR_W-1:0] waddr;
    logic [ADDR_W-1:0] raddr;
    logic [LEVELS-1:0] node;

    assign node = in_run >> (4 + LEVEL);

    // The RAM ports get registers of their own beside the compare stage, because every address
    // bit drives the pins of many macros. The keep attribute stops synthesis from merging them
    // with the stage registers. A sweep write lands one cycle after the sweep names it.
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n || kill) begin
        we <= 1'b0;
        re <= 1'b0;
      end else begin
        we <= sweep || in_valid;
        re <= in_valid;
      end
    end

    (* keep *)
    always_ff @(posedge clk) begin
      sweeping <= sweep;
      waddr    <= sweep ? sweep_addr : ADDR_W'({node, 4'(in_run)});
      raddr    <= ADDR_W'({node ^ LEVELS'(1), 4'(in_run)});
    end

    ibs_ram_1r1w #(
        .WIDTH(NODE_W),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk  (clk),
        .we   (we),
        .waddr(waddr),
        .wdata(sweeping ? '0 : winner),
        .re   (re),
        .raddr(raddr),
        .rdata(out_sibling)
    );
  end else begin : g_root
    assign out_sibling = '0;
  end

endmodule
