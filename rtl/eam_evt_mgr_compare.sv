// Header ID compares of the event manager, made a cycle ahead of the header rules.
module eam_evt_mgr_compare
  import eam_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    // Headers in s1 and s2
    input  hdr_req_t [    LAYERS-1:0]                 i_req_s1,
    input  hdr_req_t [    LAYERS-1:0]                 i_req_s2,
    // Registered ID state
    input  logic     [     SLOTS-1:0][EVENT_ID_W-1:0] i_agreed,
    input  logic     [EVENT_ID_W-1:0]                 i_expected,
    input  logic     [EVENT_ID_W-1:0]                 i_last_open_id,
    input  logic     [EVENT_ID_W-1:0]                 i_refused_id,
    input  logic     [EVENT_ID_W-1:0]                 i_jump_expected,
    input  logic     [    LAYERS-1:0][EVENT_ID_W-1:0] i_last_id,
    input  logic     [    LAYERS-1:0][EVENT_ID_W-1:0] i_enter_id,
    // Values the header rules write in this cycle, and the layer whose header ID each takes
    input  logic                                      i_expected_valid,
    input  logic                                      i_refused_valid,
    input  logic     [    LAYERS-1:0]                 i_last_id_valid,
    input  logic     [    LAYERS-1:0]                 i_expected_from,
    input  logic     [    LAYERS-1:0]                 i_behind_from,
    input  logic     [    LAYERS-1:0]                 i_refused_from,
    input  logic     [    LAYERS-1:0]                 i_open_from,
    input  logic     [    LAYERS-1:0]                 i_restore_old_from,
    input  logic     [    LAYERS-1:0]                 i_restore_new_from,
    input  logic     [    LAYERS-1:0]                 i_jump_expected_from,
    input  logic     [    LAYERS-1:0][    LAYERS-1:0] i_last_id_from,
    input  logic     [    LAYERS-1:0]                 i_last_id_await,
    input  logic     [    LAYERS-1:0][     SLOTS-1:0] i_oldest_await,
    input  logic     [    LAYERS-1:0]                 i_entered,
    input  logic                                      i_opened_any,
    input  logic                                      i_restored_old,
    input  logic                                      i_restored_new,
    input  logic                                      i_jump_new,
    input  logic     [     SLOTS-1:0]                 i_next_hot,
    input  logic     [     SLOTS-1:0]                 i_old_jump_hot,
    // Compares of the headers now in s2
    output logic     [    LAYERS-1:0][    LAYERS-1:0] o_pair_same,
    output logic     [    LAYERS-1:0][    LAYERS-1:0] o_pair_next,
    output logic     [    LAYERS-1:0][    LAYERS-1:0] o_pair_behind,
    output logic     [    LAYERS-1:0][     SLOTS-1:0] o_agreed_hit,
    output logic     [    LAYERS-1:0]                 o_expected_hit,
    output logic     [    LAYERS-1:0]                 o_behind_hit,
    output logic     [    LAYERS-1:0]                 o_refused_hit,
    output logic     [    LAYERS-1:0]                 o_last_id_hit,
    output logic     [    LAYERS-1:0]                 o_jump_hit,
    output logic     [    LAYERS-1:0]                 o_enter_hit
);

  localparam int STALE_DEPTH = 8;  // IDs behind the last opening that are stale

  typedef logic [EVENT_ID_W-1:0] event_id_t;

  // ==========================================================================
  // SIGNALS
  // ==========================================================================
  // Header against an earlier header of the same cycle
  logic [LAYERS-1:0][LAYERS-1:0] pair_same_r, pair_same_nxt;
  logic [LAYERS-1:0][LAYERS-1:0] pair_next_r, pair_next_nxt;
  logic [LAYERS-1:0][LAYERS-1:0] pair_behind_r, pair_behind_nxt;

  // Headers in s1 against the state and against the headers in s2
  logic [LAYERS-1:0][SLOTS-1:0] early_agreed;
  logic [LAYERS-1:0] early_expected;
  logic [LAYERS-1:0] early_behind;
  logic [LAYERS-1:0] early_refused;
  logic [LAYERS-1:0] early_last_id;
  logic [LAYERS-1:0] early_jump;
  logic [LAYERS-1:0] early_enter;
  logic [LAYERS-1:0][LAYERS-1:0] cross_same;
  logic [LAYERS-1:0][LAYERS-1:0] cross_next;
  logic [LAYERS-1:0][LAYERS-1:0] cross_behind;

  // Compares of the headers in s2, forwarded from s1
  logic [LAYERS-1:0][SLOTS-1:0] agreed_hit_r, agreed_hit_nxt;
  logic [LAYERS-1:0] expected_hit_r, expected_hit_nxt;
  logic [LAYERS-1:0] behind_hit_r, behind_hit_nxt;
  logic [LAYERS-1:0] refused_hit_r, refused_hit_nxt;
  logic [LAYERS-1:0] last_id_hit_r, last_id_hit_nxt;
  logic [LAYERS-1:0] jump_hit_r, jump_hit_nxt;
  logic [LAYERS-1:0] enter_hit_r, enter_hit_nxt;

  // ==========================================================================
  // PAIRS IN S1
  // ==========================================================================
  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      for (int other = 0; other < LAYERS; other++) begin
        if (other < layer) begin
          pair_same_nxt[layer][other] = i_req_s1[layer].id == i_req_s1[other].id;
          pair_next_nxt[layer][other] = i_req_s1[layer].id == i_req_s1[other].id + 1'b1;
          pair_behind_nxt[layer][other] = event_id_t'(i_req_s1[other].id - i_req_s1[layer].id)
              <= event_id_t'(STALE_DEPTH);
        end else begin
          pair_same_nxt[layer][other]   = 1'b0;
          pair_next_nxt[layer][other]   = 1'b0;
          pair_behind_nxt[layer][other] = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // EARLY COMPARES
  // ==========================================================================
  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        early_agreed[layer][slot] = i_req_s1[layer].id == i_agreed[slot];
      end
      early_expected[layer] = i_req_s1[layer].id == i_expected;
      early_behind[layer] = event_id_t'(i_last_open_id - i_req_s1[layer].id)
          <= event_id_t'(STALE_DEPTH);
      early_refused[layer] = i_req_s1[layer].id == i_refused_id;
      early_last_id[layer] = i_req_s1[layer].id == i_last_id[layer];
      early_jump[layer] = i_req_s1[layer].id == i_jump_expected;
      early_enter[layer] = i_req_s1[layer].id == i_enter_id[layer];
      for (int other = 0; other < LAYERS; other++) begin
        cross_same[layer][other] = i_req_s1[layer].id == i_req_s2[other].id;
        cross_next[layer][other] = i_req_s1[layer].id == i_req_s2[other].id + 1'b1;
        cross_behind[layer][other] = event_id_t'(i_req_s2[other].id - i_req_s1[layer].id)
            <= event_id_t'(STALE_DEPTH);
      end
    end
  end

  // ==========================================================================
  // FORWARDING
  // ==========================================================================
  // The early compares were made against the registered state, so a value that the header
  // rules write in this cycle takes the compare with the header in s2 that wrote it.
  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        agreed_hit_nxt[layer][slot] = early_agreed[layer][slot];
        if (i_restored_old && i_old_jump_hot[slot]) begin
          agreed_hit_nxt[layer][slot] = |(cross_same[layer] & i_restore_old_from);
        end
        if (i_opened_any && i_next_hot[slot]) begin
          agreed_hit_nxt[layer][slot] = |(cross_same[layer] & i_open_from);
        end
        if (i_restored_new && i_next_hot[slot]) begin
          agreed_hit_nxt[layer][slot] = |(cross_same[layer] & i_restore_new_from);
        end
      end
      expected_hit_nxt[layer] = !i_expected_valid || (|i_expected_from ?
          |(cross_next[layer] & i_expected_from) : early_expected[layer]);
      behind_hit_nxt[layer] = |i_behind_from ? |(cross_behind[layer] & i_behind_from)
          : early_behind[layer];
      refused_hit_nxt[layer] = i_refused_valid && (|i_refused_from ?
          |(cross_same[layer] & i_refused_from) : early_refused[layer]);
      if (|i_last_id_from[layer]) begin
        last_id_hit_nxt[layer] = |(cross_same[layer] & i_last_id_from[layer]);
      end else if (i_last_id_await[layer]) begin
        last_id_hit_nxt[layer] = |(early_agreed[layer] & i_oldest_await[layer]);
      end else begin
        last_id_hit_nxt[layer] = early_last_id[layer];
      end
      last_id_hit_nxt[layer] = last_id_hit_nxt[layer] && i_last_id_valid[layer];
      if (!i_jump_new) begin
        jump_hit_nxt[layer] = early_jump[layer];
      end else if (|i_jump_expected_from) begin
        jump_hit_nxt[layer] = |(cross_next[layer] & i_jump_expected_from);
      end else begin
        jump_hit_nxt[layer] = early_expected[layer];
      end
      enter_hit_nxt[layer] = i_entered[layer] ? cross_same[layer][layer] : early_enter[layer];
    end
  end

  // ==========================================================================
  // STATE
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_same_r <= '0;
      pair_next_r <= '0;
      pair_behind_r <= '0;
      agreed_hit_r <= '0;
      expected_hit_r <= '0;
      behind_hit_r <= '0;
      refused_hit_r <= '0;
      last_id_hit_r <= '0;
      jump_hit_r <= '0;
      enter_hit_r <= '0;
    end else begin
      pair_same_r <= pair_same_nxt;
      pair_next_r <= pair_next_nxt;
      pair_behind_r <= pair_behind_nxt;
      agreed_hit_r <= agreed_hit_nxt;
      expected_hit_r <= expected_hit_nxt;
      behind_hit_r <= behind_hit_nxt;
      refused_hit_r <= refused_hit_nxt;
      last_id_hit_r <= last_id_hit_nxt;
      jump_hit_r <= jump_hit_nxt;
      enter_hit_r <= enter_hit_nxt;
    end
  end

  // ==========================================================================
  // OUTPUTS
  // ==========================================================================
  assign o_pair_same = pair_same_r;
  assign o_pair_next = pair_next_r;
  assign o_pair_behind = pair_behind_r;
  assign o_agreed_hit = agreed_hit_r;
  assign o_expected_hit = expected_hit_r;
  assign o_behind_hit = behind_hit_r;
  assign o_refused_hit = refused_hit_r;
  assign o_last_id_hit = last_id_hit_r;
  assign o_jump_hit = jump_hit_r;
  assign o_enter_hit = enter_hit_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // Each forwarded value names at most one layer
  a_from_onehot :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) $onehot0(
      i_expected_from
  ) && $onehot0(
      i_behind_from
  ) && $onehot0(
      i_refused_from
  ) && $onehot0(
      i_open_from
  ) && $onehot0(
      i_restore_old_from
  ) && $onehot0(
      i_restore_new_from
  ));
`endif

endmodule
