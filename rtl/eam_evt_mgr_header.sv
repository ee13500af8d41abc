// Header rules of the event manager: the rules of every layer in layer order, ID and layer state.
module eam_evt_mgr_header
  import eam_pkg::*;
(
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    // Inputs in s2
    input  hdr_req_t       [    LAYERS-1:0]                 i_req,
    input  logic           [    LAYERS-1:0]                 i_active_dead,
    input  logic                                            i_run,
    // Compares made in s1
    input  logic           [    LAYERS-1:0][    LAYERS-1:0] i_pair_same,
    input  logic           [    LAYERS-1:0][    LAYERS-1:0] i_pair_next,
    input  logic           [    LAYERS-1:0][    LAYERS-1:0] i_pair_behind,
    input  logic           [    LAYERS-1:0][     SLOTS-1:0] i_agreed_hit,
    input  logic           [    LAYERS-1:0]                 i_expected_hit,
    input  logic           [    LAYERS-1:0]                 i_behind_hit,
    input  logic           [    LAYERS-1:0]                 i_refused_hit,
    input  logic           [    LAYERS-1:0]                 i_last_id_hit,
    input  logic           [    LAYERS-1:0]                 i_jump_hit,
    input  logic           [    LAYERS-1:0]                 i_enter_hit,
    // Slot table, registered and after release, trailers, flush, deadlines and reports
    input  logic           [     SLOTS-1:0]                 i_busy,
    input  logic           [     SLOTS-1:0][    LAYERS-1:0] i_dead,
    input  logic           [     SLOTS-1:0]                 i_busy_pre,
    input  logic           [     SLOTS-1:0][    LAYERS-1:0] i_done_pre,
    input  logic           [     SLOTS-1:0]                 i_released,
    // Layers ahead of the rules
    input  logic           [    LAYERS-1:0]                 i_in_event_pre,
    input  logic           [    LAYERS-1:0]                 i_in_event_hdr,
    input  logic           [    LAYERS-1:0][     SLOTS-1:0] i_await,
    input  logic           [    LAYERS-1:0][     SLOTS-1:0] i_match,
    input  logic           [    LAYERS-1:0][     SLOTS-1:0] i_oldest_match,
    input  logic           [    LAYERS-1:0][     SLOTS-1:0] i_oldest_match_other,
    input  logic           [    LAYERS-1:0][     SLOTS-1:0] i_oldest_await,
    input  logic           [    LAYERS-1:0][EVENT_ID_W-1:0] i_await_id,
    input  logic           [    LAYERS-1:0][     SLOTS-1:0] i_skip_match,
    input  logic           [    LAYERS-1:0][     SLOTS-1:0] i_skip_match_other,
    input  logic           [    LAYERS-1:0][     SLOTS-1:0] i_skip_old_jump,
    input  logic           [    LAYERS-1:0][     SLOTS-1:0] i_skip_next,
    // Layer state
    output logic           [    LAYERS-1:0][     SLOTS-1:0] o_layer_hot,
    output logic           [    LAYERS-1:0]                 o_in_event,
    output logic           [    LAYERS-1:0]                 o_restart,
    // Slot table writes of the header rules
    output logic           [     SLOTS-1:0]                 o_opened,
    output logic                                            o_open_jump,
    output logic           [     SLOTS-1:0][    LAYERS-1:0] o_done_set,
    output logic           [     SLOTS-1:0][    LAYERS-1:0] o_joined_set,
    output logic           [     SLOTS-1:0][    LAYERS-1:0] o_marked_set,
    output logic           [     SLOTS-1:0]                 o_link_error_set,
    output logic           [     SLOTS-1:0]                 o_mismatch_set,
    output logic           [     SLOTS-1:0]                 o_jump_clear,
    output logic           [     SLOTS-1:0][EVENT_ID_W-1:0] o_agreed,
    output logic           [    SLOT_W-1:0]                 o_next_slot,
    // State and forwarding for the early compares
    output logic           [EVENT_ID_W-1:0]                 o_expected,
    output logic           [EVENT_ID_W-1:0]                 o_last_open_id,
    output logic           [EVENT_ID_W-1:0]                 o_refused_id,
    output logic           [EVENT_ID_W-1:0]                 o_jump_expected,
    output logic           [    LAYERS-1:0][EVENT_ID_W-1:0] o_last_id,
    output logic           [    LAYERS-1:0][EVENT_ID_W-1:0] o_enter_id,
    output logic                                            o_expected_valid_nxt,
    output logic                                            o_refused_valid_nxt,
    output logic           [    LAYERS-1:0]                 o_last_id_valid_nxt,
    output logic           [    LAYERS-1:0]                 o_expected_from,
    output logic           [    LAYERS-1:0]                 o_behind_from,
    output logic           [    LAYERS-1:0]                 o_refused_from,
    output logic           [    LAYERS-1:0]                 o_open_from,
    output logic           [    LAYERS-1:0]                 o_restore_old_from,
    output logic           [    LAYERS-1:0]                 o_restore_new_from,
    output logic           [    LAYERS-1:0]                 o_jump_expected_from,
    output logic           [    LAYERS-1:0][    LAYERS-1:0] o_last_id_from,
    output logic           [    LAYERS-1:0]                 o_last_id_await,
    output logic           [    LAYERS-1:0]                 o_entered,
    output logic                                            o_opened_any,
    output logic                                            o_restored_old,
    output logic                                            o_restored_new,
    output logic                                            o_jump_new,
    output logic           [     SLOTS-1:0]                 o_next_hot,
    output logic           [     SLOTS-1:0]                 o_old_jump_hot,
    // Responses and counters
    output hdr_rsp_t       [    LAYERS-1:0]                 o_rsp,
    output layer_strobes_t [    LAYERS-1:0]                 o_layer_strobe,
    output logic           [EV_STROBES-1:0]                 o_event_strobe,
    output logic           [REFUSALS_W-1:0]                 o_refused_count
);

  localparam int STALE_WINDOW = EVENT_PERIOD;  // cycles a new opening makes older IDs stale
  localparam int NEXT_GUARD = 100;  // cycles a new opening holds the next ID back
  localparam int SINCE_W = 8;

  typedef logic [EVENT_ID_W-1:0] event_id_t;

  // ==========================================================================
  // SIGNALS
  // ==========================================================================
  // ID state
  event_id_t expected_r, expected_nxt;
  logic expected_valid_r, expected_valid_nxt;
  event_id_t last_open_id_r, last_open_id_nxt;
  logic [SINCE_W-1:0] since_open_r, since_open_nxt;
  event_id_t refused_id_r, refused_id_nxt;
  logic refused_valid_r, refused_valid_nxt;
  logic jump_valid_r, jump_valid_nxt;
  logic [SLOT_W-1:0] jump_slot_r, jump_slot_nxt;
  logic [SLOTS-1:0] jump_hot_r, jump_hot_nxt;
  logic [SLOTS-1:0] pending_hot_r, pending_hot_nxt;  // jump slot from its opening to its release
  logic [LAYER_W-1:0] jump_opener_r, jump_opener_nxt;
  event_id_t jump_expected_r, jump_expected_nxt;
  logic [SLOT_W-1:0] next_slot_r, next_slot_nxt;
  logic [SLOTS-1:0] next_hot_r, next_hot_nxt;
  event_id_t [SLOTS-1:0] agreed_r, agreed_nxt;

  // Layer state
  logic [LAYERS-1:0] in_event_r, in_event_nxt;
  logic [LAYERS-1:0][SLOT_W-1:0] layer_slot_r, layer_slot_nxt;
  logic [LAYERS-1:0][SLOTS-1:0] layer_hot_r, layer_hot_nxt;
  event_id_t [LAYERS-1:0] enter_id_r, enter_id_nxt;
  event_id_t [LAYERS-1:0] last_id_r, last_id_nxt;
  logic [LAYERS-1:0] last_id_valid_r, last_id_valid_nxt;

  hdr_rsp_t [LAYERS-1:0] rsp_r, rsp_nxt;
  logic [LAYERS-1:0] restart;  // header decided, not a duplicate
  layer_strobes_t [LAYERS-1:0] layer_strobe;
  logic [EV_STROBES-1:0] event_strobe;
  logic [LAYERS-1:0] refused_new;  // refusals that count as a refused ID

  // Slot table writes of the rules
  logic [SLOTS-1:0] opened;
  logic open_jump;
  logic [SLOTS-1:0][LAYERS-1:0] done_set;
  logic [SLOTS-1:0][LAYERS-1:0] joined_set;
  logic [SLOTS-1:0][LAYERS-1:0] marked_set;
  logic [SLOTS-1:0] link_error_set;
  logic [SLOTS-1:0] mismatch_set;
  logic [SLOTS-1:0] jump_clear;

  // Layer whose header ID a value takes in this cycle, one-hot, zero if the value is kept
  logic [LAYERS-1:0] expected_from;
  logic [LAYERS-1:0] behind_from;
  logic [LAYERS-1:0] refused_from;
  logic [LAYERS-1:0] open_from;
  logic [LAYERS-1:0] restore_old_from;
  logic [LAYERS-1:0] restore_new_from;
  logic [LAYERS-1:0] jump_expected_from;
  logic [LAYERS-1:0][LAYERS-1:0] last_id_from;
  logic [LAYERS-1:0] last_id_await;  // last ID is the agreed ID of the oldest awaiting slot
  logic [LAYERS-1:0] entered;

  // Terms of each layer against the state at the start of the cycle
  logic jump_start;  // jump slot still provisional after this cycle's release
  logic jump_is_next;
  logic window;
  logic guard;
  logic next_blocked;
  logic next_busy;
  logic [SLOTS-1:0] next_hot;
  logic [SLOTS-1:0] old_jump_hot;  // jump slot at the start of the cycle
  logic [SLOTS-1:0] pending_hot;
  logic [SLOTS-1:0][LAYERS-1:0] live_open;  // layers that keep a slot open
  logic [LAYERS-1:0] live;
  logic [LAYERS-1:0] in_jump;
  logic [LAYERS-1:0] dup_plain;  // duplicate while no layer has restored
  logic [LAYERS-1:0] dup_base;
  logic [LAYERS-1:0] dup_in_jump;
  logic [LAYERS-1:0] awaits;
  logic [LAYERS-1:0] awaits_jump;
  logic [LAYERS-1:0] any_match;
  logic [LAYERS-1:0] match_other;
  logic [LAYERS-1:0] match_jump;
  logic [LAYERS-1:0] await_jump;
  logic [LAYERS-1:0] match_next;
  logic [LAYERS-1:0] match_other_next;
  logic [LAYERS-1:0] await_next;
  logic [LAYERS-1:0] opener_in_jump;
  logic [LAYERS-1:0][SLOTS-1:0] leave_slot;

  // Decisions as if no event had opened in this cycle
  logic [LAYERS-1:0] was_restored;  // facts of the earlier layers, per layer
  logic [LAYERS-1:0] was_same;
  logic [LAYERS-1:0] was_behind;
  logic [LAYERS-1:0] was_expected;
  logic [LAYERS-1:0] was_refused;
  logic restored;
  logic restore_same;
  logic restore_behind;
  logic expected_now;
  logic jump_live;
  logic jump_live_end;  // jump slot still provisional after every layer, if none opened
  logic [SLOTS-1:0][LAYERS-1:0] closed;
  logic [SLOTS-1:0] hit_now;  // agreed ID compares with an earlier restore applied
  logic open_id_hit;
  logic [LAYERS-1:0] first_dup;  // rules 1 and 2 without an earlier restore
  logic [LAYERS-1:0] first_join;
  logic [LAYERS-1:0] first_mismatch;
  logic [LAYERS-1:0] pre_dup;
  logic [LAYERS-1:0] pre_join;
  logic [LAYERS-1:0] pre_restore;
  logic [LAYERS-1:0] pre_stale;
  logic [LAYERS-1:0] pre_reach;  // past rule 4
  logic [LAYERS-1:0] pre_next;
  logic [LAYERS-1:0] pre_do_open;
  logic [LAYERS-1:0] pre_mismatch;
  logic [LAYERS-1:0] pre_jump;
  logic [LAYERS-1:0] pre_repeat;
  logic [LAYERS-1:0] pre_refuse;
  logic [LAYERS-1:0] pre_open;
  logic [LAYERS-1:0] pre_write;  // writes the expected ID
  logic [LAYERS-1:0] pre_take_jump;  // ends the provisional jump slot
  logic [LAYERS-1:0][SLOTS-1:0] pre_close;

  // Events that take place
  logic [LAYERS-1:0] open_before;
  logic [LAYERS-1:0] taken_restore;
  logic [LAYERS-1:0] taken_refuse;
  logic [LAYERS-1:0] taken_open;
  logic [LAYERS-1:0] taken_restore_new;
  logic [LAYERS-1:0] restore_new_hot;  // restores of the jump slot opened in this cycle
  logic [LAYERS-1:0] restored_new_in;  // such a restore by an earlier layer
  logic restored_new_later;  // such a restore by a later layer
  logic [LAYER_W-1:0] open_layer;
  logic [LAYERS-1:0] write_before;  // last earlier layer that wrote the expected ID
  event_id_t jump_expected_open;
  event_id_t agreed_open;  // agreed ID of the slot opened in this cycle

  // Decisions after the opening
  logic [LAYERS-1:0] post_restored;
  logic [LAYERS-1:0] post_same;
  logic [LAYERS-1:0] post_open_same;
  logic [LAYERS-1:0] post_open_behind;
  logic [LAYERS-1:0] post_jump_new;
  logic [LAYERS-1:0] post_jump_hit;
  logic [LAYERS-1:0] post_dup;
  logic [LAYERS-1:0] post_join_old;
  logic [LAYERS-1:0] post_last_hit;
  logic [LAYERS-1:0] post_join_first;
  logic [LAYERS-1:0] post_restore_first;
  logic [LAYERS-1:0] post_mismatch_first;
  logic [LAYERS-1:0] post_enter_new;
  logic [LAYERS-1:0] post_entered;
  logic join_next;  // a join would enter the new slot
  logic new_same;
  logic new_behind;
  logic [LAYERS-1:0] post_join;
  logic [LAYERS-1:0] post_restore;
  logic [LAYERS-1:0] post_mismatch;

  // Decisions
  logic [LAYERS-1:0] rule_dup;
  logic [LAYERS-1:0] rule_join;
  logic [LAYERS-1:0] rule_restore;
  logic [LAYERS-1:0] rule_mismatch;
  logic [LAYERS-1:0] rule_next;
  logic [LAYERS-1:0] rule_do_open;
  logic [LAYERS-1:0] rule_refuse;
  logic [LAYERS-1:0] rule_restored;
  logic [LAYERS-1:0] rule_restore_same;

  // Working values of the rules
  logic [SLOT_W-1:0] current;
  logic [SLOT_W-1:0] target;
  logic [SLOTS-1:0] target_hot;
  logic [SLOTS-1:0] jump_hot;
  logic [SLOTS-1:0] skipped;
  logic [SLOTS-1:0] join_hot;
  logic [SLOTS-1:0] join_skip;
  logic join_old;
  logic await_restored;  // the oldest awaiting slot is the restored jump slot
  logic opened_any;
  logic jump_new;  // the jump slot is the slot opened in this cycle
  logic restored_old;
  logic restored_new;
  event_id_t open_id;
  event_id_t restore_old_id;
  event_id_t restore_new_id;
  logic [LAYER_W-1:0] restore_old_opener;
  logic [LAYER_W-1:0] restore_new_opener;
  event_id_t oldest_await_id;
  logic leave;
  logic do_open;
  logic do_join;
  logic restore;
  logic mismatch;

  // ==========================================================================
  // FUNCTIONS
  // ==========================================================================
  function automatic logic [SLOT_W-1:0] index_of(input logic [SLOTS-1:0] hot);
    logic [SLOT_W-1:0] index;
    index = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (hot[slot]) begin
        index = index | SLOT_W'(slot);
      end
    end
    return index;
  endfunction

  // ==========================================================================
  // SLOTS AND RESTARTS
  // ==========================================================================
  // The slots are also held one-hot, so that the rules need no decoder at their start
  always_comb begin
    next_hot = next_hot_r;
    old_jump_hot = jump_hot_r;
    pending_hot = pending_hot_r;
    for (int layer = 0; layer < LAYERS; layer++) begin
      restart[layer] = rsp_nxt[layer].valid && rsp_nxt[layer].action != HDR_DUPLICATE;
    end
  end

  // ==========================================================================
  // LAYER TERMS
  // ==========================================================================
  // Everything here reads only the state at the start of the cycle, so all layers are
  // classified at once. The layer modules, the compare and some of the terms that count only
  // while the jump slot is provisional read a copy of the jump slot that is cleared when the
  // slot is released. That shares the jump slot's many loads between two registers, which
  // synthesis keeps apart because they differ once the slot is released.
  always_comb begin
    jump_start = jump_valid_r && !(|(i_released & pending_hot));
    jump_is_next = |(pending_hot & next_hot);
    window = since_open_r < SINCE_W'(STALE_WINDOW);
    guard = since_open_r < SINCE_W'(NEXT_GUARD);
    next_busy = |(next_hot & (i_busy | i_busy_pre));
    next_blocked = next_busy || !i_run;
    for (int slot = 0; slot < SLOTS; slot++) begin
      live_open[slot] = ~i_dead[slot] & ~i_done_pre[slot] & {LAYERS{i_busy_pre[slot]}};
    end
    for (int layer = 0; layer < LAYERS; layer++) begin
      live[layer] = i_req[layer].valid && !i_active_dead[layer];
      in_jump[layer] = |(layer_hot_r[layer] & old_jump_hot);
      dup_base[layer] = live[layer] && i_in_event_hdr[layer] && (i_enter_hit[layer]
          || |(i_agreed_hit[layer] & layer_hot_r[layer] & ~old_jump_hot));
      dup_in_jump[layer] = live[layer] && i_in_event_hdr[layer] && in_jump[layer];
      // Only a restore changes the agreed ID of a slot, that of the jump slot, so without one a
      // duplicate carries the agreed ID of the layer's slot or the ID that entered it
      dup_plain[layer] = live[layer] && i_in_event_hdr[layer] && (i_enter_hit[layer]
          || |(i_agreed_hit[layer] & layer_hot_r[layer]));
      awaits[layer] = |i_await[layer];
      awaits_jump[layer] = |(i_await[layer] & pending_hot);
      any_match[layer] = |i_match[layer];
      match_other[layer] = |(i_match[layer] & ~old_jump_hot);
      match_jump[layer] = |(i_oldest_match[layer] & old_jump_hot);
      await_jump[layer] = |(i_oldest_await[layer] & old_jump_hot);
      match_next[layer] = |(i_oldest_match[layer] & next_hot);
      match_other_next[layer] = |(i_oldest_match_other[layer] & next_hot);
      await_next[layer] = |(i_oldest_await[layer] & next_hot);
      opener_in_jump[layer] = jump_opener_r == LAYER_W'(layer) && in_jump[layer];
      leave_slot[layer] = layer_hot_r[layer] & {SLOTS{i_req[layer].valid && i_in_event_hdr[layer]}};
    end
  end

  // ==========================================================================
  // EARLIER LAYERS
  // ==========================================================================
  // Each layer is decided as if no event had opened yet, and only the facts of the earlier
  // layers pass on: a restore, the last writer of the expected ID, the jump slot taken by an
  // entry, and the slots closed. Each fact of an earlier layer enters a layer's decision as the
  // last select, so the pass from one layer to the next stays short. The last refusal is handed
  // on only for the count of refused IDs.
  always_comb begin
    jump_live = jump_start;
    closed = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      was_restored[layer] = 1'b0;
      was_same[layer] = 1'b0;
      was_behind[layer] = 1'b0;
      was_expected[layer] = i_expected_hit[layer];
      was_refused[layer] = i_refused_hit[layer];
    end

    for (int layer = 0; layer < LAYERS; layer++) begin
      restored = was_restored[layer];
      restore_same = was_same[layer];
      restore_behind = was_behind[layer];
      expected_now = was_expected[layer];

      // Rules 1 to 4. A restore ends the provisional jump slot, so a layer after it cannot
      // restore or end the slot again, and both are decided as if no layer had restored.
      first_dup[layer] = dup_plain[layer];
      first_join[layer] = live[layer] && !first_dup[layer] && any_match[layer];
      pre_restore[layer] = live[layer] && !first_dup[layer] && !first_join[layer] && jump_live
          && awaits_jump[layer] && i_jump_hit[layer];
      pre_dup[layer] = restored ? dup_base[layer] || dup_in_jump[layer] && restore_same
          : dup_plain[layer];
      pre_join[layer] = live[layer] && !pre_dup[layer] && (restored
          ? match_other[layer] || awaits_jump[layer] && restore_same : any_match[layer]);
      pre_stale[layer] = (restored && opener_in_jump[layer] ? restore_same : i_last_id_hit[layer])
          || (restored ? restore_behind : i_behind_hit[layer]) && window;
      pre_reach[layer] = live[layer] && !pre_dup[layer] && !pre_join[layer] && !pre_restore[layer]
          && !pre_stale[layer];

      // Rules 5 to 7
      pre_next[layer] = expected_now && !(awaits[layer] && guard);
      pre_do_open[layer] = pre_reach[layer] && (pre_next[layer] || !awaits[layer]);
      pre_mismatch[layer] = pre_reach[layer] && !pre_next[layer] && awaits[layer];
      pre_jump[layer] = pre_reach[layer] && !pre_next[layer] && !awaits[layer];

      // Opening or refusal
      hit_now = i_agreed_hit[layer];
      if (restored) begin
        hit_now = (hit_now & ~pending_hot) | (pending_hot & {SLOTS{restore_same}});
      end
      open_id_hit = 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        open_id_hit = open_id_hit || hit_now[slot] && |(live_open[slot] & ~closed[slot]);
      end
      // While the next slot is free, a refusal ahead of the opening repeats the last refused
      // ID and leaves it as it was, so the rule compares with the ID at the start of the cycle
      pre_repeat[layer] = i_refused_hit[layer] && !open_id_hit;
      pre_refuse[layer] = pre_do_open[layer] && (next_blocked || pre_repeat[layer]);
      pre_open[layer] = pre_do_open[layer] && !(next_blocked || pre_repeat[layer]);
      pre_write[layer] = pre_restore[layer] || pre_do_open[layer];

      // Facts for the later layers
      first_mismatch[layer] = live[layer] && !first_dup[layer] && !first_join[layer]
          && !pre_restore[layer] && !(i_last_id_hit[layer] || i_behind_hit[layer] && window)
          && !pre_next[layer] && awaits[layer];
      pre_take_jump[layer] = pre_restore[layer] || first_mismatch[layer] && await_jump[layer]
          || first_join[layer] && match_jump[layer];
      pre_close[layer] = '0;
      if (i_req[layer].valid && i_in_event_hdr[layer] && (i_active_dead[layer] || !pre_dup[layer]))
      begin
        pre_close[layer] = leave_slot[layer];
      end
      if (pre_join[layer]) begin
        pre_close[layer] = pre_close[layer] | (restored ? (match_other[layer]
            ? i_skip_match_other[layer] : awaits_jump[layer] && restore_same
            ? i_skip_old_jump[layer] : i_skip_next[layer])
            : any_match[layer] ? i_skip_match[layer] : i_skip_next[layer]);
      end
      if (pre_reach[layer] && pre_next[layer]) begin
        pre_close[layer] = pre_close[layer] | i_await[layer];
      end

      // Hand the facts on
      for (int later = layer + 1; later < LAYERS; later++) begin
        if (pre_restore[layer]) begin
          was_restored[later] = 1'b1;
          was_same[later] = i_pair_same[later][layer];
          was_behind[later] = i_pair_behind[later][layer];
        end
        if (pre_write[layer]) begin
          was_expected[later] = i_pair_next[later][layer];
        end
        if (pre_refuse[layer]) begin
          was_refused[later] = i_pair_same[later][layer];
        end
      end
      jump_live = jump_live && !pre_take_jump[layer];
      for (int slot = 0; slot < SLOTS; slot++) begin
        closed[slot][layer] = pre_close[layer][slot];
      end
    end
    jump_live_end = jump_live;
  end

  // ==========================================================================
  // OPENING
  // ==========================================================================
  // The first layer that would open does open. The decisions of the layers up to it stand,
  // and the layers after it are decided again with the new event in place.
  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      open_before[layer] = 1'b0;
      for (int earlier = 0; earlier < layer; earlier++) begin
        open_before[layer] = open_before[layer] || pre_open[earlier];
      end
      taken_restore[layer] = pre_restore[layer] && !open_before[layer];
      taken_refuse[layer] = pre_refuse[layer] && !open_before[layer];
      taken_open[layer] = pre_open[layer] && !open_before[layer];
    end
  end

  // ==========================================================================
  // AFTER THE OPENING
  // ==========================================================================
  // Every later layer awaits the new event and is past the guard, so rule 5 never applies.
  // Only the first entry into a new jump slot can restore it, and after that entry the slot
  // stays as it is for the rest of the cycle.
  // These decisions count only where an earlier layer opened. The layer just ahead then either
  // opened or came after the opening, so its restore or refusal is left out of them, which
  // keeps its pass through the rules off the later layers.
  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      post_restored[layer] = 1'b0;
      post_same[layer] = 1'b0;
      post_open_same[layer] = 1'b0;
      post_open_behind[layer] = 1'b0;
      post_jump_new[layer] = 1'b0;
      post_jump_hit[layer] = i_expected_hit[layer];
      for (int earlier = 0; earlier < layer; earlier++) begin
        if (taken_restore[earlier] && earlier < layer - 1) begin
          post_restored[layer] = 1'b1;
          post_same[layer] = i_pair_same[layer][earlier];
        end
        if ((taken_restore[earlier] || taken_refuse[earlier]) && earlier < layer - 1) begin
          post_jump_hit[layer] = i_pair_next[layer][earlier];
        end
        if (taken_open[earlier]) begin
          post_open_same[layer] = i_pair_same[layer][earlier];
          post_open_behind[layer] = i_pair_behind[layer][earlier];
          post_jump_new[layer] = pre_jump[earlier];
        end
      end

      post_dup[layer] = post_restored[layer]
          ? dup_base[layer] || dup_in_jump[layer] && post_same[layer] : dup_plain[layer];
      post_join_old[layer] = post_restored[layer]
          ? match_other[layer] || awaits_jump[layer] && post_same[layer] : any_match[layer];
      post_last_hit[layer] = post_restored[layer] && opener_in_jump[layer]
          ? post_same[layer] : i_last_id_hit[layer];

      // Decision before any entry into the new slot
      post_join_first[layer] = live[layer] && !post_dup[layer]
          && (post_join_old[layer] || post_open_same[layer]);
      post_restore_first[layer] = live[layer] && !post_dup[layer] && !post_join_first[layer]
          && post_jump_new[layer] && post_jump_hit[layer];
      post_mismatch_first[layer] = live[layer] && !post_dup[layer] && !post_join_first[layer]
          && !post_restore_first[layer] && !post_last_hit[layer] && !post_open_behind[layer];
      if (post_restored[layer]) begin
        join_next = match_other[layer] ? match_other_next[layer]
            : awaits_jump[layer] && post_same[layer] ? jump_is_next : 1'b1;
      end else begin
        join_next = any_match[layer] ? match_next[layer] : 1'b1;
      end
      post_enter_new[layer] = open_before[layer] && post_jump_new[layer]
          && (post_restore_first[layer] || post_join_first[layer] && join_next
          || post_mismatch_first[layer] && (awaits[layer] ? await_next[layer] : 1'b1));
    end

    for (int layer = 0; layer < LAYERS; layer++) begin
      post_entered[layer] = 1'b0;
      for (int earlier = 0; earlier < layer; earlier++) begin
        post_entered[layer] = post_entered[layer] || post_enter_new[earlier];
      end
      taken_restore_new[layer] = post_enter_new[layer] && !post_entered[layer]
          && post_restore_first[layer];
    end

    for (int layer = 0; layer < LAYERS; layer++) begin
      new_same   = post_open_same[layer];
      new_behind = post_open_behind[layer];
      for (int earlier = 0; earlier < layer; earlier++) begin
        if (taken_restore_new[earlier]) begin
          new_same   = i_pair_same[layer][earlier];
          new_behind = i_pair_behind[layer][earlier];
        end
      end
      post_join[layer] = live[layer] && !post_dup[layer] && (post_join_old[layer] || new_same);
      post_restore[layer] = post_restore_first[layer] && !post_entered[layer];
      post_mismatch[layer] = live[layer] && !post_dup[layer] && !post_join[layer]
          && !post_restore[layer] && !post_last_hit[layer] && !new_behind;
    end
  end

  // ==========================================================================
  // DECISIONS
  // ==========================================================================
  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (open_before[layer]) begin
        rule_dup[layer] = post_dup[layer];
        rule_join[layer] = post_join[layer];
        rule_restore[layer] = post_restore[layer];
        rule_mismatch[layer] = post_mismatch[layer];
        rule_next[layer] = 1'b0;
        rule_do_open[layer] = 1'b0;
        rule_refuse[layer] = 1'b0;
        rule_restore_same[layer] = post_same[layer];
        rule_restored[layer] = post_restored[layer];
      end else begin
        rule_dup[layer] = pre_dup[layer];
        rule_join[layer] = pre_join[layer];
        rule_restore[layer] = pre_restore[layer];
        rule_mismatch[layer] = pre_mismatch[layer];
        rule_next[layer] = pre_reach[layer] && pre_next[layer];
        rule_do_open[layer] = pre_do_open[layer];
        rule_refuse[layer] = pre_refuse[layer];
        rule_restore_same[layer] = was_same[layer];
        rule_restored[layer] = was_restored[layer];
      end
    end
  end

  // ==========================================================================
  // REFUSED IDS
  // ==========================================================================
  // A refusal of the last refused ID counts no second time, whatever refuses it, also where an
  // earlier layer of the same cycle left that ID. Refusals take place only ahead of the opening,
  // so the facts handed on before it hold.
  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      refused_new[layer] = rule_refuse[layer] && !was_refused[layer];
    end
  end

  // ==========================================================================
  // OPENING AND RESTORES
  // ==========================================================================
  // At most one layer opens and at most one restores each jump slot, so their IDs and layers
  // are picked from the decisions at once rather than handed along the layers
  always_comb begin
    opened_any = |taken_open;
    jump_new = |(taken_open & pre_jump);
    open_from = taken_open;
    restore_old_from = taken_restore;
    open_id = '0;
    restore_old_id = '0;
    restore_new_id = '0;
    open_layer = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      restore_new_hot[layer] = post_restore[layer] && open_before[layer];
      restored_new_in[layer] = 1'b0;
      for (int earlier = 0; earlier < layer; earlier++) begin
        restored_new_in[layer] = restored_new_in[layer] || restore_new_hot[earlier];
      end
      if (taken_open[layer]) begin
        open_id = open_id | i_req[layer].id;
        open_layer = open_layer | LAYER_W'(layer);
      end
      if (taken_restore[layer]) begin
        restore_old_id = restore_old_id | i_req[layer].id;
      end
      if (restore_new_hot[layer]) begin
        restore_new_id = restore_new_id | i_req[layer].id;
      end
    end
    restore_new_from = restore_new_hot;
    restored_old = |taken_restore;

    // A jump keeps the expected ID as the layers ahead of it left it, and those layers are
    // decided before any opening
    write_before = '0;
    jump_expected_from = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (taken_open[layer] && pre_jump[layer]) begin
        jump_expected_from = write_before;
      end
      if (pre_write[layer]) begin
        write_before = LAYERS'(1) << layer;
      end
    end
    jump_expected_open = expected_r;
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (jump_expected_from[layer]) begin
        jump_expected_open = i_req[layer].id + 1'b1;
      end
    end
    restored_new = |restore_new_hot;
    restore_old_opener = jump_opener_r;
    restore_new_opener = open_layer;
  end

  // ==========================================================================
  // HEADER RULES
  // ==========================================================================
  // One layer after the other, with the decisions made above. Release, trailers, flush,
  // deadlines and reports act first in the slot table, so they stay off these rules.
  always_comb begin
    expected_nxt = expected_r;
    expected_valid_nxt = expected_valid_r;
    last_open_id_nxt = last_open_id_r;
    since_open_nxt = (&since_open_r) ? since_open_r : since_open_r + 1'b1;
    refused_id_nxt = refused_id_r;
    refused_valid_nxt = refused_valid_r;
    jump_slot_nxt = jump_slot_r;
    jump_hot_nxt = jump_hot_r;
    jump_opener_nxt = jump_opener_r;
    jump_expected_nxt = jump_expected_r;
    next_slot_nxt = next_slot_r;
    next_hot_nxt = next_hot_r;
    agreed_nxt = agreed_r;

    in_event_nxt = i_in_event_pre;
    layer_slot_nxt = layer_slot_r;
    layer_hot_nxt = layer_hot_r;
    enter_id_nxt = enter_id_r;
    last_id_nxt = last_id_r;
    last_id_valid_nxt = last_id_valid_r;

    opened = '0;
    open_jump = 1'b0;
    done_set = '0;
    joined_set = '0;
    marked_set = '0;
    link_error_set = '0;
    mismatch_set = '0;
    jump_clear = '0;

    rsp_nxt = '0;
    layer_strobe = '0;
    event_strobe = '0;

    // Values written in this cycle
    expected_from = '0;
    behind_from = '0;
    refused_from = '0;
    last_id_from = '0;
    last_id_await = '0;
    entered = '0;

    for (int layer = 0; layer < LAYERS; layer++) begin
      current = layer_slot_r[layer];
      target = '0;
      target_hot = '0;
      oldest_await_id = '0;
      skipped = '0;
      leave = 1'b0;
      do_open = 1'b0;
      do_join = 1'b0;
      restore = 1'b0;
      mismatch = 1'b0;

      jump_hot = post_jump_new[layer] ? next_hot : old_jump_hot;
      join_old = rule_restored[layer] && awaits_jump[layer] && rule_restore_same[layer];
      await_restored = rule_restored[layer] && await_jump[layer];
      if (rule_restored[layer]) begin
        join_hot = match_other[layer] ? i_oldest_match_other[layer]
            : join_old ? pending_hot : next_hot;
        join_skip = match_other[layer] ? i_skip_match_other[layer]
            : join_old ? i_skip_old_jump[layer] : i_skip_next[layer];
      end else begin
        join_hot  = any_match[layer] ? i_oldest_match[layer] : next_hot;
        join_skip = any_match[layer] ? i_skip_match[layer] : i_skip_next[layer];
      end

      if (i_req[layer].valid) begin
        // Dead layer and inside an event
        if (i_active_dead[layer]) begin
          layer_strobe[layer][CLS_DEAD_HEADER] = 1'b1;
          rsp_nxt[layer] = '{valid: 1'b1, action: HDR_DROP, slot: '0};
          leave = i_in_event_hdr[layer];
        end else if (rule_dup[layer]) begin
          layer_strobe[layer][CLS_DUP_HEADER] = 1'b1;
          rsp_nxt[layer] = '{valid: 1'b1, action: HDR_DUPLICATE, slot: current};
        end else begin
          leave = i_in_event_hdr[layer];
        end
        if (leave) begin
          for (int slot = 0; slot < SLOTS; slot++) begin
            if (layer_hot_r[layer][slot]) begin
              done_set[slot][layer] = 1'b1;
              link_error_set[slot]  = 1'b1;
            end
          end
          in_event_nxt[layer] = 1'b0;
        end

        // Join, restore, corrupted, next, jump, stale
        if (rule_join[layer]) begin
          target_hot = join_hot;
          skipped = join_skip;
          for (int slot = 0; slot < SLOTS; slot++) begin
            if (skipped[slot]) begin
              done_set[slot][layer] = 1'b1;
              layer_strobe[layer][CLS_SKIPPED] = 1'b1;
            end
          end
          do_join = 1'b1;
        end else if (rule_restore[layer]) begin
          target_hot = jump_hot;
          restore = 1'b1;
          do_join = 1'b1;
        end else if (rule_mismatch[layer]) begin
          target_hot = awaits[layer] ? i_oldest_await[layer] : next_hot;
          mismatch = 1'b1;
          do_join = 1'b1;
        end else if (rule_do_open[layer]) begin
          if (rule_next[layer]) begin
            for (int slot = 0; slot < SLOTS; slot++) begin
              if (i_await[layer][slot]) begin
                done_set[slot][layer] = 1'b1;
                layer_strobe[layer][CLS_SKIPPED] = 1'b1;
              end
            end
          end
          do_open = 1'b1;
        end else if (live[layer] && !rule_dup[layer]) begin
          layer_strobe[layer][CLS_STALE_HEADER] = 1'b1;
          rsp_nxt[layer] = '{valid: 1'b1, action: HDR_DROP, slot: '0};
        end

        // Restore of the jump slot
        if (restore) begin
          expected_nxt = i_req[layer].id + 1'b1;
          expected_from = LAYERS'(1) << layer;
          last_open_id_nxt = i_req[layer].id;
          behind_from = LAYERS'(1) << layer;
        end

        // Opening or refusal. A slot released in this cycle is still busy for an opening, so a
        // slot is free for at least one cycle between two events. The opening is taken from
        // the decisions as they stand ahead of the rules of this layer.
        if (do_open && rule_refuse[layer]) begin
          layer_strobe[layer][CLS_REFUSED_HEADER] = 1'b1;
          rsp_nxt[layer] = '{valid: 1'b1, action: HDR_DROP, slot: '0};
          refused_id_nxt = i_req[layer].id;
          refused_from = LAYERS'(1) << layer;
          refused_valid_nxt = 1'b1;
        end
        if (taken_open[layer]) begin
          target_hot = next_hot;
          for (int slot = 0; slot < SLOTS; slot++) begin
            if (next_hot[slot]) begin
              done_set[slot] = '0;
              joined_set[slot] = '0;
              marked_set[slot] = '0;
              link_error_set[slot] = 1'b0;
              mismatch_set[slot] = 1'b0;
              opened[slot] = 1'b1;
            end
          end
          open_jump = pre_jump[layer];
          if (pre_jump[layer]) begin
            jump_slot_nxt = next_slot_nxt;
            jump_hot_nxt = next_hot_nxt;
            jump_opener_nxt = LAYER_W'(layer);
            jump_expected_nxt = jump_expected_open;
          end
          next_slot_nxt = next_slot_nxt + 1'b1;
          next_hot_nxt = {next_hot_nxt[SLOTS-2:0], next_hot_nxt[SLOTS-1]};

          last_open_id_nxt = i_req[layer].id;
          behind_from = LAYERS'(1) << layer;
          since_open_nxt = SINCE_W'(1);
          event_strobe[EV_ACCEPTED] = 1'b1;
          event_strobe[EV_ID_JUMP] = pre_jump[layer];
          do_join = 1'b1;
        end
        if (do_open) begin
          expected_nxt = i_req[layer].id + 1'b1;
          expected_from = LAYERS'(1) << layer;
          expected_valid_nxt = 1'b1;
        end

        // Entering a slot
        if (do_join) begin
          target = index_of(target_hot);
          last_id_from[layer] = '0;
          last_id_await[layer] = 1'b0;
          if (!mismatch) begin
            last_id_from[layer] = LAYERS'(1) << layer;
          end else if (awaits[layer] && !await_restored) begin
            last_id_await[layer] = 1'b1;
          end else if (awaits[layer]) begin
            last_id_from[layer] = restore_old_from;
          end else begin
            last_id_from[layer] = restored_new_in[layer] ? restore_new_from : open_from;
          end
          if (awaits[layer]) begin
            oldest_await_id = await_restored ? restore_old_id : i_await_id[layer];
          end else begin
            oldest_await_id = restored_new_in[layer] ? restore_new_id : open_id;
          end
          entered[layer] = 1'b1;
          for (int slot = 0; slot < SLOTS; slot++) begin
            if (target_hot[slot]) begin
              joined_set[slot][layer] = 1'b1;
              if (mismatch) begin
                marked_set[slot][layer] = 1'b1;
                mismatch_set[slot] = 1'b1;
              end
            end
          end
          in_event_nxt[layer] = 1'b1;
          layer_slot_nxt[layer] = target;
          layer_hot_nxt[layer] = target_hot;
          enter_id_nxt[layer] = i_req[layer].id;
          // Every entry but a corrupted one carries the agreed ID of the slot it enters
          last_id_nxt[layer] = mismatch ? oldest_await_id : i_req[layer].id;
          last_id_valid_nxt[layer] = 1'b1;
          if (mismatch) begin
            layer_strobe[layer][CLS_ID_MISMATCH] = 1'b1;
          end
          rsp_nxt[layer] = '{valid: 1'b1, action: HDR_ENTER, slot: target};
        end
      end
    end

    // A restore writes the last ID of the layer that opened the jump slot, unless that layer
    // entered another slot in this cycle. A layer that opens a jump enters it, and only a later
    // layer can restore it. A layer that ends an older jump slot takes it, so no later layer
    // restores that slot. The restores of a new slot are taken from the later layers alone, to
    // keep the restore flag's fan-out to the agreed IDs off the last IDs.
    for (int layer = 0; layer < LAYERS; layer++) begin
      restored_new_later = 1'b0;
      for (int later = layer + 1; later < LAYERS; later++) begin
        restored_new_later = restored_new_later || restore_new_hot[later];
      end
      if (restored_old && LAYER_W'(layer) == restore_old_opener) begin
        layer_strobe[layer][CLS_ID_MISMATCH] = 1'b1;
        if (in_jump[layer] && !entered[layer]) begin
          last_id_nxt[layer]   = restore_old_id;
          last_id_from[layer]  = restore_old_from;
          last_id_await[layer] = 1'b0;
        end
      end
      if (taken_open[layer] && restored_new_later) begin
        layer_strobe[layer][CLS_ID_MISMATCH] = 1'b1;
        last_id_nxt[layer] = restore_new_id;
        last_id_from[layer] = restore_new_from;
        last_id_await[layer] = 1'b0;
      end
    end

    // A jump stays provisional until a second layer joins. The first entry into a new jump slot
    // is found with the decisions after the opening, and the end of an older one with those
    // ahead of it.
    jump_valid_nxt = opened_any ? jump_new && !(|post_enter_new) : jump_live_end;
    pending_hot_nxt = jump_new ? next_hot : pending_hot & ~i_released;

    // Restores and the opening write their agreed IDs after the chain. A restore of the new slot
    // picks its ID once, ahead of the select of the slot. The next slot takes that ID whenever it
    // is free, opened or not, because no rule reads the agreed ID of a free slot, and so the
    // opening does not select the ID bits.
    agreed_open = restored_new ? restore_new_id : open_id;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (restored_old && old_jump_hot[slot]) begin
        agreed_nxt[slot] = restore_old_id;
        mismatch_set[slot] = 1'b1;
        jump_clear[slot] = 1'b1;
        marked_set[slot][restore_old_opener] = 1'b1;
      end
      if (next_hot[slot] && !next_busy) begin
        agreed_nxt[slot] = agreed_open;
      end
      if (restored_new && next_hot[slot]) begin
        mismatch_set[slot] = 1'b1;
        jump_clear[slot] = 1'b1;
        marked_set[slot][restore_new_opener] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // STATE
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expected_r <= '0;
      expected_valid_r <= 1'b0;
      last_open_id_r <= '0;
      since_open_r <= '1;
      refused_id_r <= '0;
      refused_valid_r <= 1'b0;
      jump_valid_r <= 1'b0;
      jump_slot_r <= '0;
      jump_hot_r <= SLOTS'(1);
      pending_hot_r <= '0;
      jump_opener_r <= '0;
      jump_expected_r <= '0;
      next_slot_r <= '0;
      next_hot_r <= SLOTS'(1);
      agreed_r <= '0;
      in_event_r <= '0;
      layer_slot_r <= '0;
      layer_hot_r <= {LAYERS{SLOTS'(1)}};
      enter_id_r <= '0;
      last_id_r <= '0;
      last_id_valid_r <= '0;
      rsp_r <= '0;
    end else begin
      expected_r <= expected_nxt;
      expected_valid_r <= expected_valid_nxt;
      last_open_id_r <= last_open_id_nxt;
      since_open_r <= since_open_nxt;
      refused_id_r <= refused_id_nxt;
      refused_valid_r <= refused_valid_nxt;
      jump_valid_r <= jump_valid_nxt;
      jump_slot_r <= jump_slot_nxt;
      jump_hot_r <= jump_hot_nxt;
      pending_hot_r <= pending_hot_nxt;
      jump_opener_r <= jump_opener_nxt;
      jump_expected_r <= jump_expected_nxt;
      next_slot_r <= next_slot_nxt;
      next_hot_r <= next_hot_nxt;
      agreed_r <= agreed_nxt;
      in_event_r <= in_event_nxt;
      layer_slot_r <= layer_slot_nxt;
      layer_hot_r <= layer_hot_nxt;
      enter_id_r <= enter_id_nxt;
      last_id_r <= last_id_nxt;
      last_id_valid_r <= last_id_valid_nxt;
      rsp_r <= rsp_nxt;
    end
  end

  // ==========================================================================
  // OUTPUTS
  // ==========================================================================
  assign o_layer_hot = layer_hot_r;
  assign o_in_event = in_event_r;
  assign o_restart = restart;

  assign o_opened = opened;
  assign o_open_jump = open_jump;
  assign o_done_set = done_set;
  assign o_joined_set = joined_set;
  assign o_marked_set = marked_set;
  assign o_link_error_set = link_error_set;
  assign o_mismatch_set = mismatch_set;
  assign o_jump_clear = jump_clear;
  assign o_agreed = agreed_r;
  assign o_next_slot = next_slot_r;

  assign o_expected = expected_r;
  assign o_last_open_id = last_open_id_r;
  assign o_refused_id = refused_id_r;
  assign o_jump_expected = jump_expected_r;
  assign o_last_id = last_id_r;
  assign o_enter_id = enter_id_r;
  assign o_expected_valid_nxt = expected_valid_nxt;
  assign o_refused_valid_nxt = refused_valid_nxt;
  assign o_last_id_valid_nxt = last_id_valid_nxt;
  assign o_expected_from = expected_from;
  assign o_behind_from = behind_from;
  assign o_refused_from = refused_from;
  assign o_open_from = open_from;
  assign o_restore_old_from = restore_old_from;
  assign o_restore_new_from = restore_new_from;
  assign o_jump_expected_from = jump_expected_from;
  assign o_last_id_from = last_id_from;
  assign o_last_id_await = last_id_await;
  assign o_entered = entered;
  assign o_opened_any = opened_any;
  assign o_restored_old = restored_old;
  assign o_restored_new = restored_new;
  assign o_jump_new = jump_new;
  assign o_next_hot = next_hot;
  assign o_old_jump_hot = pending_hot;

  assign o_rsp = rsp_r;
  assign o_layer_strobe = layer_strobe;
  assign o_event_strobe = event_strobe;
  assign o_refused_count = REFUSALS_W'($countones(refused_new));

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // An event opens only into a free slot, never twice in a cycle, and follows the ring
  a_open_free :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) |opened |-> $onehot(
      opened
  ) && (opened & i_busy) == '0);

  a_open_follows_ring :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) |opened |-> opened[next_slot_r]);

  a_jump_busy :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) jump_valid_r |-> i_busy[jump_slot_r]);

  // The copy of the jump slot holds it while it is provisional, and is otherwise the jump slot
  // or zero
  a_pending_hot :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) (pending_hot_r == '0 || pending_hot_r == jump_hot_r) &&
      (!jump_valid_r || pending_hot_r == jump_hot_r));

  // The one-hot slots follow their indices
  a_hot_slots :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) next_hot_r == SLOTS'(1) << next_slot_r && jump_hot_r == SLOTS'(1) << jump_slot_r);

  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_layer_checks
    a_hot_layer_slot :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) layer_hot_r[layer] == SLOTS'(1) << layer_slot_r[layer]);
  end

  // A refused ID counts only with a refused header on its layer
  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_refused_checks
    a_refused_counted :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) refused_new[layer] |-> layer_strobe[layer][CLS_REFUSED_HEADER]);
  end

  // The header rules take a pending jump slot as the newest busy slot
  a_jump_newest :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) jump_valid_r |-> next_slot_r == jump_slot_r + 1'b1);
`endif

endmodule
