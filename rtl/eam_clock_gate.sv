// Integrated clock gate: the enable is held by a latch that is open while the clock is low.
module eam_clock_gate (
    input  logic i_clk,
    input  logic i_enable,
    input  logic i_test,    // forces the clock on
    output logic o_clk
);

`ifdef SYNTHESIS
  ICGx1_ASAP7_75t_R u_cell (
      .CLK (i_clk),
      .ENA (i_enable),
      .SE  (i_test),
      .GCLK(o_clk)
  );
`else
  logic open_l;

  // The latch is the only one of the design, and it holds the enable while the clock is high
  always_latch begin
    if (!i_clk) begin
      open_l <= i_enable || i_test;
    end
  end

  assign o_clk = i_clk && open_l;
`endif

endmodule
