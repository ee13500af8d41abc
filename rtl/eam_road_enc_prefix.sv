// Inclusive running sum over a short vector, built as a log-depth adder network.
module eam_road_enc_prefix #(
    parameter int COUNT = 8,
    parameter int WIDTH = 8
) (
    input  logic [COUNT-1:0][WIDTH-1:0] i_values,
    output logic [COUNT-1:0][WIDTH-1:0] o_sums
);

  localparam int LEVELS = $clog2(COUNT);

  // Each level updates from the top down, so every add reads the previous level
  always_comb begin : prefix
    logic [COUNT-1:0][WIDTH-1:0] sums;
    sums = i_values;
    for (int level = 0; level < LEVELS; level++) begin
      for (int index = COUNT - 1; index >= (1 << level); index--) begin
        sums[index] = sums[index] + sums[index-(1<<level)];
      end
    end
    o_sums = sums;
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  always_comb begin : serial_check
    logic [WIDTH-1:0] total;
    total = '0;
    for (int index = 0; index < COUNT; index++) begin
      total += i_values[index];
    end
    if (!$isunknown(i_values)) begin
      a_total : assert final (o_sums[COUNT-1] == total);
    end
  end
`endif

endmodule
