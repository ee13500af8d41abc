// Associative-memory bank of ternary patterns with per-event match flags.
module eam_am_bank
  import eam_pkg::*;
#(
    parameter int BANK_INDEX = 0,
    parameter int PATTERNS   = 1024,
    parameter int COUNT_W    = USAGE_COUNT_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,
    input bcast_t [LAYERS-1:0] i_bcast,
    input match_end_t i_match_end,
    input table_write_t i_table_write,
    output logic [PATTERNS-1:0] o_flags,
    output logic o_flag_full,
    output logic [SLOT_W-1:0] o_flag_slot,
    input logic i_release,
    input logic [ROADS_PER_CYCLE-1:0][$clog2(PATTERNS)-1:0] i_mask_addr,
    output logic [ROADS_PER_CYCLE-1:0][LAYERS-1:0] o_mask,

    // Usage counts
    input logic i_count_sweep,
    output logic o_sweep_busy,
    output logic o_copy_hold,
    input logic i_count_read,
    input logic [$clog2(PATTERNS)-1:0] i_count_addr,
    output logic o_count_valid,
    output logic [COUNT_W-1:0] o_count_data,
    output logic o_not_scanned
);

  localparam int INDEX_W = $clog2(PATTERNS);
  localparam int GROUP_PATTERNS = PATTERNS < 64 ? PATTERNS : 64;  // patterns of one bus copy
  localparam int GROUPS = PATTERNS / GROUP_PATTERNS;
  localparam int GROUP_W = $clog2(GROUP_PATTERNS);
  localparam int HIT_COUNT_W = $clog2(LAYERS + 1);

  typedef struct packed {
    logic [DC_W-1:0] dc;
    logic [SS_W-1:0] ss;
  } pattern_word_t;

  typedef pattern_word_t [LAYERS-1:0] pattern_t;

  typedef struct packed {
    logic valid;
    logic [LAYERS-1:0] enabled;
    logic [2:0] majority;
    logic bank_enable;
  } end_copy_t;

  // ==========================================================================
  // LOADER AND BROADCAST INPUT STAGE
  // ==========================================================================
  logic write_bank;
  logic [GROUPS-1:0] write_group_r;  // group of the registered pattern write, one-hot
  logic [GROUP_W-1:0] write_index_r;
  logic [PATTERN_W:0] write_data_r;  // loaded bit and pattern

  logic [LAYERS-1:0] bcast_valid_r;  // valid in this bank
  logic [LAYERS-1:0][SS_W-1:0] bcast_ss_r;
  logic beat_in_bank;  // a beat valid in this bank on any layer
  logic bcast_any_r;
  match_end_t end_r;

  assign write_bank = i_table_write.valid && i_table_write.target == TGT_PATTERN
      && i_table_write.addr[LOADER_ADDR_W-1:INDEX_W] == (LOADER_ADDR_W - INDEX_W)'(BANK_INDEX);

  always_comb begin
    beat_in_bank = 1'b0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      beat_in_bank |= i_bcast[layer].valid && i_bcast[layer].bank_enable[BANK_INDEX];
    end
  end

  // The loader bus is registered first because it fans out to every pattern
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_group_r <= '0;
      bcast_valid_r <= '0;
      bcast_any_r   <= 1'b0;
      end_r.valid   <= 1'b0;
    end else begin
      for (int group = 0; group < GROUPS; group++) begin
        write_group_r[group] <= write_bank
            && (int'(i_table_write.addr[INDEX_W-1:0]) >> GROUP_W) == group;
      end
      for (int layer = 0; layer < LAYERS; layer++) begin
        bcast_valid_r[layer] <= i_bcast[layer].valid && i_bcast[layer].bank_enable[BANK_INDEX];
      end
      bcast_any_r <= beat_in_bank;
      end_r.valid <= i_match_end.valid;
    end
    write_index_r <= i_table_write.addr[GROUP_W-1:0];
    write_data_r  <= i_table_write.data[PATTERN_W:0];
    for (int layer = 0; layer < LAYERS; layer++) begin
      bcast_ss_r[layer] <= i_bcast[layer].ss;
    end
    end_r.slot         <= i_match_end.slot;
    end_r.enabled      <= i_match_end.enabled;
    end_r.majority     <= i_match_end.majority;
    end_r.bank_enable  <= i_match_end.bank_enable;
    end_r.count_freeze <= i_match_end.count_freeze;
    end_r.count_clear  <= i_match_end.count_clear;
  end

  // ==========================================================================
  // BUS AND END COPIES
  // ==========================================================================
  logic [GROUPS-1:0][LAYERS-1:0] copy_valid_r;
  end_copy_t [GROUPS-1:0] end_copy_r;
  logic end_valid_r;  // control copy of the end
  logic [SLOT_W-1:0] end_slot_r;
  logic end_freeze_r;
  logic end_clear_r;
  logic end_enable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_valid_r <= '0;
      for (int group = 0; group < GROUPS; group++) begin
        end_copy_r[group].valid <= 1'b0;
      end
      end_valid_r <= 1'b0;
    end else begin
      for (int group = 0; group < GROUPS; group++) begin
        copy_valid_r[group] <= bcast_valid_r;
        end_copy_r[group].valid <= end_r.valid;
      end
      end_valid_r <= end_r.valid;
    end
    for (int group = 0; group < GROUPS; group++) begin
      end_copy_r[group].enabled     <= end_r.enabled;
      end_copy_r[group].majority    <= end_r.majority;
      end_copy_r[group].bank_enable <= end_r.bank_enable[BANK_INDEX];
    end
    end_slot_r   <= end_r.slot;
    end_freeze_r <= end_r.count_freeze;
    end_clear_r  <= end_r.count_clear;
    end_enable_r <= end_r.bank_enable[BANK_INDEX];
  end

  // ==========================================================================
  // PATTERN GROUPS
  // ==========================================================================
  logic [PATTERNS-1:0] flags;
  logic [PATTERNS-1:0][LAYERS-1:0] masks;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam int FIRST = g * GROUP_PATTERNS;

    logic pattern_enable;
    logic copy_enable;
    logic latch_enable;
    logic flag_enable;
    logic pattern_clk;
    logic copy_clk;
    logic latch_clk;
    logic flag_clk;

    pattern_t [GROUP_PATTERNS-1:0] pattern_r;
    pattern_t [GROUP_PATTERNS-1:0] pattern_nxt;
    logic [GROUP_PATTERNS-1:0] loaded_r;
    logic [GROUP_PATTERNS-1:0] loaded_nxt;
    logic [LAYERS-1:0][SS_W-1:0] copy_ss_r;
    logic [LAYERS-1:0][SS_W-1:0] copy_ss_nxt;
    logic [GROUP_PATTERNS-1:0][LAYERS-1:0] latch_r;
    logic [GROUP_PATTERNS-1:0][LAYERS-1:0] latch_nxt;
    logic [GROUP_PATTERNS-1:0][LAYERS-1:0] matched;
    logic [GROUP_PATTERNS-1:0] road;
    logic [GROUP_PATTERNS-1:0] flag_r;
    logic [GROUP_PATTERNS-1:0] flag_nxt;
    logic [GROUP_PATTERNS-1:0][LAYERS-1:0] mask_r;
    logic [GROUP_PATTERNS-1:0][LAYERS-1:0] mask_nxt;

    // Gates
    assign pattern_enable = write_group_r[g] || !i_rst_n;
    assign copy_enable = bcast_any_r || !i_rst_n;
    assign latch_enable = |copy_valid_r[g] || end_copy_r[g].valid || !i_rst_n;
    assign flag_enable = end_copy_r[g].valid || !i_rst_n;

    eam_clock_gate u_gate_pattern (
        .i_clk   (i_clk),
        .i_enable(pattern_enable),
        .i_test  (i_test_mode),
        .o_clk   (pattern_clk)
    );

    eam_clock_gate u_gate_copy (
        .i_clk   (i_clk),
        .i_enable(copy_enable),
        .i_test  (i_test_mode),
        .o_clk   (copy_clk)
    );

    eam_clock_gate u_gate_latch (
        .i_clk   (i_clk),
        .i_enable(latch_enable),
        .i_test  (i_test_mode),
        .o_clk   (latch_clk)
    );

    eam_clock_gate u_gate_flag (
        .i_clk   (i_clk),
        .i_enable(flag_enable),
        .i_test  (i_test_mode),
        .o_clk   (flag_clk)
    );

    // Pattern store
    always_comb begin
      pattern_nxt = pattern_r;
      loaded_nxt  = loaded_r;
      if (write_group_r[g]) begin
        pattern_nxt[write_index_r] = write_data_r[PATTERN_W-1:0];
        loaded_nxt[write_index_r]  = write_data_r[PATTERN_W];
      end
    end

    always_ff @(posedge pattern_clk) begin
      if (!i_rst_n) begin
        loaded_r <= '0;
      end else begin
        loaded_r <= loaded_nxt;
      end
      pattern_r <= pattern_nxt;
    end

    // Bus copy
    always_comb begin
      for (int layer = 0; layer < LAYERS; layer++) begin
        copy_ss_nxt[layer] = bcast_valid_r[layer] ? bcast_ss_r[layer] : copy_ss_r[layer];
      end
    end

    always_ff @(posedge copy_clk) begin
      copy_ss_r <= copy_ss_nxt;
    end

    // Compare, in every cycle
    always_comb begin
      for (int pattern = 0; pattern < GROUP_PATTERNS; pattern++) begin
        automatic logic [HIT_COUNT_W-1:0] hits = '0;
        for (int layer = 0; layer < LAYERS; layer++) begin
          automatic pattern_word_t word = pattern_r[pattern][layer];
          automatic logic [SS_W-1:0] care;
          automatic logic hit;
          unique case (word.dc)
            2'd0: care = '1;
            2'd1: care = {{(SS_W - 1) {1'b1}}, 1'b0};
            2'd2: care = {{(SS_W - 2) {1'b1}}, 2'b00};
            default: care = '0;
          endcase
          hit = copy_valid_r[g][layer] && ((copy_ss_r[layer] ^ word.ss) & care) == '0;
          matched[pattern][layer] = latch_r[pattern][layer] || word.dc == DC_WILDCARD;

          // Copy cycle: the bus already carries the next event
          if (end_copy_r[g].valid) begin
            latch_nxt[pattern][layer] = hit;
          end else begin
            latch_nxt[pattern][layer] = latch_r[pattern][layer] || hit;
          end
          hits += HIT_COUNT_W'(matched[pattern][layer] && end_copy_r[g].enabled[layer]);
        end
        road[pattern] = loaded_r[pattern] && end_copy_r[g].bank_enable
            && hits >= HIT_COUNT_W'(end_copy_r[g].majority);
      end
    end

    always_ff @(posedge latch_clk) begin
      if (!i_rst_n) begin
        latch_r <= '0;
      end else begin
        latch_r <= latch_nxt;
      end
    end

    // Flag buffer and matched-layer masks
    assign flag_nxt = end_copy_r[g].valid ? road : flag_r;
    assign mask_nxt = end_copy_r[g].valid ? matched : mask_r;

    always_ff @(posedge flag_clk) begin
      if (!i_rst_n) begin
        flag_r <= '0;
      end else begin
        flag_r <= flag_nxt;
      end
      mask_r <= mask_nxt;
    end

    assign flags[FIRST+:GROUP_PATTERNS] = flag_r;
    assign masks[FIRST+:GROUP_PATTERNS] = mask_r;
  end

  // ==========================================================================
  // FLAG BUFFER STATE
  // ==========================================================================
  logic full_r;
  logic full_nxt;
  logic [SLOT_W-1:0] flag_slot_r;

  always_comb begin
    full_nxt = full_r;
    if (i_release) begin
      full_nxt = 1'b0;
    end
    if (end_valid_r) begin
      full_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r <= 1'b0;
    end else begin
      full_r <= full_nxt;
    end
    if (end_valid_r) begin
      flag_slot_r <= end_slot_r;
    end
  end

  // ==========================================================================
  // MASK READ PORT
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    for (int port = 0; port < ROADS_PER_CYCLE; port++) begin
      o_mask[port] <= masks[i_mask_addr[port]];
    end
  end

  // ==========================================================================
  // USAGE COUNTS
  // ==========================================================================
  eam_am_bank_count #(
      .PATTERNS(PATTERNS),
      .COUNT_W (COUNT_W)
  ) u_count (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_mode  (i_test_mode),
      .i_flags      (flags),
      .i_copy_next  (end_r.valid),
      .i_copy       (end_valid_r),
      .i_copy_freeze(end_freeze_r),
      .i_copy_clear (end_clear_r),
      .i_copy_enable(end_enable_r),
      .i_flag_full  (full_r),
      .i_release    (i_release),
      .i_count_sweep(i_count_sweep),
      .o_sweep_busy (o_sweep_busy),
      .o_copy_hold  (o_copy_hold),
      .i_count_read (i_count_read),
      .i_count_addr (i_count_addr),
      .o_count_valid(o_count_valid),
      .o_count_data (o_count_data),
      .o_not_scanned(o_not_scanned)
  );

  assign o_flags = flags;
  assign o_flag_full = full_r;
  assign o_flag_slot = flag_slot_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  if (PATTERNS < 2 || (1 << INDEX_W) != PATTERNS) begin : g_size_check
    $error("eam_am_bank: PATTERNS must be a power of two");
  end

  a_end_when_free :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_match_end.valid |-> !o_copy_hold && !full_r && !end_r.valid && !end_valid_r);

  a_release_when_full :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_release |-> full_r);

  a_copy_latency :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_match_end.valid |-> ##(BANK_LATENCY+1) o_flag_full && o_flag_slot == $past(
      i_match_end.slot, BANK_LATENCY + 1
  ));

  a_flags_held :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) !end_valid_r |=> $stable(
      o_flags
  ));

  a_end_copies_agree :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) end_copy_r[GROUPS-1].valid == end_valid_r && end_copy_r[0].valid == end_valid_r);

  // What the bank was sent in the last three cycles, and the gated clocks' edges below, are kept
  // in registers of their own rather than in $past. Verilator gives all instances of a generate
  // loop one $past register for a signal declared inside the loop.
  logic [GROUPS-1:0] write_in_group;
  logic [1:0][GROUPS-1:0] write_history_r;
  logic [2:0] beat_history_r;
  logic [2:0] end_history_r;
  logic gated_before_r;  // out of reset and out of test mode in the last cycle
  logic [LAYERS-1:0] bcast_valid_past_r;
  logic [LAYERS-1:0][SS_W-1:0] bcast_ss_past_r;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      write_in_group[group] = write_bank
          && (int'(i_table_write.addr[INDEX_W-1:0]) >> GROUP_W) == group;
    end
  end

  // Reset discards the writes, beats and ends in flight, so it clears their history too
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_history_r <= '0;
      beat_history_r  <= '0;
      end_history_r   <= '0;
    end else begin
      write_history_r <= {write_history_r[0], write_in_group};
      beat_history_r  <= {beat_history_r[1:0], beat_in_bank};
      end_history_r   <= {end_history_r[1:0], i_match_end.valid};
    end
    gated_before_r <= i_rst_n && !i_test_mode;
    bcast_valid_past_r <= bcast_valid_r;
    bcast_ss_past_r <= bcast_ss_r;
  end

  // Gated groups: a register changes only at an edge its gate opens
  for (genvar g = 0; g < GROUPS; g++) begin : g_group_check
    logic copy_edges_r;  // toggled by the group's gated clocks
    logic latch_edges_r;
    logic flag_edges_r;
    logic pattern_edges_r;
    logic copy_edges_before_r;  // the same, one cycle later
    logic latch_edges_before_r;
    logic flag_edges_before_r;
    logic pattern_edges_before_r;
    logic copy_edge;  // the gated clock rose at the last edge
    logic latch_edge;
    logic flag_edge;
    logic pattern_edge;

    always_ff @(posedge g_group[g].copy_clk) begin
      if (!i_rst_n) begin
        copy_edges_r <= 1'b0;
      end else begin
        copy_edges_r <= !copy_edges_r;
      end
    end

    always_ff @(posedge g_group[g].latch_clk) begin
      if (!i_rst_n) begin
        latch_edges_r <= 1'b0;
      end else begin
        latch_edges_r <= !latch_edges_r;
      end
    end

    always_ff @(posedge g_group[g].flag_clk) begin
      if (!i_rst_n) begin
        flag_edges_r <= 1'b0;
      end else begin
        flag_edges_r <= !flag_edges_r;
      end
    end

    always_ff @(posedge g_group[g].pattern_clk) begin
      if (!i_rst_n) begin
        pattern_edges_r <= 1'b0;
      end else begin
        pattern_edges_r <= !pattern_edges_r;
      end
    end

    always_ff @(posedge i_clk) begin
      copy_edges_before_r <= copy_edges_r;
      latch_edges_before_r <= latch_edges_r;
      flag_edges_before_r <= flag_edges_r;
      pattern_edges_before_r <= pattern_edges_r;
    end

    assign copy_edge = copy_edges_r != copy_edges_before_r;
    assign latch_edge = latch_edges_r != latch_edges_before_r;
    assign flag_edge = flag_edges_r != flag_edges_before_r;
    assign pattern_edge = pattern_edges_r != pattern_edges_before_r;

    a_pattern_gated :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) g_group[g].pattern_nxt != g_group[g].pattern_r ||
        g_group[g].loaded_nxt != g_group[g].loaded_r |-> g_group[g].pattern_enable);

    a_copy_gated :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) g_group[g].copy_ss_nxt != g_group[g].copy_ss_r |-> g_group[g].copy_enable);

    a_latch_gated :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) g_group[g].latch_nxt != g_group[g].latch_r |-> g_group[g].latch_enable);

    a_flag_gated :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) g_group[g].flag_nxt != g_group[g].flag_r ||
        g_group[g].mask_nxt != g_group[g].mask_r |-> g_group[g].flag_enable);

    // A valid copy holds what its source held in the cycle before, loaded at the last edge
    a_copy_from_source :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) (copy_valid_r[g] & ~bcast_valid_past_r) == '0);

    for (genvar layer = 0; layer < LAYERS; layer++) begin : g_layer
      a_copy_superstrip :
      assert property (@(posedge i_clk) disable iff (!$sampled(
          i_rst_n
      )) copy_valid_r[g][layer] |-> g_group[g].copy_ss_r[layer] == bcast_ss_past_r[layer]);
    end

    a_compare_loaded_copy :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) copy_valid_r[g] != '0 |-> copy_edge);

    // Closed gates, from what the bank is sent: a beat without this bank's enable bit opens no
    // gate, so a bank outside an event's mask clocks its latches and flags at the copy alone
    a_copy_gate_closed :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) gated_before_r && !beat_history_r[1] |-> !copy_edge);

    a_latch_gate_closed :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) gated_before_r && !beat_history_r[2] && !end_history_r[2] |-> !latch_edge);

    a_flag_gate_closed :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) gated_before_r && !end_history_r[2] |-> !flag_edge);

    a_pattern_gate_closed :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) gated_before_r && !write_history_r[1][g] |-> !pattern_edge);

    // And open where they must be
    a_copy_gate_open :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) beat_history_r[1] |-> copy_edge);

    a_flag_gate_open :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) end_history_r[2] |-> flag_edge);
  end
`endif

endmodule
