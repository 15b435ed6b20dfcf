// Line FIFO with SECDED on every stored word

module ibs_out_ecc_fifo #(
    parameter  int unsigned WIDTH   = 576,
    parameter  int unsigned DEPTH   = 32,
    parameter  int unsigned GROUP_W = 128,
    localparam int unsigned GROUPS  = (WIDTH + GROUP_W - 1) / GROUP_W
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic              push,
    input  logic [ WIDTH-1:0] wdata,
    output logic              full,
    input  logic              pop,
    output logic [ WIDTH-1:0] rdata,
    output logic              valid,
    output logic              empty,
    output logic              corrected,
    output logic              uncorrectable,
    output logic [GROUPS-1:0] bad_groups
);

  // Group g covers data bits from g * GROUP_W, and the check bits of every group sit above
  // all the data, so a stored word keeps the data layout of the line
  function automatic int unsigned group_w(int unsigned g);
    return g == GROUPS - 1 ? WIDTH - g * GROUP_W : GROUP_W;
  endfunction

  function automatic int unsigned check_lsb(int unsigned g);
    int unsigned lsb = WIDTH;
    for (int unsigned i = 0; i < g; i++) begin
      lsb += ibs_secded_pkg::chk_bits(group_w(i));
    end
    return lsb;
  endfunction

  localparam int unsigned STORED_W = check_lsb(GROUPS);

  logic [STORED_W-WIDTH-1:0] checks;
  logic [STORED_W-1:0] stored_out;
  logic [GROUPS-1:0] group_corrected;

  logic head_empty;

  ibs_ram_fifo #(
      .WIDTH(STORED_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n && !clear),
      .push   (push),
      .wdata  ({checks, wdata}),
      .pop    (pop),
      .rdata  (stored_out),
      .full   (full),
      .empty  (head_empty),
      .drained(empty)
  );

  assign valid = !head_empty;

  // Encode on the way in and correct the head on the way out
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam int unsigned DATA_W = group_w(g);
    localparam int unsigned CHK_W = ibs_secded_pkg::chk_bits(DATA_W);
    localparam int unsigned CHK_LSB = check_lsb(g);

    // The encoder returns the data bits as well, and only the check bits are kept
    /* verilator lint_off UNUSEDSIGNAL */
    logic [DATA_W+CHK_W-1:0] write_cw;
    /* verilator lint_on UNUSEDSIGNAL */

    ibs_secded_enc #(
        .DATA_W(DATA_W)
    ) u_enc (
        .data(wdata[g*GROUP_W+:DATA_W]),
        .cw  (write_cw)
    );

    assign checks[CHK_LSB-WIDTH+:CHK_W] = write_cw[DATA_W+:CHK_W];

    ibs_secded_dec #(
        .DATA_W(DATA_W)
    ) u_dec (
        .cw           ({stored_out[CHK_LSB+:CHK_W], stored_out[g*GROUP_W+:DATA_W]}),
        .data         (rdata[g*GROUP_W+:DATA_W]),
        .corrected    (group_corrected[g]),
        .uncorrectable(bad_groups[g])
    );
  end

  assign corrected = valid && group_corrected != '0;
  assign uncorrectable = valid && bad_groups != '0;

endmodule
