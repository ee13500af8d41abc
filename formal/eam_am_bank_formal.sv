// Formal harness of the bank's clock gates: a gated register changes only when its gate is open.
module eam_am_bank_formal
  import eam_pkg::*;
#(
    parameter int PATTERNS = 16
) (
    input logic                                                      i_clk,
    input logic                                                      i_rst_n,
    input logic                                                      i_test_mode,
    input bcast_t       [          LAYERS-1:0]                       i_bcast,
    input match_end_t                                                i_match_end,
    input table_write_t                                              i_table_write,
    input logic                                                      i_release,
    input logic         [ ROADS_PER_CYCLE-1:0][$clog2(PATTERNS)-1:0] i_mask_addr,
    input logic                                                      i_count_sweep,
    input logic                                                      i_count_read,
    input logic         [$clog2(PATTERNS)-1:0]                       i_count_addr
);

  localparam int GROUPS = PATTERNS > 64 ? PATTERNS / 64 : 1;

  // ==========================================================================
  // RESET
  // ==========================================================================
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // ==========================================================================
  // BANK
  // ==========================================================================
  logic [PATTERNS-1:0] flags;
  logic flag_full;
  logic [SLOT_W-1:0] flag_slot;
  logic [ROADS_PER_CYCLE-1:0][LAYERS-1:0] mask;
  logic sweep_busy;
  logic copy_hold;
  logic count_valid;
  logic [USAGE_COUNT_W-1:0] count_data;
  logic not_scanned;

  eam_am_bank #(
      .BANK_INDEX(0),
      .PATTERNS  (PATTERNS)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_mode  (i_test_mode),
      .i_bcast      (i_bcast),
      .i_match_end  (i_match_end),
      .i_table_write(i_table_write),
      .o_flags      (flags),
      .o_flag_full  (flag_full),
      .o_flag_slot  (flag_slot),
      .i_release    (i_release),
      .i_mask_addr  (i_mask_addr),
      .o_mask       (mask),
      .i_count_sweep(i_count_sweep),
      .o_sweep_busy (sweep_busy),
      .o_copy_hold  (copy_hold),
      .i_count_read (i_count_read),
      .i_count_addr (i_count_addr),
      .o_count_valid(count_valid),
      .o_count_data (count_data),
      .o_not_scanned(not_scanned)
  );

  // ==========================================================================
  // GATED GROUPS
  // ==========================================================================
  // Each enable is taken at its gate's input, without test mode, so that an invariant covers
  // every cycle in which the bank's logic closes the gate.
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    p_pattern_gated :
    assert property (@(posedge i_clk) u_dut.g_group[g].u_gate_pattern.i_enable
        || u_dut.g_group[g].pattern_nxt == u_dut.g_group[g].pattern_r
        && u_dut.g_group[g].loaded_nxt == u_dut.g_group[g].loaded_r);

    p_copy_gated :
    assert property (@(posedge i_clk) u_dut.g_group[g].u_gate_copy.i_enable
        || u_dut.g_group[g].copy_ss_nxt == u_dut.g_group[g].copy_ss_r);

    p_latch_gated :
    assert property (@(posedge i_clk) u_dut.g_group[g].u_gate_latch.i_enable
        || u_dut.g_group[g].latch_nxt == u_dut.g_group[g].latch_r);

    p_flag_gated :
    assert property (@(posedge i_clk) u_dut.g_group[g].u_gate_flag.i_enable
        || u_dut.g_group[g].flag_nxt == u_dut.g_group[g].flag_r
        && u_dut.g_group[g].mask_nxt == u_dut.g_group[g].mask_r);
  end

  p_scan_gated :
  assert property (@(posedge i_clk) u_dut.u_count.u_gate_scan.i_enable
      || u_dut.u_count.scan_flags_nxt == u_dut.u_count.scan_flags_r);

  // ==========================================================================
  // BUS COPIES
  // ==========================================================================
  // A copy whose valid bit is set holds what the input stage held in the cycle before
  logic [LAYERS-1:0] source_valid_r;
  logic [LAYERS-1:0][SS_W-1:0] source_ss_r;
  logic [LAYERS-1:0] copy_valid_before_r;  // for the cover below

  always_ff @(posedge i_clk) begin
    source_valid_r <= u_dut.bcast_valid_r;
    source_ss_r <= u_dut.bcast_ss_r;
    copy_valid_before_r <= u_dut.copy_valid_r[0];
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_copy
    for (genvar layer = 0; layer < LAYERS; layer++) begin : g_layer
      p_copy_from_source :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !u_dut.copy_valid_r[g][layer]
          || source_valid_r[layer] && u_dut.g_group[g].copy_ss_r[layer] == source_ss_r[layer]);
    end
  end

  // ==========================================================================
  // COVER
  // ==========================================================================
  // Every gate opens for a change and stays closed for a cycle with its group loaded
  c_pattern_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      u_dut.g_group[GROUPS-1].pattern_nxt != u_dut.g_group[GROUPS-1].pattern_r);

  c_latch_set :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      u_dut.g_group[0].latch_nxt != u_dut.g_group[0].latch_r && !u_dut.end_valid_r);

  c_road :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) flags != '0);

  c_scan_take :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      u_dut.u_count.scan_flags_nxt != u_dut.u_count.scan_flags_r);

  c_copy_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      copy_valid_before_r != '0 && !u_dut.g_group[0].u_gate_copy.i_enable);

  c_all_closed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      u_dut.g_group[0].loaded_r != '0 && flags != '0
      && !u_dut.g_group[0].u_gate_pattern.i_enable && !u_dut.g_group[0].u_gate_copy.i_enable
      && !u_dut.g_group[0].u_gate_latch.i_enable && !u_dut.g_group[0].u_gate_flag.i_enable
      && !u_dut.u_count.u_gate_scan.i_enable);

  // A loader write into the last group leaves the gate of the first closed
  if (GROUPS > 1) begin : g_groups_apart
    c_write_alone :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        u_dut.g_group[GROUPS-1].pattern_nxt != u_dut.g_group[GROUPS-1].pattern_r
        && !u_dut.g_group[0].u_gate_pattern.i_enable);
  end

endmodule
