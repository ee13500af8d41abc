// Bound monitor of one clock gate of a bank.
module eam_tb_gate_monitor (
    input logic i_clk,
    input logic i_enable,
    input logic i_test,
    input logic i_rst_n,     // block reset, from the testbench
    input logic i_test_mode  // block test mode, from the testbench
);
  import eam_tb_gate_pkg::*;

  int index;

  initial index = gate_log::add($sformatf("%m"));

  // The gate's latch passes the clock when the enable or the test input was high through the
  // low phase, so both are read as they stood just before the edge
  always @(posedge i_clk) begin
    gate_log::sample (index, i_enable === 1'b1 || i_test === 1'b1, i_rst_n === 1'b1,
                      i_test_mode === 1'b1);
  end

endmodule
