// Slot table of the event manager: per-slot layers, status, counts and stage progress.
module eam_evt_mgr_table
  import eam_pkg::*;
(
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  snapshot_t                                       i_active,
    // Release, trailers, output start, flush and input deadline
    input  logic           [     SLOTS-1:0]                 i_released,
    input  logic           [    LAYERS-1:0]                 i_in_event,
    input  logic           [    LAYERS-1:0][     SLOTS-1:0] i_layer_hot,
    input  logic           [    LAYERS-1:0]                 i_trailer_valid,
    input  logic           [    LAYERS-1:0]                 i_trailer_good,
    input  logic           [    LAYERS-1:0]                 i_overlong_reached,
    input  logic                                            i_out_start,
    input  logic           [    SLOT_W-1:0]                 i_out_start_slot,
    input  logic                                            i_flush,
    input  logic           [     SLOTS-1:0]                 i_closing,
    input  logic           [     SLOTS-1:0]                 i_input_due,
    input  logic           [     SLOTS-1:0]                 i_out_close,
    input  stage_report_t  [    LAYERS+2:0]                 i_report,
    // Writes of the header rules
    input  logic           [     SLOTS-1:0]                 i_opened,
    input  logic                                            i_open_jump,
    input  logic           [     SLOTS-1:0][    LAYERS-1:0] i_done_set,
    input  logic           [     SLOTS-1:0][    LAYERS-1:0] i_joined_set,
    input  logic           [     SLOTS-1:0][    LAYERS-1:0] i_marked_set,
    input  logic           [     SLOTS-1:0]                 i_link_error_set,
    input  logic           [     SLOTS-1:0]                 i_mismatch_set,
    input  logic           [     SLOTS-1:0]                 i_jump_clear,
    input  logic           [     SLOTS-1:0][EVENT_ID_W-1:0] i_agreed,
    // Table as the header rules see it
    output logic           [     SLOTS-1:0]                 o_rules_busy,
    output logic           [     SLOTS-1:0][    LAYERS-1:0] o_rules_done,
    output logic           [     SLOTS-1:0][    LAYERS-1:0] o_rules_closed,
    // Table ahead of the header rules
    output logic           [     SLOTS-1:0]                 o_busy_pre,
    output logic           [     SLOTS-1:0][    LAYERS-1:0] o_await,
    output logic           [     SLOTS-1:0]                 o_flushed_pre,
    output logic           [     SLOTS-1:0]                 o_enc_done_pre,
    output logic           [     SLOTS-1:0]                 o_comb_done_pre,
    output logic           [     SLOTS-1:0]                 o_dup_done_pre,
    // Registered table
    output logic           [     SLOTS-1:0]                 o_busy,
    output logic           [     SLOTS-1:0][    LAYERS-1:0] o_joined_raw,
    output logic           [     SLOTS-1:0]                 o_input_deadline,
    output snapshot_t      [     SLOTS-1:0]                 o_snapshot,
    output slot_status_t   [     SLOTS-1:0]                 o_slot_status,
    output logic           [     SLOTS-1:0]                 o_input_closed,
    output logic           [     SLOTS-1:0]                 o_input_settled,
    output logic           [     SLOTS-1:0][    LAYERS-1:0] o_joined,
    output logic           [     SLOTS-1:0]                 o_flushed,
    // Counters
    output layer_strobes_t [    LAYERS-1:0]                 o_layer_strobe,
    output logic           [EV_STROBES-1:0]                 o_event_strobe
);

  localparam int REPORTERS = LAYERS + 3;
  localparam int REP_ENC = LAYERS;
  localparam int REP_COMB = LAYERS + 1;
  localparam int REP_DUP = LAYERS + 2;

  // A stub taken in the cycle of the close reaches the table through the data organizer 14 cycles
  // after the table closed the input. The slot shows settled from the next cycle, whose status
  // holds it, and out presents the trailer a cycle later.
  localparam int SETTLE_LAST = INPUT_SETTLE - 4;
  localparam int SETTLE_W = $clog2(SETTLE_LAST + 1);

  localparam logic [STATUS_W-1:0] DEADLINE_BITS = STATUS_W'((1 << ST_ENC_DEADLINE)
      | (1 << ST_COMB_DEADLINE) | (1 << ST_DUP_DEADLINE));

  // ==========================================================================
  // SIGNALS
  // ==========================================================================
  logic [SLOTS-1:0] busy_r, busy_nxt, busy_pre;
  snapshot_t [SLOTS-1:0] snapshot_r, snapshot_nxt;
  logic [SLOTS-1:0][LAYERS-1:0] joined_r, joined_nxt;
  logic [SLOTS-1:0][LAYERS-1:0] done_r, done_nxt, done_pre;  // left or skipped
  logic [SLOTS-1:0][LAYERS-1:0] closed_pre;  // done but for this cycle's trailers
  logic [SLOTS-1:0][LAYERS-1:0] await_pre;  // busy, live, neither joined nor done
  logic [SLOTS-1:0][LAYERS-1:0] good_r, good_nxt, good_pre;  // left by a good trailer
  logic [SLOTS-1:0][LAYERS-1:0] marked_r, marked_nxt, marked_pre;  // made invalid after joining
  logic [SLOTS-1:0][STATUS_W-1:0] status_r, status_nxt, status_pre;
  logic [SLOTS-1:0][ROAD_COUNT_W-1:0] roads_r, roads_nxt, roads_pre;
  logic [SLOTS-1:0][COMB_COUNT_W-1:0] combs_r, combs_nxt, combs_pre;
  logic [SLOTS-1:0] enc_done_r, enc_done_nxt, enc_done_pre;
  logic [SLOTS-1:0] comb_done_r, comb_done_nxt, comb_done_pre;
  logic [SLOTS-1:0] dup_done_r, dup_done_nxt, dup_done_pre;
  logic [SLOTS-1:0] flushed_r, flushed_nxt, flushed_pre;
  logic [SLOTS-1:0] started_r, started_nxt, started_pre;  // output has presented its first beat

  // Table as the header rules see it
  logic [SLOTS-1:0] rules_busy;
  logic [SLOTS-1:0][LAYERS-1:0] rules_done;
  logic [SLOTS-1:0][LAYERS-1:0] rules_closed;
  logic [SLOTS-1:0][LAYERS-1:0] trailer_set;
  logic [SLOTS-1:0] rules_deadline;

  // Outputs
  logic [SLOTS-1:0] input_closed_r, input_closed_nxt;
  logic [SLOTS-1:0][SETTLE_W-1:0]
      settle_age_r, settle_age_nxt;  // cycles since the close, saturating
  logic [SLOTS-1:0] settled_r;
  logic [SLOTS-1:0][LAYERS-1:0] joined_out_r, joined_out_nxt;
  logic [SLOTS-1:0][LAYERS-1:0] invalid_r, invalid_nxt;

  layer_strobes_t [LAYERS-1:0] layer_strobe;
  logic [EV_STROBES-1:0] event_strobe;
  logic [SLOT_W-1:0] current;
  logic [SLOTS-1:0] deadline_close;
  logic [REPORTERS-1:0] report_hit;
  logic [STATUS_W-1:0] report_status;
  logic [LAYERS-1:0] report_invalid;
  logic [SLOTS-1:0] deadline_hit;
  logic [LAYERS-1:0] live;

  // ==========================================================================
  // AHEAD OF THE HEADER RULES
  // ==========================================================================
  always_comb begin
    busy_pre = busy_r;
    done_pre = done_r;
    closed_pre = done_r;
    good_pre = good_r;
    marked_pre = marked_r;
    status_pre = status_r;
    roads_pre = roads_r;
    combs_pre = combs_r;
    enc_done_pre = enc_done_r;
    comb_done_pre = comb_done_r;
    dup_done_pre = dup_done_r;
    flushed_pre = flushed_r;
    started_pre = started_r;
    layer_strobe = '0;
    event_strobe = '0;

    // Release
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (i_released[slot]) begin
        busy_pre[slot] = 1'b0;
        done_pre[slot] = '1;
        closed_pre[slot] = '1;
        flushed_pre[slot] = 1'b0;
        started_pre[slot] = 1'b0;
      end
    end

    // Trailers and overlong flags. A flag comes with a stub ahead of the layer's leave, so it
    // counts however the layer leaves.
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int layer = 0; layer < LAYERS; layer++) begin
        if (i_trailer_valid[layer] && i_in_event[layer] && i_layer_hot[layer][slot]) begin
          done_pre[slot][layer] = 1'b1;
          good_pre[slot][layer] = i_trailer_good[layer];
          if (!i_trailer_good[layer]) begin
            status_pre[slot][ST_LINK_ERROR] = 1'b1;
          end
        end
        if (i_overlong_reached[layer] && i_in_event[layer] && i_layer_hot[layer][slot]) begin
          status_pre[slot][ST_OVERLONG] = 1'b1;
        end
      end
    end

    // Output start. It comes through the same input stages as the flush and acts first, so a
    // flush that meets the first beat of an event at the ports leaves that event alone.
    current = i_out_start_slot;
    if (i_out_start && busy_pre[current]) begin
      started_pre[current] = 1'b1;
    end

    // Soft flush closes the input of every busy slot and ends the work of those not started
    if (i_flush) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (busy_pre[slot]) begin
          done_pre[slot]   = '1;
          closed_pre[slot] = '1;
        end
        if (busy_pre[slot] && !started_pre[slot]) begin
          flushed_pre[slot] = 1'b1;
          status_pre[slot] = status_pre[slot] & ~DEADLINE_BITS;
          status_pre[slot][ST_FLUSHED] = 1'b1;
        end
      end
    end

    // Input deadline. Every live layer is marked done without looking at the others, so the
    // done bits that the header rules read do not wait for every layer's trailer. Layers that
    // were done already keep their bit, and only the status and counters need the others.
    for (int slot = 0; slot < SLOTS; slot++) begin
      live = ~snapshot_r[slot].dead_layers;
      deadline_close[slot] = i_input_due[slot] && busy_pre[slot] && !flushed_pre[slot];
      deadline_hit[slot] = deadline_close[slot] && |(live & ~done_pre[slot]);
      if (deadline_hit[slot]) begin
        status_pre[slot][ST_INPUT_DEADLINE] = 1'b1;
        for (int layer = 0; layer < LAYERS; layer++) begin
          if (live[layer] && !done_pre[slot][layer]) begin
            if (joined_r[slot][layer]) begin
              layer_strobe[layer][CLS_MISSING_TRAILER] = 1'b1;
            end else begin
              layer_strobe[layer][CLS_SKIPPED] = 1'b1;
            end
          end
        end
      end
      if (deadline_close[slot]) begin
        done_pre[slot]   = done_pre[slot] | live;
        closed_pre[slot] = closed_pre[slot] | live;
      end
    end

    // Close by the trailer. It comes after the input deadline of its cycle, which then counts.
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (i_out_close[slot] && busy_pre[slot]) begin
        done_pre[slot]   = '1;
        closed_pre[slot] = '1;
      end
    end

    // Stage reports, gathered per slot
    for (int slot = 0; slot < SLOTS; slot++) begin
      report_status  = '0;
      report_invalid = '0;
      for (int reporter = 0; reporter < REPORTERS; reporter++) begin
        report_hit[reporter] = i_report[reporter].valid
            && i_report[reporter].slot == SLOT_W'(slot) && busy_pre[slot];
        if (report_hit[reporter]) begin
          report_status  = report_status | i_report[reporter].status;
          report_invalid = report_invalid | i_report[reporter].invalid;
        end
      end
      status_pre[slot] = status_pre[slot]
          | (report_status & ~(flushed_pre[slot] ? DEADLINE_BITS : '0));
      marked_pre[slot] = marked_pre[slot] | report_invalid;
      if (report_hit[REP_ENC]) begin
        roads_pre[slot] = i_report[REP_ENC].count[ROAD_COUNT_W-1:0];
        enc_done_pre[slot] = 1'b1;
        event_strobe[EV_ENC_DEADLINE] = i_report[REP_ENC].status[ST_ENC_DEADLINE]
            && !flushed_pre[slot];
      end
      if (report_hit[REP_COMB]) begin
        combs_pre[slot] = i_report[REP_COMB].count;
        comb_done_pre[slot] = 1'b1;
        event_strobe[EV_COMB_DEADLINE] = i_report[REP_COMB].status[ST_COMB_DEADLINE]
            && !flushed_pre[slot];
      end
      // out counts the dup deadline bit at the trailer, where its own cut sets it too
      if (report_hit[REP_DUP]) begin
        dup_done_pre[slot] = 1'b1;
      end
    end
  end

  // The rules read each slot's done bits as one OR of this cycle's changes, so that the release,
  // output start and flush do not pass through the steps above on their way to the rules.
  // Release, flush and out's close set every bit, and the deadline needs the flushed bit only of
  // earlier flushes. The three reach the rules as one register per slot, set a cycle ahead, which
  // keeps the flush's fan-out off the start of the rules.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      rules_busy[slot] = busy_r[slot] && !i_released[slot];
      rules_deadline[slot] = i_input_due[slot] && busy_r[slot] && !flushed_r[slot];
      for (int layer = 0; layer < LAYERS; layer++) begin
        trailer_set[slot][layer] = i_trailer_valid[layer] && i_in_event[layer]
            && i_layer_hot[layer][slot];
      end
      rules_closed[slot] = done_r[slot] | {LAYERS{i_closing[slot] && busy_r[slot]}}
          | (~snapshot_r[slot].dead_layers & {LAYERS{rules_deadline[slot]}});
      rules_done[slot] = rules_closed[slot] | trailer_set[slot];
    end
  end

  // Slots that await a layer, from the registers. A trailer only closes a joined layer, and
  // a slot that the deadline finds with every live layer done already awaits none.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      await_pre[slot] = ~snapshot_r[slot].dead_layers & ~joined_r[slot] & ~done_r[slot]
          & {LAYERS{busy_r[slot] && !i_closing[slot] && !(i_input_due[slot] && !flushed_r[slot])}};
    end
  end

  // ==========================================================================
  // HEADER WRITES
  // ==========================================================================
  // An opening starts its slot afresh, and the header rules' writes land on top
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (i_opened[slot]) begin
        busy_nxt[slot] = 1'b1;
        snapshot_nxt[slot] = i_active;
        joined_nxt[slot] = i_joined_set[slot];
        done_nxt[slot] = i_done_set[slot];
        good_nxt[slot] = '0;
        marked_nxt[slot] = i_marked_set[slot];
        status_nxt[slot] = '0;
        status_nxt[slot][ST_ID_JUMP] = i_open_jump;
        roads_nxt[slot] = '0;
        combs_nxt[slot] = '0;
        enc_done_nxt[slot] = 1'b0;
        comb_done_nxt[slot] = 1'b0;
        dup_done_nxt[slot] = 1'b0;
        flushed_nxt[slot] = 1'b0;
        started_nxt[slot] = 1'b0;
      end else begin
        busy_nxt[slot] = busy_pre[slot];
        snapshot_nxt[slot] = snapshot_r[slot];
        joined_nxt[slot] = joined_r[slot] | i_joined_set[slot];
        done_nxt[slot] = done_pre[slot] | i_done_set[slot];
        good_nxt[slot] = good_pre[slot];
        marked_nxt[slot] = marked_pre[slot] | i_marked_set[slot];
        status_nxt[slot] = status_pre[slot];
        roads_nxt[slot] = roads_pre[slot];
        combs_nxt[slot] = combs_pre[slot];
        enc_done_nxt[slot] = enc_done_pre[slot];
        comb_done_nxt[slot] = comb_done_pre[slot];
        dup_done_nxt[slot] = dup_done_pre[slot];
        flushed_nxt[slot] = flushed_pre[slot];
        started_nxt[slot] = started_pre[slot];
      end
      if (i_link_error_set[slot]) begin
        status_nxt[slot][ST_LINK_ERROR] = 1'b1;
      end
      if (i_mismatch_set[slot]) begin
        status_nxt[slot][ST_ID_MISMATCH] = 1'b1;
      end
      if (i_jump_clear[slot]) begin
        status_nxt[slot][ST_ID_JUMP] = 1'b0;
      end
    end
  end

  // Outputs to other units, registered from the next state
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      input_closed_nxt[slot] = busy_nxt[slot] && &(done_nxt[slot] | snapshot_nxt[slot].dead_layers);
      joined_out_nxt[slot] = joined_nxt[slot] & {LAYERS{busy_nxt[slot]}};
      invalid_nxt[slot] = ~snapshot_nxt[slot].dead_layers & ~(good_nxt[slot] & ~marked_nxt[slot])
          & {LAYERS{busy_nxt[slot]}};
    end
  end

  // ==========================================================================
  // SETTLE
  // ==========================================================================
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!input_closed_r[slot] || i_released[slot]) begin
        settle_age_nxt[slot] = '0;
      end else if (settle_age_r[slot] != SETTLE_W'(SETTLE_LAST)) begin
        settle_age_nxt[slot] = settle_age_r[slot] + 1'b1;
      end else begin
        settle_age_nxt[slot] = settle_age_r[slot];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_age_r <= '0;
      settled_r <= '0;
    end else begin
      settle_age_r <= settle_age_nxt;
      for (int slot = 0; slot < SLOTS; slot++) begin
        settled_r[slot] <= settle_age_nxt[slot] == SETTLE_W'(SETTLE_LAST);
      end
    end
  end

  // ==========================================================================
  // STATE
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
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
      joined_out_r <= '0;
      invalid_r <= '0;
    end else begin
      busy_r <= busy_nxt;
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
      joined_out_r <= joined_out_nxt;
      invalid_r <= invalid_nxt;
    end
  end

  // ==========================================================================
  // OUTPUTS
  // ==========================================================================
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_input_deadline[slot] = status_r[slot][ST_INPUT_DEADLINE];
      o_slot_status[slot] = '{
          event_id: i_agreed[slot],
          status: status_r[slot],
          invalid_layers: invalid_r[slot],
          roads: roads_r[slot],
          combs: combs_r[slot]
      };
    end
  end

  assign o_busy_pre = busy_pre;
  assign o_rules_busy = rules_busy;
  assign o_rules_done = rules_done;
  assign o_rules_closed = rules_closed;
  assign o_await = await_pre;
  assign o_flushed_pre = flushed_pre;
  assign o_enc_done_pre = enc_done_pre;
  assign o_comb_done_pre = comb_done_pre;
  assign o_dup_done_pre = dup_done_pre;
  assign o_busy = busy_r;
  assign o_joined_raw = joined_r;
  assign o_snapshot = snapshot_r;
  assign o_input_closed = input_closed_r;
  assign o_input_settled = settled_r;
  assign o_joined = joined_out_r;
  assign o_flushed = flushed_r;
  assign o_layer_strobe = layer_strobe;
  assign o_event_strobe = event_strobe;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  logic [LAYERS-1:0][SLOTS-1:0] joined_column;
  logic [LAYERS-1:0][SLOTS-1:0] done_column;

  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        joined_column[layer][slot] = joined_r[slot][layer];
        done_column[layer][slot]   = done_r[slot][layer];
      end
    end
  end

  // The early copy of the release and flush matches both on every busy slot
  a_closing_exact :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) (i_closing & busy_r) == (i_released | ({SLOTS{i_flush}} & busy_r) | (i_out_close & busy_r)));

  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_layer_checks
    // A layer inside an event is joined to a busy slot whose input it holds open
    a_layer_in_busy_slot :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) i_in_event[layer] |-> $onehot(
        i_layer_hot[layer]
    ) && (i_layer_hot[layer] & ~(busy_r & joined_column[layer] & ~done_column[layer])) == '0);
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_checks
    a_input_closed_busy :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) input_closed_r[slot] |-> busy_r[slot]);

    // The rules' view equals the table after the steps ahead of the rules
    a_rules_view :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) rules_busy[slot] == busy_pre[slot] && rules_done[slot] == done_pre[slot] &&
        rules_closed[slot] == closed_pre[slot]);
  end

  // No effect of an input beat reaches a slot after it has settled. An effect of this cycle shows
  // in the status of the next, so the slot must not show settled in this one.
  logic [SLOTS-1:0] input_effect;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      input_effect[slot] = |trailer_set[slot] || deadline_hit[slot] || (!i_opened[slot]
          && |{i_done_set[slot], i_joined_set[slot], i_marked_set[slot], i_link_error_set[slot],
               i_mismatch_set[slot], i_jump_clear[slot]});
      for (int layer = 0; layer < LAYERS; layer++) begin
        input_effect[slot] = input_effect[slot] || i_overlong_reached[layer] && i_in_event[layer]
            && i_layer_hot[layer][slot];
        input_effect[slot] = input_effect[slot] || i_report[layer].valid
            && i_report[layer].slot == SLOT_W'(slot) && busy_r[slot];
      end
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_settle_checks
    a_effect_before_settled :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) input_effect[slot] |-> !settled_r[slot]);

    a_settled_closed :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) settled_r[slot] |-> busy_r[slot] && input_closed_r[slot]);
  end

  // Reports name busy slots
  for (genvar reporter = 0; reporter < REPORTERS; reporter++) begin : g_report_checks
    a_report_busy :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) i_report[reporter].valid |-> busy_r[i_report[reporter].slot]);
  end

  // The output starts once per event, on a busy slot, and a started event is never flushed
  a_start_busy :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_out_start |-> busy_r[i_out_start_slot] && !started_r[i_out_start_slot]);

  a_flush_spares_started :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) 1'b1 |=> (flushed_r & ~$past(
      flushed_r
  ) & started_r) == '0);

  // An opening replaces the whole slot, so it must find the slot free
  a_open_into_free :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (i_opened & busy_pre) == '0);

  // The awaiting bits taken from the registers equal those of the table ahead of the rules
  logic [SLOTS-1:0][LAYERS-1:0] await_check;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      await_check[slot] = ~snapshot_r[slot].dead_layers & ~joined_r[slot] & ~closed_pre[slot]
          & {LAYERS{busy_pre[slot]}};
    end
  end

  a_await_exact :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) await_pre == await_check);
`endif

endmodule
