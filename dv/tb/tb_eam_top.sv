// Top-level testbench of Etsch-AM: drivers, reference model and scoreboard around eam_top.
module tb_eam_top;
  import eam_tb_pkg::*;
  import eam_tb_env_pkg::*;
  import eam_tb_tests_pkg::*;
  import eam_tb_sweep_pkg::*;
  import eam_tb_probe_pkg::*;
  import eam_tb_rate_pkg::*;
  import eam_tb_filter_pkg::*;
  import eam_tb_gate_pkg::*;
  import eam_tb_edge_pkg::*;
  import eam_tb_close_pkg::*;
  import eam_tb_reset_pkg::*;

  parameter int BANKS = 16;
  parameter int PATTERNS_PER_BANK = 1024;
  parameter int LANES = 4;
  parameter int COMB_CAP = 512;
  parameter string TEST = "top_one_track";  // +TEST=name overrides

  // ==========================================================================
  // CLOCK AND PORTS
  // ==========================================================================
  logic clk = 1'b0;
  always #1 clk = ~clk;

  eam_tb_if port_if (.clk(clk));

  initial begin
    port_if.rst_n = 1'b0;
    port_if.test_mode = 1'b0;
    port_if.stub_tvalid = '0;
    port_if.stub_tdata = '0;
    port_if.stub_tuser = '0;
    port_if.stub_tlast = '0;
    port_if.trk_tready = 1'b0;
    port_if.ld_tvalid = 1'b0;
    port_if.ld_tdata = '0;
    port_if.ld_tlast = 1'b0;
    port_if.axil_awvalid = 1'b0;
    port_if.axil_awaddr = '0;
    port_if.axil_awprot = '0;
    port_if.axil_wvalid = 1'b0;
    port_if.axil_wdata = '0;
    port_if.axil_wstrb = '0;
    port_if.axil_bready = 1'b0;
    port_if.axil_arvalid = 1'b0;
    port_if.axil_araddr = '0;
    port_if.axil_arprot = '0;
    port_if.axil_rready = 1'b0;
  end

  // ==========================================================================
  // DESIGN
  // ==========================================================================
  eam_top #(
      .BANKS(BANKS),
      .PATTERNS_PER_BANK(PATTERNS_PER_BANK),
      .LANES(LANES),
      .COMB_CAP(COMB_CAP)
  ) dut (
      .i_clk(clk),
      .i_rst_n(port_if.rst_n),
      .i_test_mode(port_if.test_mode),
      .i_stub_tvalid(port_if.stub_tvalid),
      .o_stub_tready(port_if.stub_tready),
      .i_stub_tdata(port_if.stub_tdata),
      .i_stub_tuser(port_if.stub_tuser),
      .i_stub_tlast(port_if.stub_tlast),
      .o_trk_tvalid(port_if.trk_tvalid),
      .i_trk_tready(port_if.trk_tready),
      .o_trk_tdata(port_if.trk_tdata),
      .o_trk_tuser(port_if.trk_tuser),
      .o_trk_tlast(port_if.trk_tlast),
      .i_ld_tvalid(port_if.ld_tvalid),
      .o_ld_tready(port_if.ld_tready),
      .i_ld_tdata(port_if.ld_tdata),
      .i_ld_tlast(port_if.ld_tlast),
      .i_axil_awvalid(port_if.axil_awvalid),
      .o_axil_awready(port_if.axil_awready),
      .i_axil_awaddr(port_if.axil_awaddr),
      .i_axil_awprot(port_if.axil_awprot),
      .i_axil_wvalid(port_if.axil_wvalid),
      .o_axil_wready(port_if.axil_wready),
      .i_axil_wdata(port_if.axil_wdata),
      .i_axil_wstrb(port_if.axil_wstrb),
      .o_axil_bvalid(port_if.axil_bvalid),
      .i_axil_bready(port_if.axil_bready),
      .o_axil_bresp(port_if.axil_bresp),
      .i_axil_arvalid(port_if.axil_arvalid),
      .o_axil_arready(port_if.axil_arready),
      .i_axil_araddr(port_if.axil_araddr),
      .i_axil_arprot(port_if.axil_arprot),
      .o_axil_rvalid(port_if.axil_rvalid),
      .i_axil_rready(port_if.axil_rready),
      .o_axil_rdata(port_if.axil_rdata),
      .o_axil_rresp(port_if.axil_rresp)
  );

