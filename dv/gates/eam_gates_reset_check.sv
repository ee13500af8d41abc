// Fails a gate-level run if a control output is unknown in the last reset cycle or after it.
module eam_gates_reset_check (
    eam_tb_if port_if
);
  import eam_tb_pkg::*;

  bit in_reset_seen;
  bit released;
  int checked_cycles;
  int unknown_cycles;
  string last_reset_names;

  function automatic string unknown_outputs();
    string names = "";
    if ($isunknown(port_if.stub_tready)) names = {names, " stub_tready"};
    if ($isunknown(port_if.trk_tvalid)) names = {names, " trk_tvalid"};
    if ($isunknown(port_if.ld_tready)) names = {names, " ld_tready"};
    if ($isunknown(port_if.axil_awready)) names = {names, " axil_awready"};
    if ($isunknown(port_if.axil_wready)) names = {names, " axil_wready"};
    if ($isunknown(port_if.axil_bvalid)) names = {names, " axil_bvalid"};
    if ($isunknown(port_if.axil_bresp)) names = {names, " axil_bresp"};
    if ($isunknown(port_if.axil_arready)) names = {names, " axil_arready"};
    if ($isunknown(port_if.axil_rvalid)) names = {names, " axil_rvalid"};
    if ($isunknown(port_if.axil_rresp)) names = {names, " axil_rresp"};
    return names;
  endfunction

  initial begin
    in_reset_seen = 1'b0;
    released = 1'b0;
    checked_cycles = 0;
    unknown_cycles = 0;
  end

  function automatic void report(string names, string when);
    checked_cycles++;
    if (names != "") begin
      unknown_cycles++;
      stream_sink::assertion_failures++;
      if (unknown_cycles <= 10) begin
        $error("unknown control outputs %s at %0t:%s", when, $time, names);
      end
    end
  endfunction

  // The last reset cycle is judged when reset ends, and every cycle after it at once
  always @(posedge port_if.clk) begin
    if (port_if.rst_n === 1'b0) begin
      in_reset_seen = 1'b1;
      last_reset_names = unknown_outputs();
    end else if (in_reset_seen) begin
      if (!released) begin
        released = 1'b1;
        report(last_reset_names, "in the last reset cycle");
      end
      report(unknown_outputs(), "after reset");
    end
  end

  final begin
    if (checked_cycles == 0) begin
      $error("reset check never ran");
    end else if (unknown_cycles == 0) begin
      $display("reset check: control outputs known in %0d cycles from reset on", checked_cycles);
    end else begin
      $display("reset check: control outputs unknown in %0d of %0d cycles", unknown_cycles,
               checked_cycles);
    end
  end

endmodule
