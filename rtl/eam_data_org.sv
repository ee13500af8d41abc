// Data organizer: per-layer stub stores and lists, broadcast to the banks, reads for comb.
module eam_data_org
  import eam_pkg::*;
#(
    parameter int LANES = 4
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  ss_token_t      [LAYERS-1:0]             i_token,
    // Slot state from the event manager
    input  snapshot_t      [ SLOTS-1:0]             i_snapshot,
    input  slot_status_t   [ SLOTS-1:0]             i_slot_status,
    input  logic           [ SLOTS-1:0]             i_slot_busy,
    input  logic           [ SLOTS-1:0]             i_input_closed,
    input  logic           [ SLOTS-1:0][LAYERS-1:0] i_joined,
    input  logic           [ SLOTS-1:0]             i_abort,
    // Banks
    output bcast_t         [LAYERS-1:0]             o_bcast,
    output match_end_t                              o_match_end,
    input  logic                                    i_flags_full,
    // Comb reads
    input  head_read_t     [LAYERS-1:0][       1:0] i_head_read,
    output head_row_t      [LAYERS-1:0][       1:0] o_head_row,
    input  stub_read_t     [LAYERS-1:0][ LANES-1:0] i_stub_read,
    output stub_entry_t    [LAYERS-1:0][ LANES-1:0] o_stub,
    // Status
    output stage_report_t  [LAYERS-1:0]             o_report,
    output layer_strobes_t [LAYERS-1:0]             o_strobe,
    output logic           [      15:0]             o_hwm_fifo
);

  localparam int FIFO_COUNT_W = $clog2(BROADCAST_DEPTH) + 1;

  logic [LAYERS-1:0] head_valid;
  logic [LAYERS-1:0][SLOT_W-1:0] head_slot;
  logic [LAYERS-1:0] head_end;
  logic [LAYERS-1:0] head_stub;
  logic [LAYERS-1:0][SS_W-1:0] head_ss;
  logic [LAYERS-1:0] pop;
  logic [LAYERS-1:0][FIFO_COUNT_W-1:0] count;
  logic [LAYERS-1:0] start;
  logic [LAYERS-1:0][SLOT_W-1:0] start_slot;
  logic [LAYERS-1:0][SLOTS-1:0] overflow;
  logic [SLOTS-1:0] open;

  // ==========================================================================
  // LAYERS
  // ==========================================================================
  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_lane
    eam_data_org_lane #(
        .LAYER(layer),
        .LANES(LANES)
    ) u_lane (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_token(i_token[layer]),
        .i_open(open),
        .i_head_read(i_head_read[layer]),
        .o_head_row(o_head_row[layer]),
        .i_stub_read(i_stub_read[layer]),
        .o_stub(o_stub[layer]),
        .o_head_valid(head_valid[layer]),
        .o_head_slot(head_slot[layer]),
        .o_head_end(head_end[layer]),
        .o_head_stub(head_stub[layer]),
        .o_head_ss(head_ss[layer]),
        .i_pop(pop[layer]),
        .o_count(count[layer]),
        .o_start(start[layer]),
        .o_start_slot(start_slot[layer]),
        .o_overflow(overflow[layer]),
        .o_report(o_report[layer]),
        .o_strobe(o_strobe[layer])
    );
  end

  // ==========================================================================
  // BROADCAST
  // ==========================================================================
  eam_data_org_bcast u_bcast (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_head_valid(head_valid),
      .i_head_slot(head_slot),
      .i_head_end(head_end),
      .i_head_stub(head_stub),
      .i_head_ss(head_ss),
      .o_pop(pop),
      .i_start(start),
      .i_start_slot(start_slot),
      .i_overflow(overflow),
      .o_open(open),
      .i_snapshot(i_snapshot),
      .i_slot_status(i_slot_status),
      .i_slot_busy(i_slot_busy),
      .i_input_closed(i_input_closed),
      .i_joined(i_joined),
      .i_abort(i_abort),
      .o_bcast(o_bcast),
      .o_match_end(o_match_end),
      .i_flags_full(i_flags_full)
  );

  // ==========================================================================
  // FIFO DEPTH
  // ==========================================================================
  // Pairs first, so that three compares stand in series instead of five
  logic [LAYERS/2-1:0][FIFO_COUNT_W-1:0] pair_deepest;
  logic [FIFO_COUNT_W-1:0] deepest;

  always_comb begin
    for (int pair = 0; pair < LAYERS / 2; pair++) begin
      pair_deepest[pair] = count[2*pair] > count[2*pair+1] ? count[2*pair] : count[2*pair+1];
    end
    deepest = pair_deepest[0] > pair_deepest[1] ? pair_deepest[0] : pair_deepest[1];
    if (pair_deepest[2] > deepest) begin
      deepest = pair_deepest[2];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_hwm_fifo <= '0;
    end else begin
      o_hwm_fifo <= 16'(deepest);
    end
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_hwm_range :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) o_hwm_fifo <= 16'(BROADCAST_DEPTH));
`endif

endmodule