`ifdef GATE_LEVEL
  // A netlist has no internal streams, so only the ports are checked
  eam_gates_reset_check u_reset_check (.port_if(port_if));
`else
  bind eam_top eam_tb_stream_monitor #(
      .LANES(LANES)
  ) u_stream_monitor (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_road(road),
      .i_road_valid(road_valid),
      .i_road_ready(road_ready),
      .i_comb(comb),
      .i_fitted(fitted)
  );

  bind eam_dup eam_tb_dup_monitor #(
      .LANES(LANES)
  ) u_dup_monitor (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_track(i_track),
      .i_comb_ready(o_comb_ready),
      .i_out(o_track),
      .i_out_ready(i_track_ready)
  );

  bind eam_clock_gate eam_tb_gate_monitor u_gate_monitor (
      .i_clk(i_clk),
      .i_enable(i_enable),
      .i_test(i_test),
      .i_rst_n(tb_eam_top.port_if.rst_n),
      .i_test_mode(tb_eam_top.port_if.test_mode)
  );

  bind eam_filter eam_tb_filter_monitor u_filter_monitor (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_comb (i_comb),
      .i_veto (o_veto)
  );

  bind eam_road_enc eam_tb_road_side_monitor #(
      .COMB_SIDE(0)
  ) u_road_side_monitor (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_road (o_road),
      .i_valid(o_road_valid),
      .i_ready(i_road_ready)
  );

  bind eam_comb eam_tb_road_side_monitor #(
      .COMB_SIDE(1)
  ) u_road_side_monitor (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_road (i_road),
      .i_valid(i_road_valid),
      .i_ready(o_road_ready)
  );

  // ==========================================================================
  // ROAD STREAM STALL
  // ==========================================================================
  // A stall of the road stream between the encoder and comb is forced on the ready between
  // them, because no port of the block can hold that stream at a chosen beat. The valid into
  // comb is forced low as well, or comb would take the held beat every cycle: a four-state
  // simulator keeps the port's driver apart from the forced net, and comb decides a take by its
  // own room rather than by the ready at its port. Where the force reaches both ends of the net,
  // the valid is forced at comb's port alone, so that the encoder's side still sees its beat.
  longint cycle = 0;

  always @(posedge clk) cycle++;

  // The probe runs once the first reset has ended, because comb checks that its ready stays low
  // in reset, and in Verilator the force reaches comb's port.
  initial begin
    logic seen_high;
    wait (port_if.rst_n === 1'b1);
    @(negedge clk);
    force dut.road_ready = 1'b1;
    @(negedge clk);
    seen_high = road_stall::comb_ready_now;
    force dut.road_ready = 1'b0;
    @(negedge clk);
    road_stall::force_reaches_comb = seen_high === 1'b1 && road_stall::comb_ready_now === 1'b0;
    release dut.road_ready;
  end

  function automatic bit stall_due();
    if (road_stall::mode == STALL_AT_LAST) return dut.road.last;
    return road_stall::sent.size() + $countones(dut.road.valid) > road_stall::from_road;
  endfunction

  always @(negedge clk) begin
    if (road_stall::armed && !road_stall::holding && port_if.rst_n && dut.road_valid === 1'b1
        && int'(dut.road.slot) == road_stall::slot && stall_due()) begin
      force dut.road_ready = 1'b0;
      if (road_stall::force_reaches_comb) force dut.u_comb.i_road_valid = 1'b0;
      else force dut.road_valid = 1'b0;
      road_stall::holding = 1;
      road_stall::started = cycle + 1;
      road_stall::roads_before = road_stall::sent.size();
    end else if (road_stall::holding && cycle >= road_stall::last_held) begin
      release dut.road_ready;
      if (road_stall::force_reaches_comb) release dut.u_comb.i_road_valid;
      else release dut.road_valid;
      road_stall::holding = 0;
      road_stall::armed   = 0;
      road_stall::ended   = cycle;
    end
  end
`endif

  // ==========================================================================
  // TEST
  // ==========================================================================
  initial begin
    tb_env               env;
    tb_late_gap_tests    tests;
    tb_five_param_tests  five_param_tests;
    tb_rate_tests        rate_tests;
    tb_filter_tests      filter_tests;
    tb_gate_tests        gate_tests;
    tb_close_tests       edge_tests;
    tb_reset_tests       reset_tests;
    tb_close_field_tests close_tests;
    string               name;
    if (!$value$plusargs("TEST=%s", name)) name = TEST;
    $display("test %s on BANKS=%0d PATTERNS_PER_BANK=%0d LANES=%0d COMB_CAP=%0d", name, BANKS,
             PATTERNS_PER_BANK, LANES, COMB_CAP);
    env = new(port_if, BANKS, PATTERNS_PER_BANK, LANES, COMB_CAP, name);
`ifdef GATE_LEVEL
    env.internal_streams = 0;
`endif
    fork
      env.run_clock();
    join_none
    if (name.substr(0, 8) == "top_five_") begin
      five_param_tests = new(env);
      five_param_tests.run(name);
    end else if (name.substr(0, 8) == "top_rate_") begin
      rate_tests = new(env);
      rate_tests.run(name);
    end else if (name.substr(0, 10) == "top_filter_") begin
      filter_tests = new(env);
      filter_tests.run(name);
    end else if (name.substr(0, 8) == "top_gate_") begin
      gate_tests = new(env);
      gate_tests.run(name);
    end else if (name == "top_edge_close_fields") begin
      close_tests = new(env);
      close_tests.run(name);
    end else if (name.substr(0, 8) == "top_edge_") begin
      edge_tests = new(env);
      edge_tests.run(name);
    end else if (name.substr(0, 9) == "top_reset_") begin
      reset_tests = new(env);
      reset_tests.run(name);
    end else begin
      tests = new(env);
      tests.run(name);
    end
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  stub_ready_outside_reset :
  assert property (@(posedge clk) port_if.rst_n |-> port_if.stub_tready == {LAYERS{1'b1}})
  else begin
    stream_sink::assertion_failures++;
    $error("stub TREADY low outside reset");
  end

  // The reset is read as sampled, so that a hold seen in a reset of one cycle is not checked
  // in the cycle after it
  track_beat_held :
  assert property (@(posedge clk) disable iff (!$sampled(
      port_if.rst_n
  )) port_if.trk_tvalid && !port_if.trk_tready |=> port_if.trk_tvalid && $stable(
      {port_if.trk_tdata, port_if.trk_tuser, port_if.trk_tlast}
  ))
  else begin
    stream_sink::assertion_failures++;
    $error("track beat changed before it was taken");
  end

  loader_ready_low_in_reset :
  assert property (@(posedge clk) !port_if.rst_n && $past(
      !port_if.rst_n
  ) |-> !port_if.ld_tready && !port_if.trk_tvalid)
  else begin
    stream_sink::assertion_failures++;
    $error("loader ready or track valid high during reset");
  end

`ifndef GATE_LEVEL
  // comb takes its reset from a register, which holds any value until the first clock edge, so
  // the register is held low until then, which keeps comb's assertions off. This block stands
  // last, so that the random seeds of the blocks above stay as they were.
  initial begin
    force dut.u_comb.rst_n_r = 1'b0;
    @(posedge clk);
    #1 release dut.u_comb.rst_n_r;
  end
`endif

endmodule
