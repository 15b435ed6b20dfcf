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

  // Copy it once per unit. The keep attribute stops Yosys from merging the
  // equal copies, so every unit takes its reset from a register of its own.
  for (genvar i = 0; i < COPIES; i++) begin : g_copy
    (* keep *)
    always_ff @(posedge clk) begin
      unit_rst_n[i] <= port_rst_n;
    end
  end

endmodule
