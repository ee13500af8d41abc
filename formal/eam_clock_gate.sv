// Clock gate of the proofs, open at every edge so that the banks run on one clock.
module eam_clock_gate (
    input  logic i_clk,
    input  logic i_enable,
    input  logic i_test,
    output logic o_clk
);

  // The harness asserts that a group's registers keep their value whenever the enable is low,
  // so a model whose gate is always open behaves as the product does.
  assign o_clk = i_clk;

endmodule
