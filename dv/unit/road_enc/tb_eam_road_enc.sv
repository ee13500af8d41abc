// Road encoder unit test at the proof size, the small build and the large build.
module tb_eam_road_enc;

  localparam int WATCHDOG_CYCLES = 200000;

  logic clk = 1'b0;
  logic [2:0] done;
  int errors[3];
  int checks[3];

  always #5 clk = ~clk;

  tb_eam_road_enc_env #(
      .BANKS(2),
      .PATTERNS_PER_BANK(64),
      .NAME("2x64")
  ) u_proof_size (
      .i_clk   (clk),
      .o_done  (done[0]),
      .o_errors(errors[0]),
      .o_checks(checks[0])
  );

  tb_eam_road_enc_env #(
      .BANKS(2),
      .PATTERNS_PER_BANK(1024),
      .NAME("2x1024")
  ) u_small_build (
      .i_clk   (clk),
      .o_done  (done[1]),
      .o_errors(errors[1]),
      .o_checks(checks[1])
  );

  tb_eam_road_enc_env #(
      .BANKS(16),
      .PATTERNS_PER_BANK(1024),
      .NAME("16x1024")
  ) u_large_build (
      .i_clk   (clk),
      .o_done  (done[2]),
      .o_errors(errors[2]),
      .o_checks(checks[2])
  );

  initial begin
    automatic int cycles = 0;
    while (done !== 3'b111 && cycles < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    if (done !== 3'b111) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      $display("TEST FAILED");
    end else if (errors.sum() != 0 || checks.sum() == 0) begin
      $error("%0d errors in %0d checks", errors.sum(), checks.sum());
      $display("TEST FAILED");
    end else begin
      $display("%0d checks in %0d cycles", checks.sum(), cycles);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
