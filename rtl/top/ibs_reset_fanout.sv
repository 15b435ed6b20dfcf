// Reset distribution

module ibs_reset_fanout #(
    parameter int unsigned COPIES = 10
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic [COPIES-1:0] unit_rst_n
);

  logic port_rst_n;

  // Register the port reset
  always_ff @(posedge clk) begin
    port_rst_n <= rst_n;
  end

  // Copy it once per unit. Keep stops synthesis from merging the copies, so
  // every unit takes its reset from a register of its own.
  (* keep *) logic [COPIES-1:0] copies;

  always_ff @(posedge clk) begin
    copies <= {COPIES{port_rst_n}};
  end

  assign unit_rst_n = copies;

endmodule
