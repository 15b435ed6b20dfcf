// Port timing stand-in

module ibs_port_standin (
    input  clk,
    input  din,
    input  pass_in,
    output dout,
    output pass_out
);
  wire [6:0] tree;
  wire q_n;

  // Clock tree of six buffers
  assign tree[0] = clk;
  BUFx4_ASAP7_75t_R clock_buffer_0 (.A(tree[0]), .Y(tree[1]));
  BUFx4_ASAP7_75t_R clock_buffer_1 (.A(tree[1]), .Y(tree[2]));
  BUFx4_ASAP7_75t_R clock_buffer_2 (.A(tree[2]), .Y(tree[3]));
  BUFx4_ASAP7_75t_R clock_buffer_3 (.A(tree[3]), .Y(tree[4]));
  BUFx4_ASAP7_75t_R clock_buffer_4 (.A(tree[4]), .Y(tree[5]));
  BUFx4_ASAP7_75t_R clock_buffer_5 (.A(tree[5]), .Y(tree[6]));

  // Input to flop, flop to output, input to output
  DFFHQNx1_ASAP7_75t_R capture (.CLK(tree[6]), .D(din), .QN(q_n));
  INVx1_ASAP7_75t_R launch (.A(q_n), .Y(dout));
  BUFx2_ASAP7_75t_R feedthrough (.A(pass_in), .Y(pass_out));
endmodule
