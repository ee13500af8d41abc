// Event slot manager: header decisions, slot table, deadlines and flush.
module eam_evt_mgr
  import eam_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    // Configuration
    input  snapshot_t                                   i_active,
    input  logic                                        i_run,
    input  logic                                        i_flush,
    // Layer links
    input  hdr_req_t       [    LAYERS-1:0]             i_hdr_req,
    output hdr_rsp_t       [    LAYERS-1:0]             o_hdr_rsp,
    input  layer_close_t   [    LAYERS-1:0]             i_close,
    output logic           [    LAYERS-1:0]             o_layer_abort,
    // Stage reports and release
    input  stage_report_t  [    LAYERS+2:0]             i_report,
    input  logic                                        i_release_valid,
    input  logic           [    SLOT_W-1:0]             i_release_slot,
    input  logic                                        i_out_start_valid,
    input  logic           [    SLOT_W-1:0]             i_out_start_slot,
    // Slot table
    output snapshot_t      [     SLOTS-1:0]             o_snapshot,
    output slot_status_t   [     SLOTS-1:0]             o_slot_status,
    output logic           [     SLOTS-1:0]             o_slot_busy,
    output logic           [     SLOTS-1:0]             o_input_closed,
    output logic           [     SLOTS-1:0][LAYERS-1:0] o_joined,
    output logic           [     SLOTS-1:0]             o_abort_enc,
    output logic           [     SLOTS-1:0]             o_abort_comb,
    output logic           [     SLOTS-1:0]             o_abort_dup,
    output logic           [     SLOTS-1:0]             o_flushed,
    output logic           [     SLOTS-1:0]             o_due,
    // Counters
    output layer_strobes_t [    LAYERS-1:0]             o_layer_strobe,
    output logic           [EV_STROBES-1:0]             o_event_strobe,
    output logic           [          15:0]             o_hwm_slots,
    output logic           [          15:0]             o_hwm_latency
);

  localparam int REPORTERS = LAYERS + 3;
  localparam int REP_ENC = LAYERS;
  localparam int REP_COMB = LAYERS + 1;
  localparam int REP_DUP = LAYERS + 2;

  localparam int STALE_WINDOW = EVENT_PERIOD;  // cycles a new opening makes older IDs stale
  localparam int NEXT_GUARD = 100;  // cycles a new opening holds the next ID back
  localparam int STALE_DEPTH = 8;  // IDs behind the last opening that are stale
  localparam int SINCE_W = 8;
  localparam int AGE_W = 16;
  localparam int HWM_W = 16;

  localparam logic [STATUS_W-1:0] DEADLINE_BITS = STATUS_W'((1 << ST_ENC_DEADLINE)
      | (1 << ST_COMB_DEADLINE) | (1 << ST_DUP_DEADLINE));

  // Headers are decided in the third cycle and answered from a register in the fourth.
  if (HDR_LATENCY != 3) begin : g_latency_check
    $error("eam_evt_mgr decides headers with a fixed latency of 3 cycles");
  end

  // ==========================================================================
  // SIGNALS
  // ==========================================================================
  typedef logic [EVENT_ID_W-1:0] event_id_t;

  // Input pipeline
  hdr_req_t [LAYERS-1:0] req_s1_r;
  layer_close_t [LAYERS-1:0] close_s1_r;
  snapshot_t active_s1_r;
  logic run_s1_r;
  logic flush_s1_r;
  logic out_start_s1_r;
  logic [SLOT_W-1:0] out_start_slot_s1_r;
  stage_report_t [REPORTERS-1:0] report_r;
  logic release_valid_r;
  logic [SLOT_W-1:0] release_slot_r;

  hdr_req_t [LAYERS-1:0] req_s2_r;
  layer_close_t [LAYERS-1:0] close_s2_r;
  snapshot_t active_s2_r;
  logic run_s2_r;
  logic flush_s2_r;
  logic out_start_s2_r;
  logic [SLOT_W-1:0] out_start_slot_s2_r;

  // Header against an earlier header of the same cycle
  logic [LAYERS-1:0][LAYERS-1:0] pair_same_nxt;
  logic [LAYERS-1:0][LAYERS-1:0] pair_next_nxt;
  logic [LAYERS-1:0][LAYERS-1:0] pair_behind_nxt;
  logic [LAYERS-1:0][LAYERS-1:0] pair_same_r;
  logic [LAYERS-1:0][LAYERS-1:0] pair_next_r;
  logic [LAYERS-1:0][LAYERS-1:0] pair_behind_r;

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

  // ID state
  event_id_t expected_r, expected_nxt;
  logic expected_valid_r, expected_valid_nxt;
  event_id_t last_open_id_r, last_open_id_nxt;
  logic [SINCE_W-1:0] since_open_r, since_open_nxt;
  event_id_t refused_id_r, refused_id_nxt;
  logic refused_valid_r, refused_valid_nxt;
  logic jump_valid_r, jump_valid_nxt;
  logic [SLOT_W-1:0] jump_slot_r, jump_slot_nxt;
  logic [LAYER_W-1:0] jump_opener_r, jump_opener_nxt;
  event_id_t jump_expected_r, jump_expected_nxt;
  logic [SLOT_W-1:0] next_slot_r, next_slot_nxt;
  logic [SLOT_W-1:0] oldest_slot_r, oldest_slot_nxt;

  // Layer state
  logic [LAYERS-1:0] in_event_r, in_event_nxt;
  logic [LAYERS-1:0][SLOT_W-1:0] layer_slot_r, layer_slot_nxt;
  event_id_t [LAYERS-1:0] enter_id_r, enter_id_nxt;
  event_id_t [LAYERS-1:0] last_id_r, last_id_nxt;
  logic [LAYERS-1:0] last_id_valid_r, last_id_valid_nxt;

  // Slot table
  logic [SLOTS-1:0] busy_r, busy_nxt;
  event_id_t [SLOTS-1:0] agreed_r, agreed_nxt;
  logic [SLOTS-1:0][AGE_W-1:0] age_r, age_nxt;
  snapshot_t [SLOTS-1:0] snapshot_r, snapshot_nxt;
  logic [SLOTS-1:0][LAYERS-1:0] joined_r, joined_nxt;
  logic [SLOTS-1:0][LAYERS-1:0] done_r, done_nxt;  // left or skipped
  logic [SLOTS-1:0][LAYERS-1:0] good_r, good_nxt;  // left by a good trailer
  logic [SLOTS-1:0][LAYERS-1:0] marked_r, marked_nxt;  // made invalid after joining
  logic [SLOTS-1:0][STATUS_W-1:0] status_r, status_nxt;
  logic [SLOTS-1:0][ROAD_COUNT_W-1:0] roads_r, roads_nxt;
  logic [SLOTS-1:0][COMB_COUNT_W-1:0] combs_r, combs_nxt;
  logic [SLOTS-1:0] enc_done_r, enc_done_nxt;
  logic [SLOTS-1:0] comb_done_r, comb_done_nxt;
  logic [SLOTS-1:0] dup_done_r, dup_done_nxt;
  logic [SLOTS-1:0] flushed_r, flushed_nxt;
  logic [SLOTS-1:0] started_r, started_nxt;  // output has presented its first beat
  logic [SLOTS-1:0] input_closed_r, input_closed_nxt;
  logic [SLOTS-1:0] input_due_r, input_due_nxt;  // age has reached the input deadline

  // Headers decided in the last cycles that were not duplicates, newest in bit 1
  logic [LAYERS-1:0][CLOSE_FRAMES-1:1] restart_r, restart_nxt;

  // Registered outputs
  hdr_rsp_t [LAYERS-1:0] rsp_r, rsp_nxt;
  logic [LAYERS-1:0] layer_abort_r, layer_abort_nxt;
  layer_strobes_t [LAYERS-1:0] layer_strobe_r, layer_strobe_nxt;
  logic [EV_STROBES-1:0] event_strobe_r, event_strobe_nxt;
  logic [SLOTS-1:0] due_r, due_nxt;
  logic [SLOTS-1:0] abort_enc_r, abort_enc_nxt;
  logic [SLOTS-1:0] abort_comb_r, abort_comb_nxt;
  logic [SLOTS-1:0] abort_dup_r, abort_dup_nxt;
  logic [HWM_W-1:0] hwm_latency_r, hwm_latency_nxt;

  // Header decision, working values
  logic [LAYERS-1:0][SLOTS-1:0] agreed_hit;
  logic [LAYERS-1:0] expected_hit;
  logic [LAYERS-1:0] behind_hit;
  logic [LAYERS-1:0] refused_hit;
  logic [LAYERS-1:0] last_id_hit;
  logic [LAYERS-1:0] jump_hit;
  logic window;
  logic guard;
  logic [SLOTS-1:0][SLOTS-1:0] ahead;  // ahead[s][t]: slot t is older than slot s
  logic [SLOTS-1:0] opened;
  logic [SLOTS-1:0] open_events;
  logic [SLOT_W-1:0] current;
  logic [SLOT_W-1:0] target;
  logic [SLOTS-1:0] target_hot;
  logic [SLOTS-1:0] next_hot;
  logic [SLOTS-1:0] old_jump_hot;  // jump slot at the start of the cycle
  logic [LAYERS-1:0][SLOTS-1:0] layer_hot;
  logic [SLOTS-1:0] jump_hot;
  logic [SLOTS-1:0] skipped;
  logic [SLOTS-1:0] hit_now;  // agreed ID compares with an earlier restore applied
  logic [LAYERS-1:0][SLOTS-1:0] await_pre;
  logic [LAYERS-1:0][SLOTS-1:0] match_pre;
  logic [LAYERS-1:0][SLOTS-1:0] oldest_match;
  logic [LAYERS-1:0][SLOTS-1:0] oldest_match_other;
  logic [LAYERS-1:0][SLOTS-1:0] oldest_await;
  logic next_blocked;
  logic awaited;
  logic join_old;
  logic join_new;
  logic join_other;
  logic join_found;
  logic [SLOTS-1:0] join_hot;
  logic jump_awaits;
  logic await_restored;  // the oldest awaiting slot is the restored jump slot
  logic restore;
  logic opened_any;
  logic jump_new;  // the jump slot is the slot opened in this cycle
  logic restored_old;
  logic restored_new;
  logic [LAYERS-1:0] open_hit;
  event_id_t open_id;
  event_id_t restore_old_id;
  event_id_t restore_new_id;
  event_id_t [LAYERS-1:0] await_id_pre;
  logic [LAYER_W-1:0] restore_old_opener;
  logic [LAYER_W-1:0] restore_new_opener;
  logic [LAYERS-1:0] restore_old_hit;
  logic [LAYERS-1:0] restore_new_hit;
  event_id_t oldest_await_id;
  logic [LAYER_W-1:0] opener;
  logic [LAYERS-1:0] trailer_valid;
  logic [LAYERS-1:0] trailer_good;
  logic [LAYERS-1:0] trailer_overlong;
  logic leave;
  logic decided;
  logic do_open;
  logic do_join;
  logic jump;
  logic mismatch;
  logic repeat_refusal;
  logic [SLOTS-1:0] deadline_hit;
  logic [LAYERS-1:0] live;

  // Ages and levels of the slots as they stand ahead of the header rules, and of an opening
  logic [SLOTS-1:0][AGE_W-1:0] held_age;
  logic [SLOTS-1:0] held_due;
  logic [SLOTS-1:0] held_input_due;
  logic [SLOTS-1:0] held_abort_enc;
  logic [SLOTS-1:0] held_abort_comb;
  logic [SLOTS-1:0] held_abort_dup;
  logic open_due;
  logic open_input_due;
  logic open_abort_enc;
  logic open_abort_comb;
  logic open_abort_dup;

  // ==========================================================================
  // FUNCTIONS
  // ==========================================================================
  // Oldest set slot of vec, one-hot
  function automatic logic [SLOTS-1:0] oldest_of(input logic [SLOTS-1:0] vec,
                                                 input logic [SLOTS-1:0][SLOTS-1:0] order);
    logic [SLOTS-1:0] pick;
    for (int slot = 0; slot < SLOTS; slot++) begin
      pick[slot] = vec[slot] && !(|(vec & order[slot]));
    end
    return pick;
  endfunction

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

  function automatic logic [AGE_W-1:0] age_step(input logic [AGE_W-1:0] age);
    return (&age) ? age : age + 1'b1;
  endfunction

  // ==========================================================================
  // INPUT PIPELINE
  // ==========================================================================
  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      for (int other = 0; other < LAYERS; other++) begin
        if (other < layer) begin
          pair_same_nxt[layer][other] = req_s1_r[layer].id == req_s1_r[other].id;
          pair_next_nxt[layer][other] = req_s1_r[layer].id == req_s1_r[other].id + 1'b1;
          pair_behind_nxt[layer][other] = event_id_t'(req_s1_r[other].id - req_s1_r[layer].id)
              <= event_id_t'(STALE_DEPTH);
        end else begin
          pair_same_nxt[layer][other]   = 1'b0;
          pair_next_nxt[layer][other]   = 1'b0;
          pair_behind_nxt[layer][other] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        early_agreed[layer][slot] = req_s1_r[layer].id == agreed_r[slot];
      end
      early_expected[layer] = req_s1_r[layer].id == expected_r;
      early_behind[layer] = event_id_t'(last_open_id_r - req_s1_r[layer].id)
          <= event_id_t'(STALE_DEPTH);
      early_refused[layer] = req_s1_r[layer].id == refused_id_r;
      early_last_id[layer] = req_s1_r[layer].id == last_id_r[layer];
      early_jump[layer] = req_s1_r[layer].id == jump_expected_r;
      early_enter[layer] = req_s1_r[layer].id == enter_id_r[layer];
      for (int other = 0; other < LAYERS; other++) begin
        cross_same[layer][other] = req_s1_r[layer].id == req_s2_r[other].id;
        cross_next[layer][other] = req_s1_r[layer].id == req_s2_r[other].id + 1'b1;
        cross_behind[layer][other] = event_id_t'(req_s2_r[other].id - req_s1_r[layer].id)
            <= event_id_t'(STALE_DEPTH);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_s1_r <= '0;
      close_s1_r <= '0;
      active_s1_r <= '0;
      run_s1_r <= 1'b0;
      flush_s1_r <= 1'b0;
      out_start_s1_r <= 1'b0;
      out_start_slot_s1_r <= '0;
      report_r <= '0;
      release_valid_r <= 1'b0;
      release_slot_r <= '0;
      req_s2_r <= '0;
      close_s2_r <= '0;
      active_s2_r <= '0;
      run_s2_r <= 1'b0;
      flush_s2_r <= 1'b0;
      out_start_s2_r <= 1'b0;
      out_start_slot_s2_r <= '0;
      pair_same_r <= '0;
      pair_next_r <= '0;
      pair_behind_r <= '0;
    end else begin
      req_s1_r <= i_hdr_req;
      close_s1_r <= i_close;
      active_s1_r <= i_active;
      run_s1_r <= i_run;
      flush_s1_r <= i_flush;
      out_start_s1_r <= i_out_start_valid;
      out_start_slot_s1_r <= i_out_start_slot;
      report_r <= i_report;
      release_valid_r <= i_release_valid;
      release_slot_r <= i_release_slot;
      req_s2_r <= req_s1_r;
      close_s2_r <= close_s1_r;
      active_s2_r <= active_s1_r;
      run_s2_r <= run_s1_r;
      flush_s2_r <= flush_s1_r;
      out_start_s2_r <= out_start_s1_r;
      out_start_slot_s2_r <= out_start_slot_s1_r;
      pair_same_r <= pair_same_nxt;
      pair_next_r <= pair_next_nxt;
      pair_behind_r <= pair_behind_nxt;
    end
  end

  // ==========================================================================
  // TRAILER FRAMES
  // ==========================================================================
  // A close left link_rx before the headers just ahead of it were decided. Those decisions
  // were made here in the last cycles, so the newest of them that was not a duplicate picks
  // the frame whose verdict applies.
  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      trailer_valid[layer] = close_s2_r[layer].valid[0];
      trailer_good[layer] = close_s2_r[layer].good[0];
      trailer_overlong[layer] = close_s2_r[layer].overlong[0];
      for (int frame = CLOSE_FRAMES - 1; frame >= 1; frame--) begin
        if (restart_r[layer][frame]) begin
          trailer_valid[layer] = close_s2_r[layer].valid[frame];
          trailer_good[layer] = close_s2_r[layer].good[frame];
          trailer_overlong[layer] = close_s2_r[layer].overlong[frame];
        end
      end
    end
  end

  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      restart_nxt[layer] = {
        restart_r[layer][CLOSE_FRAMES-2:1],
        rsp_nxt[layer].valid && rsp_nxt[layer].action != HDR_DUPLICATE
      };
    end
  end

  // ==========================================================================
  // SLOT TABLE UPDATE
  // ==========================================================================
  always_comb begin
    expected_nxt = expected_r;
    expected_valid_nxt = expected_valid_r;
    last_open_id_nxt = last_open_id_r;
    since_open_nxt = (&since_open_r) ? since_open_r : since_open_r + 1'b1;
    refused_id_nxt = refused_id_r;
    refused_valid_nxt = refused_valid_r;
    jump_valid_nxt = jump_valid_r;
    jump_slot_nxt = jump_slot_r;
    jump_opener_nxt = jump_opener_r;
    jump_expected_nxt = jump_expected_r;
    next_slot_nxt = next_slot_r;
    oldest_slot_nxt = oldest_slot_r;

    in_event_nxt = in_event_r;
    layer_slot_nxt = layer_slot_r;
    enter_id_nxt = enter_id_r;
    last_id_nxt = last_id_r;
    last_id_valid_nxt = last_id_valid_r;

    busy_nxt = busy_r;
    agreed_nxt = agreed_r;
    snapshot_nxt = snapshot_r;
    joined_nxt = joined_r;
    done_nxt = done_r;
    good_nxt = good_r;
    marked_nxt = marked_r;
    status_nxt = status_r;
    roads_nxt = roads_r;
    combs_nxt = combs_r;
    enc_done_nxt = enc_done_r;
    comb_done_nxt = comb_done_r;
    dup_done_nxt = dup_done_r;
    flushed_nxt = flushed_r;
    started_nxt = started_r;

    rsp_nxt = '0;
    layer_abort_nxt = '0;
    layer_strobe_nxt = '0;
    event_strobe_nxt = '0;
    hwm_latency_nxt = '0;

    // Compares against the state, made in s1
    agreed_hit = agreed_hit_r;
    expected_hit = expected_hit_r;
    behind_hit = behind_hit_r;
    refused_hit = refused_hit_r;
    last_id_hit = last_id_hit_r;
    jump_hit = jump_hit_r;
    window = since_open_r < SINCE_W'(STALE_WINDOW);
    guard = since_open_r < SINCE_W'(NEXT_GUARD);
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int other = 0; other < SLOTS; other++) begin
        ahead[slot][other] = SLOT_W'(other - oldest_slot_r) < SLOT_W'(slot - oldest_slot_r);
      end
    end
    opened  = '0;

    // Release. Flush and input deadline closures are counted here, so a flush of eight events
    // counts eight on a one-bit strobe.
    current = release_slot_r;
    if (release_valid_r && busy_r[current]) begin
      hwm_latency_nxt = age_r[current];
      event_strobe_nxt[EV_FLUSHED] = flushed_r[current];
      event_strobe_nxt[EV_INPUT_DEADLINE] = status_r[current][ST_INPUT_DEADLINE];
      busy_nxt[current] = 1'b0;
      done_nxt[current] = '1;
      flushed_nxt[current] = 1'b0;
      started_nxt[current] = 1'b0;
      oldest_slot_nxt = oldest_slot_r + 1'b1;
      if (jump_slot_r == current) begin
        jump_valid_nxt = 1'b0;
      end
    end

    // Trailers
    for (int layer = 0; layer < LAYERS; layer++) begin
      current = layer_slot_r[layer];
      if (trailer_valid[layer] && in_event_r[layer]) begin
        in_event_nxt[layer] = 1'b0;
        done_nxt[current][layer] = 1'b1;
        good_nxt[current][layer] = trailer_good[layer];
        if (!trailer_good[layer]) begin
          status_nxt[current][ST_LINK_ERROR] = 1'b1;
        end
        if (trailer_overlong[layer]) begin
          status_nxt[current][ST_OVERLONG] = 1'b1;
        end
      end
    end

    // Output start. It comes through the same input stages as the flush and acts first, so a
    // flush that meets the first beat of an event at the ports leaves that event alone.
    current = out_start_slot_s2_r;
    if (out_start_s2_r && busy_nxt[current]) begin
      started_nxt[current] = 1'b1;
    end

    // Soft flush closes the input of every busy slot and ends the work of those not started
    if (flush_s2_r) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (busy_nxt[slot]) begin
          done_nxt[slot] = '1;
        end
        if (busy_nxt[slot] && !started_nxt[slot]) begin
          flushed_nxt[slot] = 1'b1;
          status_nxt[slot] = status_nxt[slot] & ~DEADLINE_BITS;
          status_nxt[slot][ST_FLUSHED] = 1'b1;
        end
      end
    end

    // Input deadline
    for (int slot = 0; slot < SLOTS; slot++) begin
      live = ~snapshot_r[slot].dead_layers;
      deadline_hit[slot] = input_due_r[slot] && busy_nxt[slot] && !flushed_nxt[slot]
          && |(live & ~done_nxt[slot]);
      if (deadline_hit[slot]) begin
        status_nxt[slot][ST_INPUT_DEADLINE] = 1'b1;
        for (int layer = 0; layer < LAYERS; layer++) begin
          if (live[layer] && !done_nxt[slot][layer]) begin
            done_nxt[slot][layer] = 1'b1;
            if (joined_r[slot][layer]) begin
              layer_strobe_nxt[layer][CLS_MISSING_TRAILER] = 1'b1;
            end else begin
              layer_strobe_nxt[layer][CLS_SKIPPED] = 1'b1;
            end
          end
        end
      end
    end

    // Stage reports
    for (int reporter = 0; reporter < REPORTERS; reporter++) begin
      current = report_r[reporter].slot;
      if (report_r[reporter].valid && busy_nxt[current]) begin
        status_nxt[current] = status_nxt[current] | (report_r[reporter].status
            & ~(flushed_nxt[current] ? DEADLINE_BITS : '0));
        marked_nxt[current] = marked_nxt[current] | report_r[reporter].invalid;
        if (reporter == REP_ENC) begin
          roads_nxt[current] = report_r[reporter].count[ROAD_COUNT_W-1:0];
          enc_done_nxt[current] = 1'b1;
          event_strobe_nxt[EV_ENC_DEADLINE] = report_r[reporter].status[ST_ENC_DEADLINE]
              && !flushed_nxt[current];
        end
        if (reporter == REP_COMB) begin
          combs_nxt[current] = report_r[reporter].count;
          comb_done_nxt[current] = 1'b1;
          event_strobe_nxt[EV_COMB_DEADLINE] = report_r[reporter].status[ST_COMB_DEADLINE]
              && !flushed_nxt[current];
        end
        if (reporter == REP_DUP) begin
          dup_done_nxt[current] = 1'b1;
          event_strobe_nxt[EV_DUP_DEADLINE] = report_r[reporter].status[ST_DUP_DEADLINE]
              && !flushed_nxt[current];
        end
      end
    end

    // Layers still inside a closed or released slot are aborted
    for (int layer = 0; layer < LAYERS; layer++) begin
      current = layer_slot_r[layer];
      if (in_event_nxt[layer] && done_nxt[current][layer]) begin
        in_event_nxt[layer] = 1'b0;
        layer_abort_nxt[layer] = 1'b1;
      end
    end

    // Ages and levels are worked out here for both outcomes, because only an opening in the
    // header rules below changes them. That keeps the compares off the header chain.
    for (int slot = 0; slot < SLOTS; slot++) begin
      held_age[slot] = busy_nxt[slot] ? age_step(age_r[slot]) : '0;
      held_due[slot] = busy_nxt[slot] && {1'b0, held_age[slot]} + (AGE_W + 1)'(DUE_LEAD)
          >= (AGE_W + 1)'(snapshot_r[slot].out_latency);
      held_input_due[slot] = busy_nxt[slot]
          && held_age[slot] >= AGE_W'(snapshot_r[slot].input_deadline);
      held_abort_enc[slot] = busy_nxt[slot] && (flushed_nxt[slot] || (!enc_done_nxt[slot]
          && held_age[slot] >= AGE_W'(snapshot_r[slot].enc_deadline)));
      held_abort_comb[slot] = busy_nxt[slot] && (flushed_nxt[slot] || (!comb_done_nxt[slot]
          && held_age[slot] >= AGE_W'(snapshot_r[slot].comb_deadline)));
      held_abort_dup[slot] = busy_nxt[slot] && (flushed_nxt[slot] || (!dup_done_nxt[slot]
          && held_age[slot] >= AGE_W'(snapshot_r[slot].dup_deadline)));
    end
    open_due = (AGE_W + 1)'(1 + DUE_LEAD) >= (AGE_W + 1)'(active_s2_r.out_latency);
    open_input_due = AGE_W'(1) >= AGE_W'(active_s2_r.input_deadline);
    open_abort_enc = AGE_W'(1) >= AGE_W'(active_s2_r.enc_deadline);
    open_abort_comb = AGE_W'(1) >= AGE_W'(active_s2_r.comb_deadline);
    open_abort_dup = AGE_W'(1) >= AGE_W'(active_s2_r.dup_deadline);

    // Header rules, one layer after the other. Release, trailers, flush, deadlines and reports
    // above act first, so they stay off this chain.
    //
    // The rules of one layer change only two slots for the layers after it. At most one event
    // opens in a cycle, always in the next slot, and a restore rewrites the agreed ID of the jump
    // slot, which is the newest busy slot. Every layer's compares with the slot table are made
    // ahead of the chain, so the chain itself carries only a few bits from layer to layer.
    next_hot = '0;
    next_hot[next_slot_r] = 1'b1;
    old_jump_hot = '0;
    old_jump_hot[jump_slot_r] = 1'b1;
    next_blocked = busy_r[next_slot_r] || busy_nxt[next_slot_r] || !run_s2_r;
    for (int layer = 0; layer < LAYERS; layer++) begin
      layer_hot[layer] = '0;
      layer_hot[layer][layer_slot_r[layer]] = 1'b1;
      for (int slot = 0; slot < SLOTS; slot++) begin
        await_pre[layer][slot] = busy_nxt[slot] && !snapshot_nxt[slot].dead_layers[layer]
            && !joined_nxt[slot][layer] && !done_nxt[slot][layer];
      end
      match_pre[layer] = await_pre[layer] & agreed_hit[layer];
      oldest_match[layer] = oldest_of(match_pre[layer], ahead);
      oldest_match_other[layer] = oldest_of(match_pre[layer] & ~old_jump_hot, ahead);
      oldest_await[layer] = oldest_of(await_pre[layer], ahead);
      await_id_pre[layer] = '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (oldest_await[layer][slot]) begin
          await_id_pre[layer] = await_id_pre[layer] | agreed_r[slot];
        end
      end
    end

    // Effects of the earlier layers
    opened_any = 1'b0;
    jump_new = 1'b0;
    restored_old = 1'b0;
    restored_new = 1'b0;
    open_hit = '0;
    restore_old_hit = '0;
    restore_new_hit = '0;
    open_id = '0;
    restore_old_id = '0;
    restore_new_id = '0;
    restore_old_opener = '0;
    restore_new_opener = '0;
    expected_from = '0;
    behind_from = '0;
    refused_from = '0;
    open_from = '0;
    restore_old_from = '0;
    restore_new_from = '0;
    jump_expected_from = '0;
    last_id_from = '0;
    last_id_await = '0;
    entered = '0;

    for (int layer = 0; layer < LAYERS; layer++) begin
      current = layer_slot_nxt[layer];
      target = '0;
      target_hot = '0;
      oldest_await_id = '0;
      skipped = '0;
      opener = jump_opener_nxt;
      leave = 1'b0;
      decided = 1'b0;
      do_open = 1'b0;
      do_join = 1'b0;
      restore = 1'b0;
      jump = 1'b0;
      mismatch = 1'b0;
      repeat_refusal = 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        open_events[slot] = busy_nxt[slot] && |(~snapshot_nxt[slot].dead_layers & ~done_nxt[slot]);
      end

      // The new slot never matters here: no layer is inside it and no event opens after it
      hit_now = agreed_hit[layer];
      if (restored_old) begin
        hit_now = (hit_now & ~old_jump_hot) | (old_jump_hot & {SLOTS{restore_old_hit[layer]}});
      end
      jump_hot = jump_new ? next_hot : old_jump_hot;
      awaited = |await_pre[layer] || opened_any;
      join_old = |(await_pre[layer] & old_jump_hot) && restore_old_hit[layer];
      join_new = opened_any && (restored_new ? restore_new_hit[layer] : open_hit[layer]);
      join_other = |(match_pre[layer] & ~old_jump_hot);
      jump_awaits = jump_new ? opened_any : |(await_pre[layer] & old_jump_hot);
      await_restored = restored_old && |(oldest_await[layer] & old_jump_hot);
      if (restored_old) begin
        join_found = join_other || join_old || join_new;
        join_hot   = join_other ? oldest_match_other[layer] : join_old ? old_jump_hot : next_hot;
      end else begin
        join_found = |match_pre[layer] || join_new;
        join_hot   = |match_pre[layer] ? oldest_match[layer] : next_hot;
      end

      if (req_s2_r[layer].valid) begin
        // Dead layer and inside an event
        if (active_s2_r.dead_layers[layer]) begin
          layer_strobe_nxt[layer][CLS_DEAD_HEADER] = 1'b1;
          rsp_nxt[layer] = '{valid: 1'b1, action: HDR_DROP, slot: '0};
          leave = in_event_nxt[layer];
          decided = 1'b1;
        end else if (in_event_nxt[layer]
            && (|(hit_now & layer_hot[layer]) || enter_hit_r[layer])) begin
          layer_strobe_nxt[layer][CLS_DUP_HEADER] = 1'b1;
          rsp_nxt[layer] = '{valid: 1'b1, action: HDR_DUPLICATE, slot: current};
          decided = 1'b1;
        end else begin
          leave = in_event_nxt[layer];
        end
        if (leave) begin
          done_nxt[current][layer] = 1'b1;
          status_nxt[current][ST_LINK_ERROR] = 1'b1;
          in_event_nxt[layer] = 1'b0;
        end

        // Join, restore, stale, next, corrupted, jump
        if (!decided) begin
          if (join_found) begin
            target_hot = join_hot;
            for (int slot = 0; slot < SLOTS; slot++) begin
              for (int other = 0; other < SLOTS; other++) begin
                if (target_hot[other] && ahead[other][slot]) begin
                  skipped[slot] = await_pre[layer][slot];
                end
              end
            end
            for (int slot = 0; slot < SLOTS; slot++) begin
              if (skipped[slot]) begin
                done_nxt[slot][layer] = 1'b1;
                layer_strobe_nxt[layer][CLS_SKIPPED] = 1'b1;
              end
            end
            do_join = 1'b1;
          end else if (jump_valid_nxt && jump_awaits && jump_hit[layer]) begin
            target_hot = jump_hot;
            restore = 1'b1;
            do_join = 1'b1;
          end else if (last_id_hit[layer] || (behind_hit[layer] && window)) begin
            layer_strobe_nxt[layer][CLS_STALE_HEADER] = 1'b1;
            rsp_nxt[layer] = '{valid: 1'b1, action: HDR_DROP, slot: '0};
          end else if (expected_hit[layer] && !(awaited && guard)) begin
            for (int slot = 0; slot < SLOTS; slot++) begin
              if (await_pre[layer][slot]) begin
                done_nxt[slot][layer] = 1'b1;
                layer_strobe_nxt[layer][CLS_SKIPPED] = 1'b1;
              end
            end
            do_open = 1'b1;
          end else if (awaited) begin
            target_hot = |await_pre[layer] ? oldest_await[layer] : next_hot;
            mismatch = 1'b1;
            do_join = 1'b1;
          end else begin
            jump = 1'b1;
            do_open = 1'b1;
          end
        end

        // Restore of the jump slot
        if (restore) begin
          if (jump_new) begin
            restore_new_id = req_s2_r[layer].id;
            restore_new_from = LAYERS'(1) << layer;
            restore_new_opener = opener;
          end else begin
            restore_old_id = req_s2_r[layer].id;
            restore_old_from = LAYERS'(1) << layer;
            restore_old_opener = opener;
          end
          for (int other = 0; other < LAYERS; other++) begin
            if (LAYER_W'(other) == opener) begin
              layer_strobe_nxt[other][CLS_ID_MISMATCH] = 1'b1;
              if (|(layer_hot[other] & jump_hot)) begin
                last_id_nxt[other]   = req_s2_r[layer].id;
                last_id_hit[other]   = pair_same_r[other][layer];
                last_id_from[other]  = LAYERS'(1) << layer;
                last_id_await[other] = 1'b0;
              end
            end
          end
          restored_new = jump_new;
          restored_old = !jump_new;
          expected_nxt = req_s2_r[layer].id + 1'b1;
          expected_from = LAYERS'(1) << layer;
          last_open_id_nxt = req_s2_r[layer].id;
          behind_from = LAYERS'(1) << layer;
          for (int other = 0; other < LAYERS; other++) begin
            if (jump_new) begin
              restore_new_hit[other] = pair_same_r[other][layer];
            end else begin
              restore_old_hit[other] = pair_same_r[other][layer];
            end
            expected_hit[other] = pair_next_r[other][layer];
            behind_hit[other]   = pair_behind_r[other][layer];
          end
        end

        // Opening or refusal
        if (do_open) begin
          repeat_refusal = refused_hit[layer] && !(|(open_events & hit_now));
          // A slot released in this cycle is still busy for an opening, so a slot
          // is free for at least one cycle between two events
          if (next_blocked || repeat_refusal) begin
            layer_strobe_nxt[layer][CLS_REFUSED_HEADER] = 1'b1;
            event_strobe_nxt[EV_REFUSED] = event_strobe_nxt[EV_REFUSED] | !repeat_refusal;
            rsp_nxt[layer] = '{valid: 1'b1, action: HDR_DROP, slot: '0};
            refused_id_nxt = req_s2_r[layer].id;
            refused_from = LAYERS'(1) << layer;
            refused_valid_nxt = 1'b1;
            for (int other = 0; other < LAYERS; other++) begin
              refused_hit[other] = pair_same_r[other][layer];
            end
          end else begin
            target_hot = next_hot;
            for (int slot = 0; slot < SLOTS; slot++) begin
              if (next_hot[slot]) begin
                busy_nxt[slot] = 1'b1;
                snapshot_nxt[slot] = active_s2_r;
                joined_nxt[slot] = '0;
                done_nxt[slot] = '0;
                good_nxt[slot] = '0;
                marked_nxt[slot] = '0;
                status_nxt[slot] = '0;
                status_nxt[slot][ST_ID_JUMP] = jump;
                roads_nxt[slot] = '0;
                combs_nxt[slot] = '0;
                enc_done_nxt[slot] = 1'b0;
                comb_done_nxt[slot] = 1'b0;
                dup_done_nxt[slot] = 1'b0;
                flushed_nxt[slot] = 1'b0;
                started_nxt[slot] = 1'b0;
                opened[slot] = 1'b1;
              end
            end
            opened_any = 1'b1;
            open_id = req_s2_r[layer].id;
            open_from = LAYERS'(1) << layer;
            for (int other = 0; other < LAYERS; other++) begin
              open_hit[other] = pair_same_r[other][layer];
            end

            // A jump stays provisional until a second layer joins
            jump_valid_nxt = jump;
            if (jump) begin
              jump_new = 1'b1;
              jump_slot_nxt = next_slot_nxt;
              jump_opener_nxt = LAYER_W'(layer);
              jump_expected_nxt = expected_nxt;
              jump_expected_from = expected_from;
              jump_hit = expected_hit;
            end
            next_slot_nxt = next_slot_nxt + 1'b1;

            last_open_id_nxt = req_s2_r[layer].id;
            behind_from = LAYERS'(1) << layer;
            since_open_nxt = SINCE_W'(1);
            window = 1'b1;
            guard = 1'b1;
            for (int other = 0; other < LAYERS; other++) begin
              behind_hit[other] = pair_behind_r[other][layer];
            end
            event_strobe_nxt[EV_ACCEPTED] = 1'b1;
            event_strobe_nxt[EV_ID_JUMP] = jump;
            do_join = 1'b1;
          end
          expected_nxt = req_s2_r[layer].id + 1'b1;
          expected_from = LAYERS'(1) << layer;
          expected_valid_nxt = 1'b1;
          for (int other = 0; other < LAYERS; other++) begin
            expected_hit[other] = pair_next_r[other][layer];
          end
        end

        // Entering a slot
        if (do_join) begin
          target = index_of(target_hot);
          last_id_from[layer] = '0;
          last_id_await[layer] = 1'b0;
          if (!mismatch) begin
            last_id_from[layer] = LAYERS'(1) << layer;
          end else if (|await_pre[layer] && !await_restored) begin
            last_id_await[layer] = 1'b1;
          end else if (|await_pre[layer]) begin
            last_id_from[layer] = restore_old_from;
          end else begin
            last_id_from[layer] = restored_new ? restore_new_from : open_from;
          end
          if (|await_pre[layer]) begin
            oldest_await_id = await_restored ? restore_old_id : await_id_pre[layer];
          end else begin
            oldest_await_id = restored_new ? restore_new_id : open_id;
          end
          entered[layer] = 1'b1;
          for (int slot = 0; slot < SLOTS; slot++) begin
            if (target_hot[slot]) begin
              joined_nxt[slot][layer] = 1'b1;
              if (mismatch) begin
                marked_nxt[slot][layer] = 1'b1;
                status_nxt[slot][ST_ID_MISMATCH] = 1'b1;
              end
            end
          end
          in_event_nxt[layer] = 1'b1;
          layer_slot_nxt[layer] = target;
          layer_hot[layer] = target_hot;
          enter_id_nxt[layer] = req_s2_r[layer].id;
          // Every entry but a corrupted one carries the agreed ID of the slot it enters
          last_id_nxt[layer] = mismatch ? oldest_await_id : req_s2_r[layer].id;
          last_id_valid_nxt[layer] = 1'b1;
          if (!do_open && |(jump_hot & target_hot)) begin
            jump_valid_nxt = 1'b0;
          end
          if (mismatch) begin
            layer_strobe_nxt[layer][CLS_ID_MISMATCH] = 1'b1;
          end
          rsp_nxt[layer] = '{valid: 1'b1, action: HDR_ENTER, slot: target};
        end
      end
    end

    // Restores and the opening write their agreed IDs after the chain
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (restored_old && old_jump_hot[slot]) begin
        agreed_nxt[slot] = restore_old_id;
        status_nxt[slot][ST_ID_MISMATCH] = 1'b1;
        status_nxt[slot][ST_ID_JUMP] = 1'b0;
        marked_nxt[slot][restore_old_opener] = 1'b1;
      end
      if (opened_any && next_hot[slot]) begin
        agreed_nxt[slot] = open_id;
      end
      if (restored_new && next_hot[slot]) begin
        agreed_nxt[slot] = restore_new_id;
        status_nxt[slot][ST_ID_MISMATCH] = 1'b1;
        status_nxt[slot][ST_ID_JUMP] = 1'b0;
        marked_nxt[slot][restore_new_opener] = 1'b1;
      end
    end

    // Compares for the headers now in s1. They were made against the registered state, so a
    // value written in this cycle takes the compare with the header in s2 that wrote it.
    for (int layer = 0; layer < LAYERS; layer++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        agreed_hit_nxt[layer][slot] = early_agreed[layer][slot];
        if (restored_old && old_jump_hot[slot]) begin
          agreed_hit_nxt[layer][slot] = |(cross_same[layer] & restore_old_from);
        end
        if (opened_any && next_hot[slot]) begin
          agreed_hit_nxt[layer][slot] = |(cross_same[layer] & open_from);
        end
        if (restored_new && next_hot[slot]) begin
          agreed_hit_nxt[layer][slot] = |(cross_same[layer] & restore_new_from);
        end
      end
      expected_hit_nxt[layer] = !expected_valid_nxt || (|expected_from ?
          |(cross_next[layer] & expected_from) : early_expected[layer]);
      behind_hit_nxt[layer] = |behind_from ? |(cross_behind[layer] & behind_from)
          : early_behind[layer];
      refused_hit_nxt[layer] = refused_valid_nxt && (|refused_from ?
          |(cross_same[layer] & refused_from) : early_refused[layer]);
      if (|last_id_from[layer]) begin
        last_id_hit_nxt[layer] = |(cross_same[layer] & last_id_from[layer]);
      end else if (last_id_await[layer]) begin
        last_id_hit_nxt[layer] = |(early_agreed[layer] & oldest_await[layer]);
      end else begin
        last_id_hit_nxt[layer] = early_last_id[layer];
      end
      last_id_hit_nxt[layer] = last_id_hit_nxt[layer] && last_id_valid_nxt[layer];
      if (!jump_new) begin
        jump_hit_nxt[layer] = early_jump[layer];
      end else if (|jump_expected_from) begin
        jump_hit_nxt[layer] = |(cross_next[layer] & jump_expected_from);
      end else begin
        jump_hit_nxt[layer] = early_expected[layer];
      end
      enter_hit_nxt[layer] = entered[layer] ? cross_same[layer][layer] : early_enter[layer];
    end

    // Ages, due levels and stage aborts
    for (int slot = 0; slot < SLOTS; slot++) begin
      input_closed_nxt[slot] = busy_nxt[slot] && &(done_nxt[slot] | snapshot_nxt[slot].dead_layers);
      if (opened[slot]) begin
        age_nxt[slot] = AGE_W'(1);
        due_nxt[slot] = open_due;
        input_due_nxt[slot] = open_input_due;
        abort_enc_nxt[slot] = open_abort_enc;
        abort_comb_nxt[slot] = open_abort_comb;
        abort_dup_nxt[slot] = open_abort_dup;
      end else begin
        age_nxt[slot] = held_age[slot];
        due_nxt[slot] = held_due[slot];
        input_due_nxt[slot] = held_input_due[slot];
        abort_enc_nxt[slot] = held_abort_enc[slot];
        abort_comb_nxt[slot] = held_abort_comb[slot];
        abort_dup_nxt[slot] = held_abort_dup[slot];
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
      jump_opener_r <= '0;
      jump_expected_r <= '0;
      next_slot_r <= '0;
      oldest_slot_r <= '0;
      in_event_r <= '0;
      layer_slot_r <= '0;
      enter_id_r <= '0;
      last_id_r <= '0;
      last_id_valid_r <= '0;
      busy_r <= '0;
      agreed_r <= '0;
      age_r <= '0;
      snapshot_r <= '0;
      joined_r <= '0;
      done_r <= '0;
      good_r <= '0;
      marked_r <= '0;
      status_r <= '0;
      roads_r <= '0;
      combs_r <= '0;
      enc_done_r <= '0;
      comb_done_r <= '0;
      dup_done_r <= '0;
      flushed_r <= '0;
      started_r <= '0;
      input_closed_r <= '0;
      input_due_r <= '0;
      rsp_r <= '0;
      restart_r <= '0;
      layer_abort_r <= '0;
      layer_strobe_r <= '0;
      event_strobe_r <= '0;
      due_r <= '0;
      abort_enc_r <= '0;
      abort_comb_r <= '0;
      abort_dup_r <= '0;
      hwm_latency_r <= '0;
      agreed_hit_r <= '0;
      expected_hit_r <= '0;
      behind_hit_r <= '0;
      refused_hit_r <= '0;
      last_id_hit_r <= '0;
      jump_hit_r <= '0;
      enter_hit_r <= '0;
    end else begin
      expected_r <= expected_nxt;
      expected_valid_r <= expected_valid_nxt;
      last_open_id_r <= last_open_id_nxt;
      since_open_r <= since_open_nxt;
      refused_id_r <= refused_id_nxt;
      refused_valid_r <= refused_valid_nxt;
      jump_valid_r <= jump_valid_nxt;
      jump_slot_r <= jump_slot_nxt;
      jump_opener_r <= jump_opener_nxt;
      jump_expected_r <= jump_expected_nxt;
      next_slot_r <= next_slot_nxt;
      oldest_slot_r <= oldest_slot_nxt;
      in_event_r <= in_event_nxt;
      layer_slot_r <= layer_slot_nxt;
      enter_id_r <= enter_id_nxt;
      last_id_r <= last_id_nxt;
      last_id_valid_r <= last_id_valid_nxt;
      busy_r <= busy_nxt;
      agreed_r <= agreed_nxt;
      age_r <= age_nxt;
      snapshot_r <= snapshot_nxt;
      joined_r <= joined_nxt;
      done_r <= done_nxt;
      good_r <= good_nxt;
      marked_r <= marked_nxt;
      status_r <= status_nxt;
      roads_r <= roads_nxt;
      combs_r <= combs_nxt;
      enc_done_r <= enc_done_nxt;
      comb_done_r <= comb_done_nxt;
      dup_done_r <= dup_done_nxt;
      flushed_r <= flushed_nxt;
      started_r <= started_nxt;
      input_closed_r <= input_closed_nxt;
      input_due_r <= input_due_nxt;
      rsp_r <= rsp_nxt;
      restart_r <= restart_nxt;
      layer_abort_r <= layer_abort_nxt;
      layer_strobe_r <= layer_strobe_nxt;
      event_strobe_r <= event_strobe_nxt;
      due_r <= due_nxt;
      abort_enc_r <= abort_enc_nxt;
      abort_comb_r <= abort_comb_nxt;
      abort_dup_r <= abort_dup_nxt;
      hwm_latency_r <= hwm_latency_nxt;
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
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_joined[slot] = joined_r[slot] & {LAYERS{busy_r[slot]}};
      o_slot_status[slot] = '{
          event_id: agreed_r[slot],
          status: status_r[slot],
          invalid_layers:
          ~
          snapshot_r[slot].dead_layers
          & ~(
          good_r[slot] & ~marked_r[slot]
          ) &
          {LAYERS{busy_r[slot]}},
          roads: roads_r[slot],
          combs: combs_r[slot]
      };
    end
  end

  assign o_hdr_rsp = rsp_r;
  assign o_layer_abort = layer_abort_r;
  assign o_snapshot = snapshot_r;
  assign o_slot_busy = busy_r;
  assign o_input_closed = input_closed_r;
  assign o_abort_enc = abort_enc_r;
  assign o_abort_comb = abort_comb_r;
  assign o_abort_dup = abort_dup_r;
  assign o_flushed = flushed_r;
  assign o_due = due_r;
  assign o_layer_strobe = layer_strobe_r;
  assign o_event_strobe = event_strobe_r;
  assign o_hwm_slots = HWM_W'($countones(busy_r));
  assign o_hwm_latency = hwm_latency_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  logic [SLOT_W-1:0] in_flight;
  assign in_flight = next_slot_r - oldest_slot_r;

  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_layer_checks
    // Every header is answered exactly HDR_LATENCY cycles later
    a_rsp_after_req :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_hdr_req[layer].valid |-> ##HDR_LATENCY o_hdr_rsp[layer].valid);
    a_rsp_only_after_req :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hdr_rsp[layer].valid |-> $past(
        i_hdr_req[layer].valid, HDR_LATENCY
    ));

    // A layer sends one beat per cycle
    a_one_message :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_hdr_req[layer].valid && |i_close[layer].valid));

    // A close has a verdict for a restarted frame only after that frame's header
    for (genvar frame = 1; frame < CLOSE_FRAMES; frame++) begin : g_frame_checks
      a_frame_after_header :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_close[layer].valid[frame] |-> $past(
          i_hdr_req[layer].valid, frame
      ));
    end

    // A layer inside an event is joined to a busy slot whose input it holds open
    a_layer_in_busy_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        in_event_r[layer] |-> busy_r[layer_slot_r[layer]]
        && joined_r[layer_slot_r[layer]][layer] && !done_r[layer_slot_r[layer]][layer]);

    a_enter_joins :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_hdr_rsp[layer].valid && o_hdr_rsp[layer].action != HDR_DROP
        |-> joined_r[o_hdr_rsp[layer].slot][layer]);
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_checks
    // Busy slots are exactly the ring from the oldest slot to the next slot
    a_busy_ring :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        in_flight != '0 |-> busy_r[slot] == (SLOT_W'(slot - oldest_slot_r) < in_flight));
    a_busy_ring_ends :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        in_flight == '0 |-> busy_r[slot] == busy_r[oldest_slot_r]);

    // Reports name busy slots
    a_input_closed_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) input_closed_r[slot] |-> busy_r[slot]);
  end

  for (genvar reporter = 0; reporter < REPORTERS; reporter++) begin : g_report_checks
    a_report_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        report_r[reporter].valid |-> busy_r[report_r[reporter].slot]);
  end

  // An event opens only into a free slot and never twice in a cycle
  a_open_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |opened |-> $onehot(
      opened
  ) && (opened & busy_r) == '0);

  // Slots are released once each, oldest first
  a_release_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_valid_r |-> busy_r[release_slot_r] && release_slot_r == oldest_slot_r);

  a_open_follows_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |opened |-> opened[next_slot_r]);

  a_slot_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'($countones(
      busy_r
  )) == ((in_flight == '0 && busy_r[oldest_slot_r]) ? SLOTS : 32'(in_flight)));

  // The output starts once per event, on a busy slot, and a started event is never flushed
  a_start_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_start_s2_r |-> busy_r[out_start_slot_s2_r] && !started_r[out_start_slot_s2_r]);

  a_flush_spares_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> (flushed_r & ~$past(
      flushed_r
  ) & started_r) == '0);

  a_jump_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) jump_valid_r |-> busy_r[jump_slot_r]);

  // The header rules take a pending jump slot as the newest busy slot
  a_jump_newest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      jump_valid_r |-> next_slot_r == jump_slot_r + 1'b1);
`endif

endmodule
