// Event manager: header decisions, slot table, deadlines and flush.
module eam_evt_mgr
  import eam_pkg::*;
#(
    parameter int BANKS = 16
) (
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
    input  logic                                        i_out_close_valid,
    input  logic           [    SLOT_W-1:0]             i_out_close_slot,
    // Slot table
    output snapshot_t      [     SLOTS-1:0]             o_snapshot,
    output slot_status_t   [     SLOTS-1:0]             o_slot_status,
    output logic           [     SLOTS-1:0]             o_slot_busy,
    output logic           [     SLOTS-1:0]             o_input_closed,
    output logic           [     SLOTS-1:0]             o_input_settled,
    output logic           [     SLOTS-1:0][LAYERS-1:0] o_joined,
    output logic           [     SLOTS-1:0]             o_abort_enc,
    output logic           [     SLOTS-1:0]             o_abort_comb,
    output logic           [     SLOTS-1:0]             o_abort_dup,
    output logic           [     SLOTS-1:0]             o_flushed,
    output logic           [     SLOTS-1:0]             o_due,
    // Counters
    output layer_strobes_t [    LAYERS-1:0]             o_layer_strobe,
    output logic           [EV_STROBES-1:0]             o_event_strobe,
    output logic           [REFUSALS_W-1:0]             o_refused_count,
    output logic           [          15:0]             o_hwm_slots,
    output logic           [          15:0]             o_hwm_latency
);

  localparam int REPORTERS = LAYERS + 3;
  localparam int HWM_W = 16;

  // link_rx sends each header from a register a cycle after its beat. The header is compared
  // in that cycle (s1), decided in the next (s2) and answered from a register.
  localparam int RSP_LATENCY = HDR_LATENCY - 1;

  // The settings reach the decision one cycle later than the header, so that an event opened by
  // a beat takes them as they stood in the cycle before the beat. A write that takes effect in
  // the opening cycle then applies from the next opening on.
  localparam int ACTIVE_DELAY = RSP_LATENCY + 1;
  localparam snapshot_t RESET_ACTIVE = reset_snapshot(BANKS);

  if (HDR_LATENCY != 3) begin : g_latency_check
    $error("eam_evt_mgr decides headers with a fixed latency of 3 cycles");
  end

  // ==========================================================================
  // SIGNALS
  // ==========================================================================
  typedef logic [EVENT_ID_W-1:0] event_id_t;

  // Input pipeline. Headers, closes and the output start arrive in s1 from their senders'
  // registers.
  snapshot_t [ACTIVE_DELAY-1:0] active_r;  // oldest in the top entry
  snapshot_t active_open;
  logic run_s1_r;
  logic flush_s1_r;
  stage_report_t [REPORTERS-1:0] report_r;
  logic release_valid_r;
  logic [SLOT_W-1:0] release_slot_r;
  logic [SLOTS-1:0] release_hot_r;
  logic [SLOTS-1:0] out_close_hot_r;
  logic [SLOTS-1:0] closing_r;  // released, flushed or closed by out in s2, whether busy or not

  hdr_req_t [LAYERS-1:0] req_s2_r;
  layer_close_t [LAYERS-1:0] close_s2_r;
  logic run_s2_r;
  logic flush_s2_r;
  logic out_start_s2_r;
  logic [SLOT_W-1:0] out_start_slot_s2_r;

  // Early compares
  logic [LAYERS-1:0][LAYERS-1:0] pair_same;
  logic [LAYERS-1:0][LAYERS-1:0] pair_next;
  logic [LAYERS-1:0][LAYERS-1:0] pair_behind;
  logic [LAYERS-1:0][SLOTS-1:0] agreed_hit;
  logic [LAYERS-1:0] expected_hit;
  logic [LAYERS-1:0] behind_hit;
  logic [LAYERS-1:0] refused_hit;
  logic [LAYERS-1:0] last_id_hit;
  logic [LAYERS-1:0] jump_hit;
  logic [LAYERS-1:0] enter_hit;

  // ID state and the values the header rules write in this cycle
  event_id_t expected;
  event_id_t last_open_id;
  event_id_t refused_id;
  event_id_t jump_expected;
  event_id_t [LAYERS-1:0] last_id;
  event_id_t [LAYERS-1:0] enter_id;
  event_id_t [SLOTS-1:0] agreed;
  logic expected_valid_nxt;
  logic refused_valid_nxt;
  logic [LAYERS-1:0] last_id_valid_nxt;
  logic [LAYERS-1:0] expected_from;
  logic [LAYERS-1:0] behind_from;
  logic [LAYERS-1:0] refused_from;
  logic [LAYERS-1:0] open_from;
  logic [LAYERS-1:0] restore_old_from;
  logic [LAYERS-1:0] restore_new_from;
  logic [LAYERS-1:0] jump_expected_from;
  logic [LAYERS-1:0][LAYERS-1:0] last_id_from;
  logic [LAYERS-1:0] last_id_await;
  logic [LAYERS-1:0][SLOTS-1:0] oldest_await;
  logic [LAYERS-1:0] entered;
  logic opened_any;
  logic restored_old;
  logic restored_new;
  logic jump_new;
  logic [SLOTS-1:0] next_hot;
  logic [SLOTS-1:0] old_jump_hot;
  logic [SLOT_W-1:0] next_slot;

  // Layer state
  logic [LAYERS-1:0] restart;
  logic [LAYERS-1:0] in_event_pre;
  logic [LAYERS-1:0] in_event_hdr;
  logic [LAYERS-1:0][SLOTS-1:0] layer_hot;
  logic [LAYERS-1:0][SLOTS-1:0] layer_closed;
  logic [LAYERS-1:0][SLOTS-1:0] layer_await;
  logic [LAYERS-1:0][SLOTS-1:0] layer_match;
  logic [LAYERS-1:0][SLOTS-1:0] oldest_match;
  logic [LAYERS-1:0][SLOTS-1:0] oldest_match_other;
  logic [LAYERS-1:0][SLOTS-1:0] skip_match;
  logic [LAYERS-1:0][SLOTS-1:0] skip_match_other;
  logic [LAYERS-1:0][SLOTS-1:0] skip_old_jump;
  logic [LAYERS-1:0][SLOTS-1:0] skip_next;
  event_id_t [LAYERS-1:0] await_id;
  logic [LAYERS-1:0] trailer_valid;
  logic [LAYERS-1:0] trailer_good;
  logic [LAYERS-1:0] overlong;
  logic [LAYERS-1:0] in_event;

  // Slot table writes of the header rules
  logic [SLOTS-1:0] opened;
  logic open_jump;
  logic [SLOTS-1:0][LAYERS-1:0] done_set;
  logic [SLOTS-1:0][LAYERS-1:0] joined_set;
  logic [SLOTS-1:0][LAYERS-1:0] marked_set;
  logic [SLOTS-1:0] link_error_set;
  logic [SLOTS-1:0] mismatch_set;
  logic [SLOTS-1:0] jump_clear;

  // Slot table
  logic [SLOTS-1:0] busy;
  logic [SLOTS-1:0][LAYERS-1:0] joined_raw;
  logic [SLOTS-1:0][LAYERS-1:0] dead;
  logic [SLOTS-1:0] flushed;
  logic [SLOTS-1:0] input_deadline;
  snapshot_t [SLOTS-1:0] snapshot;
  logic [SLOTS-1:0] busy_pre;
  logic [SLOTS-1:0] rules_busy;
  logic [SLOTS-1:0][LAYERS-1:0] rules_done;
  logic [SLOTS-1:0][LAYERS-1:0] rules_closed;
  logic [SLOTS-1:0][LAYERS-1:0] await_pre;
  logic [SLOTS-1:0] flushed_pre;
  logic [SLOTS-1:0] enc_done_pre;
  logic [SLOTS-1:0] comb_done_pre;
  logic [SLOTS-1:0] dup_done_pre;

  // Release and deadlines
  logic [SLOTS-1:0] released;
  logic [SLOT_W-1:0] oldest_slot;
  logic [SLOTS-1:0][SLOTS-1:0] older;
  logic [SLOTS-1:0] input_due;

  // Counters
  layer_strobes_t [LAYERS-1:0] header_layer_strobe;
  layer_strobes_t [LAYERS-1:0] table_layer_strobe;
  logic [EV_STROBES-1:0] header_event_strobe;
  logic [EV_STROBES-1:0] table_event_strobe;
  logic [EV_STROBES-1:0] release_event_strobe;
  layer_strobes_t [LAYERS-1:0] layer_strobe_r;
  logic [EV_STROBES-1:0] event_strobe_r;
  logic [REFUSALS_W-1:0] header_refused_count;
  logic [REFUSALS_W-1:0] refused_count_r;
  logic [HWM_W-1:0] hwm_slots_r;

  // ==========================================================================
  // INPUT PIPELINE
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_s1_r <= 1'b0;
      flush_s1_r <= 1'b0;
      report_r <= '0;
      release_valid_r <= 1'b0;
      release_slot_r <= '0;
      release_hot_r <= '0;
      out_close_hot_r <= '0;
      closing_r <= '0;
      req_s2_r <= '0;
      close_s2_r <= '0;
      run_s2_r <= 1'b0;
      flush_s2_r <= 1'b0;
      out_start_s2_r <= 1'b0;
      out_start_slot_s2_r <= '0;
    end else begin
      run_s1_r <= i_run;
      flush_s1_r <= i_flush;
      report_r <= i_report;
      release_valid_r <= i_release_valid;
      release_slot_r <= i_release_slot;
      release_hot_r <= i_release_valid ? SLOTS'(1) << i_release_slot : '0;
      out_close_hot_r <= i_out_close_valid ? SLOTS'(1) << i_out_close_slot : '0;
      closing_r <= {SLOTS{flush_s1_r}} | (i_release_valid ? SLOTS'(1) << i_release_slot : '0)
          | (i_out_close_valid ? SLOTS'(1) << i_out_close_slot : '0);
      req_s2_r <= i_hdr_req;
      close_s2_r <= i_close;
      run_s2_r <= run_s1_r;
      flush_s2_r <= flush_s1_r;
      out_start_s2_r <= i_out_start_valid;
      out_start_slot_s2_r <= i_out_start_slot;
    end
  end

  // Reset fills the line with constants, not with cfg's output, because that output still holds
  // the values from before a reset of one cycle at its only edge
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= {ACTIVE_DELAY{RESET_ACTIVE}};
    end else begin
      active_r <= {active_r[ACTIVE_DELAY-2:0], i_active};
    end
  end

  assign active_open = active_r[ACTIVE_DELAY-1];

  // ==========================================================================
  // EARLY COMPARES
  // ==========================================================================
  eam_evt_mgr_compare u_compare (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_req_s1            (i_hdr_req),
      .i_req_s2            (req_s2_r),
      .i_agreed            (agreed),
      .i_expected          (expected),
      .i_last_open_id      (last_open_id),
      .i_refused_id        (refused_id),
      .i_jump_expected     (jump_expected),
      .i_last_id           (last_id),
      .i_enter_id          (enter_id),
      .i_expected_valid    (expected_valid_nxt),
      .i_refused_valid     (refused_valid_nxt),
      .i_last_id_valid     (last_id_valid_nxt),
      .i_expected_from     (expected_from),
      .i_behind_from       (behind_from),
      .i_refused_from      (refused_from),
      .i_open_from         (open_from),
      .i_restore_old_from  (restore_old_from),
      .i_restore_new_from  (restore_new_from),
      .i_jump_expected_from(jump_expected_from),
      .i_last_id_from      (last_id_from),
      .i_last_id_await     (last_id_await),
      .i_oldest_await      (oldest_await),
      .i_entered           (entered),
      .i_opened_any        (opened_any),
      .i_restored_old      (restored_old),
      .i_restored_new      (restored_new),
      .i_jump_new          (jump_new),
      .i_next_hot          (next_hot),
      .i_old_jump_hot      (old_jump_hot),
      .o_pair_same         (pair_same),
      .o_pair_next         (pair_next),
      .o_pair_behind       (pair_behind),
      .o_agreed_hit        (agreed_hit),
      .o_expected_hit      (expected_hit),
      .o_behind_hit        (behind_hit),
      .o_refused_hit       (refused_hit),
      .o_last_id_hit       (last_id_hit),
      .o_jump_hit          (jump_hit),
      .o_enter_hit         (enter_hit)
  );

  // ==========================================================================
  // LAYERS
  // ==========================================================================
  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        layer_closed[layer][slot] = rules_closed[slot][layer];
        layer_await[layer][slot]  = await_pre[slot][layer];
      end
    end
  end

  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_layer
    eam_evt_mgr_layer u_layer (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_close             (close_s2_r[layer]),
        .i_restart           (restart[layer]),
        .i_in_event          (in_event[layer]),
        .i_layer_hot         (layer_hot[layer]),
        .i_closed            (layer_closed[layer]),
        .i_await             (layer_await[layer]),
        .i_agreed_hit        (agreed_hit[layer]),
        .i_older             (older),
        .i_next_hot          (next_hot),
        .i_old_jump_hot      (old_jump_hot),
        .i_agreed            (agreed),
        .o_trailer_valid     (trailer_valid[layer]),
        .o_trailer_good      (trailer_good[layer]),
        .o_overlong          (overlong[layer]),
        .o_in_event_pre      (in_event_pre[layer]),
        .o_in_event_hdr      (in_event_hdr[layer]),
        .o_abort             (o_layer_abort[layer]),
        .o_match             (layer_match[layer]),
        .o_oldest_match      (oldest_match[layer]),
        .o_oldest_match_other(oldest_match_other[layer]),
        .o_oldest_await      (oldest_await[layer]),
        .o_await_id          (await_id[layer]),
        .o_skip_match        (skip_match[layer]),
        .o_skip_match_other  (skip_match_other[layer]),
        .o_skip_old_jump     (skip_old_jump[layer]),
        .o_skip_next         (skip_next[layer])
    );
  end

  // ==========================================================================
  // HEADER RULES
  // ==========================================================================
  eam_evt_mgr_header u_header (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_req               (req_s2_r),
      .i_active_dead       (active_open.dead_layers),
      .i_run               (run_s2_r),
      .i_pair_same         (pair_same),
      .i_pair_next         (pair_next),
      .i_pair_behind       (pair_behind),
      .i_agreed_hit        (agreed_hit),
      .i_expected_hit      (expected_hit),
      .i_behind_hit        (behind_hit),
      .i_refused_hit       (refused_hit),
      .i_last_id_hit       (last_id_hit),
      .i_jump_hit          (jump_hit),
      .i_enter_hit         (enter_hit),
      .i_busy              (busy),
      .i_dead              (dead),
      .i_busy_pre          (rules_busy),
      .i_done_pre          (rules_done),
      .i_released          (released),
      .i_in_event_pre      (in_event_pre),
      .i_in_event_hdr      (in_event_hdr),
      .i_await             (layer_await),
      .i_match             (layer_match),
      .i_oldest_match      (oldest_match),
      .i_oldest_match_other(oldest_match_other),
      .i_oldest_await      (oldest_await),
      .i_await_id          (await_id),
      .i_skip_match        (skip_match),
      .i_skip_match_other  (skip_match_other),
      .i_skip_old_jump     (skip_old_jump),
      .i_skip_next         (skip_next),
      .o_layer_hot         (layer_hot),
      .o_in_event          (in_event),
      .o_restart           (restart),
      .o_opened            (opened),
      .o_open_jump         (open_jump),
      .o_done_set          (done_set),
      .o_joined_set        (joined_set),
      .o_marked_set        (marked_set),
      .o_link_error_set    (link_error_set),
      .o_mismatch_set      (mismatch_set),
      .o_jump_clear        (jump_clear),
      .o_agreed            (agreed),
      .o_next_slot         (next_slot),
      .o_expected          (expected),
      .o_last_open_id      (last_open_id),
      .o_refused_id        (refused_id),
      .o_jump_expected     (jump_expected),
      .o_last_id           (last_id),
      .o_enter_id          (enter_id),
      .o_expected_valid_nxt(expected_valid_nxt),
      .o_refused_valid_nxt (refused_valid_nxt),
      .o_last_id_valid_nxt (last_id_valid_nxt),
      .o_expected_from     (expected_from),
      .o_behind_from       (behind_from),
      .o_refused_from      (refused_from),
      .o_open_from         (open_from),
      .o_restore_old_from  (restore_old_from),
      .o_restore_new_from  (restore_new_from),
      .o_jump_expected_from(jump_expected_from),
      .o_last_id_from      (last_id_from),
      .o_last_id_await     (last_id_await),
      .o_entered           (entered),
      .o_opened_any        (opened_any),
      .o_restored_old      (restored_old),
      .o_restored_new      (restored_new),
      .o_jump_new          (jump_new),
      .o_next_hot          (next_hot),
      .o_old_jump_hot      (old_jump_hot),
      .o_rsp               (o_hdr_rsp),
      .o_layer_strobe      (header_layer_strobe),
      .o_event_strobe      (header_event_strobe),
      .o_refused_count     (header_refused_count)
  );

  // ==========================================================================
  // SLOT TABLE
  // ==========================================================================
  eam_evt_mgr_table u_table (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_active          (active_open),
      .i_released        (released),
      .i_in_event        (in_event),
      .i_layer_hot       (layer_hot),
      .i_trailer_valid   (trailer_valid),
      .i_trailer_good    (trailer_good),
      .i_overlong_reached(overlong),
      .i_out_start       (out_start_s2_r),
      .i_out_start_slot  (out_start_slot_s2_r),
      .i_flush           (flush_s2_r),
      .i_closing         (closing_r),
      .i_input_due       (input_due),
      .i_out_close       (out_close_hot_r),
      .i_report          (report_r),
      .i_opened          (opened),
      .i_open_jump       (open_jump),
      .i_done_set        (done_set),
      .i_joined_set      (joined_set),
      .i_marked_set      (marked_set),
      .i_link_error_set  (link_error_set),
      .i_mismatch_set    (mismatch_set),
      .i_jump_clear      (jump_clear),
      .i_agreed          (agreed),
      .o_rules_busy      (rules_busy),
      .o_rules_done      (rules_done),
      .o_rules_closed    (rules_closed),
      .o_busy_pre        (busy_pre),
      .o_await           (await_pre),
      .o_flushed_pre     (flushed_pre),
      .o_enc_done_pre    (enc_done_pre),
      .o_comb_done_pre   (comb_done_pre),
      .o_dup_done_pre    (dup_done_pre),
      .o_busy            (busy),
      .o_joined_raw      (joined_raw),
      .o_input_deadline  (input_deadline),
      .o_snapshot        (snapshot),
      .o_slot_status     (o_slot_status),
      .o_input_closed    (o_input_closed),
      .o_input_settled   (o_input_settled),
      .o_joined          (o_joined),
      .o_flushed         (flushed),
      .o_layer_strobe    (table_layer_strobe),
      .o_event_strobe    (table_event_strobe)
  );

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      dead[slot] = snapshot[slot].dead_layers;
    end
  end

  // ==========================================================================
  // RELEASE AND DEADLINES
  // ==========================================================================
  eam_evt_mgr_release u_release (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_release_valid (release_valid_r),
      .i_release_slot  (release_slot_r),
      .i_release_hot   (release_hot_r),
      .i_busy          (busy),
      .i_flushed       (flushed),
      .i_input_deadline(input_deadline),
      .i_snapshot      (snapshot),
      .i_busy_pre      (busy_pre),
      .i_flushed_pre   (flushed_pre),
      .i_enc_done_pre  (enc_done_pre),
      .i_comb_done_pre (comb_done_pre),
      .i_dup_done_pre  (dup_done_pre),
      .i_active        (active_open),
      .i_opened        (opened),
      .o_released      (released),
      .o_oldest_slot   (oldest_slot),
      .o_older         (older),
      .o_input_due     (input_due),
      .o_due           (o_due),
      .o_abort_enc     (o_abort_enc),
      .o_abort_comb    (o_abort_comb),
      .o_abort_dup     (o_abort_dup),
      .o_event_strobe  (release_event_strobe),
      .o_hwm_latency   (o_hwm_latency)
  );

  // ==========================================================================
  // COUNTERS
  // ==========================================================================
  // Each strobe bit comes from one place, but for skips, which the header rules and the input
  // deadline both count. The count of busy slots lags the slots by a cycle, which its high-water
  // mark does not see.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      layer_strobe_r <= '0;
      event_strobe_r <= '0;
      refused_count_r <= '0;
      hwm_slots_r <= '0;
    end else begin
      layer_strobe_r <= header_layer_strobe | table_layer_strobe;
      event_strobe_r <= header_event_strobe | table_event_strobe | release_event_strobe;
      refused_count_r <= header_refused_count;
      hwm_slots_r <= HWM_W'($countones(busy));
    end
  end

  // ==========================================================================
  // OUTPUTS
  // ==========================================================================
  assign o_snapshot = snapshot;
  assign o_slot_busy = busy;
  assign o_flushed = flushed;
  assign o_layer_strobe = layer_strobe_r;
  assign o_event_strobe = event_strobe_r;
  assign o_refused_count = refused_count_r;
  assign o_hwm_slots = hwm_slots_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  logic [SLOT_W-1:0] in_flight;
  logic [LAYERS-1:0] rsp_enters_new;

  assign in_flight = next_slot - oldest_slot;

  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      rsp_enters_new[layer] = o_hdr_rsp[layer].valid && o_hdr_rsp[layer].action == HDR_ENTER
          && o_hdr_rsp[layer].slot == next_slot - 1'b1;
    end
  end

  // Edges out of reset, for the checks that look back into it
  logic [RSP_LATENCY-1:0] out_of_reset_r;  // bit n: the last n + 1 edges were out of reset

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_of_reset_r <= '0;
    end else begin
      out_of_reset_r <= out_of_reset_r << 1 | RSP_LATENCY'(1);
    end
  end

  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_layer_checks
    // Every header is answered exactly RSP_LATENCY cycles after it leaves link_rx
    a_rsp_after_req :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) i_hdr_req[layer].valid |-> ##RSP_LATENCY o_hdr_rsp[layer].valid);
    a_rsp_only_after_req :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) out_of_reset_r[RSP_LATENCY-1] && o_hdr_rsp[layer].valid |-> $past(
        i_hdr_req[layer].valid, RSP_LATENCY
    ));

    // A layer sends one beat per cycle
    a_one_message :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) !(i_hdr_req[layer].valid && |i_close[layer].valid));

    // A close has a verdict for a restarted frame only after that frame's header
    for (genvar frame = 1; frame < CLOSE_FRAMES; frame++) begin : g_frame_checks
      a_frame_after_header :
      assert property (@(posedge i_clk) disable iff (!$sampled(
          i_rst_n
      )) out_of_reset_r[frame-1] && i_close[layer].valid[frame] |-> $past(
          i_hdr_req[layer].valid, frame
      ));
    end

    a_enter_joins :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) o_hdr_rsp[layer].valid &&
        o_hdr_rsp[layer].action != HDR_DROP |-> joined_raw[o_hdr_rsp[layer].slot][layer]);

    // A layer only ever enters a busy slot
    a_enter_busy :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) o_hdr_rsp[layer].valid &&
        o_hdr_rsp[layer].action == HDR_ENTER |-> busy[o_hdr_rsp[layer].slot]);
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_checks
    // Busy slots are exactly the ring from the oldest slot to the next slot
    a_busy_ring :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) in_flight != '0 |-> busy[slot] == (SLOT_W'(slot - oldest_slot) < in_flight));
    a_busy_ring_ends :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) in_flight == '0 |-> busy[slot] == busy[oldest_slot]);

    // A slot stays busy until out releases it, and the release frees it
    a_busy_until_release :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) busy[slot] && !(release_valid_r && release_slot_r == SLOT_W'(slot)) |=> busy[slot]);

    a_release_frees :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) release_valid_r &&
        release_slot_r == SLOT_W'(slot) |=> !busy[slot] || event_strobe_r[EV_ACCEPTED]);
  end

  // The early copy of the release and flush follows both
  a_closing_copy :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) closing_r == ({SLOTS{flush_s2_r}} | release_hot_r | out_close_hot_r));

  // out closes an event's input at most once, and only while the input was open in the cycle of
  // its decision. The close may still find the input closed by a beat of the cycles since. out
  // presents a trailer a cycle after it sees the slot settled, and releases the slot a cycle
  // after the trailer is taken.
  logic [SLOTS-1:0] out_closed_r;
  logic [SLOTS-1:0] closed_last_r;
  logic [1:0][SLOTS-1:0] settled_last_r;  // one and two cycles back

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_closed_r   <= '0;
      closed_last_r  <= '0;
      settled_last_r <= '0;
    end else begin
      out_closed_r <= (out_closed_r & ~release_hot_r)
          | (i_out_close_valid ? SLOTS'(1) << i_out_close_slot : '0);
      closed_last_r <= o_input_closed;
      settled_last_r <= {settled_last_r[0], o_input_settled};
    end
  end

  a_out_close_open :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_out_close_valid |-> busy[i_out_close_slot] && !closed_last_r[i_out_close_slot] &&
      !out_closed_r[i_out_close_slot]);

  a_release_settled :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_release_valid |-> settled_last_r[1][i_release_slot]);

  a_slot_count :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) 32'($countones(
      busy
  )) == ((in_flight == '0 && busy[oldest_slot]) ? SLOTS : 32'(in_flight)));

  // The line's reset values are cfg's
  a_reset_active :
  assert property (@(posedge i_clk) !i_rst_n |=> i_active == RESET_ACTIVE);

  // The header that opens an event enters it
  a_open_entered :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) event_strobe_r[EV_ACCEPTED] |-> rsp_enters_new != '0);
`endif

endmodule
