// Broadcast of one event at a time to the banks, in slot order, and its match end.
module eam_data_org_bcast
  import eam_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    // FIFO heads
    input  logic         [LAYERS-1:0]             i_head_valid,
    input  logic         [LAYERS-1:0][SLOT_W-1:0] i_head_slot,
    input  logic         [LAYERS-1:0]             i_head_end,
    input  logic         [LAYERS-1:0]             i_head_stub,
    input  logic         [LAYERS-1:0][  SS_W-1:0] i_head_ss,
    output logic         [LAYERS-1:0]             o_pop,
    // Layer events
    input  logic         [LAYERS-1:0]             i_start,
    input  logic         [LAYERS-1:0][SLOT_W-1:0] i_start_slot,
    input  logic         [LAYERS-1:0][ SLOTS-1:0] i_overflow,
    output logic         [ SLOTS-1:0]             o_open,
    // Slot state
    input  snapshot_t    [ SLOTS-1:0]             i_snapshot,
    input  slot_status_t [ SLOTS-1:0]             i_slot_status,
    input  logic         [ SLOTS-1:0]             i_slot_busy,
    input  logic         [ SLOTS-1:0]             i_input_closed,
    input  logic         [ SLOTS-1:0][LAYERS-1:0] i_joined,
    input  logic         [ SLOTS-1:0]             i_abort,
    // Banks
    output bcast_t       [LAYERS-1:0]             o_bcast,
    output match_end_t                            o_match_end,
    input  logic                                  i_flags_full
);

  localparam int END_GAP = BANK_LATENCY + 1;
  localparam int END_GAP_W = $clog2(END_GAP + 1);

  // ==========================================================================
  // STATE
  // ==========================================================================
  logic synced_r;
  logic synced_nxt;
  logic [SLOT_W-1:0] slot_r;
  logic [SLOT_W-1:0] slot_nxt;
  logic [SLOTS-1:0] armed_r;  // a layer has started the slot's event
  logic [SLOTS-1:0] armed_nxt;
  logic [LAYERS-1:0] done_r;  // END of the current slot popped
  logic [LAYERS-1:0] done_nxt;
  logic [LAYERS-1:0][SLOTS-1:0] discard_r;  // aborted slot, entries still to drop
  logic [LAYERS-1:0][SLOTS-1:0] discard_nxt;
  logic [SLOTS-1:0] finished_r;  // match end sent, the event takes no more STARTs
  logic [SLOTS-1:0] finished_nxt;
  logic [LAYERS-1:0][SLOTS-1:0] started_r;  // START of the slot's event here
  logic [LAYERS-1:0][SLOTS-1:0] started_nxt;
  logic [LAYERS-1:0][SLOTS-1:0] owed_r;  // joined, START still on its way
  logic [LAYERS-1:0][SLOTS-1:0] owed_nxt;
  logic [LAYERS-1:0][SLOTS-1:0] stale_r;  // START of the slot's previous event on its way
  logic [LAYERS-1:0][SLOTS-1:0] stale_nxt;
  logic [SLOTS-1:0] busy_r;
  logic [END_GAP_W-1:0] end_gap_r;
  logic [SLOTS-1:0] open_nxt;
  logic [END_GAP_W-1:0] end_gap_nxt;

  bcast_t [LAYERS-1:0] bcast_nxt;
  match_end_t match_end_nxt;

  // ==========================================================================
  // CURRENT SLOT
  // ==========================================================================
  logic [LAYERS-1:0] dead;
  logic [2:0] majority;
  logic [15:0] bank_enable;
  logic abort;
  logic [LAYERS-1:0] absent;
  logic [LAYERS-1:0] overflow;
  logic [LAYERS-1:0] drop_head;
  logic [LAYERS-1:0] take_head;
  logic [LAYERS-1:0] take_end;
  logic all_done;
  logic end_allowed;
  logic finish;
  logic [LAYERS-1:0] start;
  logic [LAYERS-1:0] start_stale;
  logic [LAYERS-1:0] start_refused;
  logic first_start;
  logic [SLOT_W-1:0] first_slot;

  assign dead = i_snapshot[slot_r].dead_layers;
  assign majority = i_snapshot[slot_r].majority;
  assign bank_enable = i_snapshot[slot_r].bank_enable;
  assign abort = i_abort[slot_r];

  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      // Dead layers and layers that never joined hold nothing of the event
      absent[layer] = dead[layer] || (i_input_closed[slot_r] && !i_joined[slot_r][layer]);
      overflow[layer] = i_overflow[layer][slot_r];

      drop_head[layer] = i_head_valid[layer] && discard_r[layer][i_head_slot[layer]];
      take_head[layer] = i_head_valid[layer] && !drop_head[layer]
          && i_head_slot[layer] == slot_r && !done_r[layer];
      take_end[layer] = take_head[layer] && i_head_end[layer];
    end

    all_done = &(done_r | absent);
    end_allowed = !i_flags_full && end_gap_r == '0;
    finish = armed_r[slot_r] && (all_done || abort) && end_allowed;
  end

  // ==========================================================================
  // POPS AND BROADCAST
  // ==========================================================================
  // An aborted slot's entries are popped without broadcast. Layers that still
  // owe entries when it finishes drop them later, up to their END.
  always_comb begin
    o_pop = drop_head | take_head;
    done_nxt = finish ? '0 : done_r | take_end;

    discard_nxt = discard_r;
    for (int layer = 0; layer < LAYERS; layer++) begin
      bcast_nxt[layer].valid = take_head[layer] && i_head_stub[layer] && !abort;
      bcast_nxt[layer].bank_enable = bank_enable;
      bcast_nxt[layer].ss = i_head_ss[layer];

      if (drop_head[layer] && i_head_end[layer]) begin
        discard_nxt[layer][i_head_slot[layer]] = 1'b0;
      end
      if (finish && i_joined[slot_r][layer] && !done_r[layer] && !take_end[layer]) begin
        discard_nxt[layer][slot_r] = 1'b1;
      end
      if (start_refused[layer]) begin
        discard_nxt[layer][i_start_slot[layer]] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // STARTS IN FLIGHT
  // ==========================================================================
  // A START reaches the broadcast several cycles after the event manager shows
  // the join, and a layer that joins just before the trailer sends it after
  // the slot has been released and maybe opened again. The joins whose START
  // has not arrived when the slot's busy bit falls are kept as stale, and the
  // next START of that layer and slot is the old event's.
  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      start_stale[layer] = i_start[layer] && stale_r[layer][i_start_slot[layer]];
    end

    for (int layer = 0; layer < LAYERS; layer++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        logic hit;
        hit = i_start[layer] && i_start_slot[layer] == SLOT_W'(slot);
        started_nxt[layer][slot] = i_slot_busy[slot]
            && (started_r[layer][slot] || hit && !stale_r[layer][slot]);
        owed_nxt[layer][slot] = i_joined[slot][layer] && !started_nxt[layer][slot];
        if (stale_r[layer][slot]) begin
          stale_nxt[layer][slot] = !hit;
        end else begin
          stale_nxt[layer][slot] = busy_r[slot] && !i_slot_busy[slot] && owed_r[layer][slot]
              && !hit;
        end
      end
    end
  end

  // ==========================================================================
  // SLOT SEQUENCE
  // ==========================================================================
  // An abort finishes a slot while its input is open, so a layer can still
  // join the event and send its START. A finished slot refuses every START up
  // to the next opening in the slot, and so does every slot for a stale START.
  // The layer's entries of a refused START are dropped up to its END. Arming
  // the slot with it would clear the other layers' rows and leave the entries
  // at the head of the layer's FIFO, or take them for the next event's.
  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      start_refused[layer] = i_start[layer] && (start_stale[layer]
          || finished_r[i_start_slot[layer]] || finish && i_start_slot[layer] == slot_r);
      start[layer] = i_start[layer] && !start_refused[layer];
    end

    // A new event in the slot clears it, also against a finish in that cycle
    finished_nxt = finished_r;
    if (finish) begin
      finished_nxt[slot_r] = 1'b1;
    end
    finished_nxt = finished_nxt & ~(i_slot_busy & ~busy_r);
  end

  // The slot sequence starts at the first event after reset, whichever slot
  // it took. Six starts in one cycle are taken in layer order, as opened.
  always_comb begin
    first_start = 1'b0;
    first_slot  = '0;
    for (int layer = LAYERS - 1; layer >= 0; layer--) begin
      if (start[layer]) begin
        first_start = 1'b1;
        first_slot  = i_start_slot[layer];
      end
    end

    armed_nxt = armed_r;
    if (finish) begin
      armed_nxt[slot_r] = 1'b0;
    end
    open_nxt = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (start[layer]) begin
        armed_nxt[i_start_slot[layer]] = 1'b1;
        open_nxt[i_start_slot[layer]]  = !armed_r[i_start_slot[layer]];
      end
    end

    synced_nxt = synced_r || first_start;
    if (!synced_r) begin
      slot_nxt = first_slot;
    end else if (finish) begin
      slot_nxt = slot_r + 1'b1;
    end else begin
      slot_nxt = slot_r;
    end

    if (finish) begin
      end_gap_nxt = END_GAP_W'(END_GAP);
    end else if (end_gap_r != '0) begin
      end_gap_nxt = end_gap_r - 1'b1;
    end else begin
      end_gap_nxt = end_gap_r;
    end
  end

  // ==========================================================================
  // MATCH END
  // ==========================================================================
  always_comb begin
    match_end_nxt.valid = finish;
    match_end_nxt.slot = slot_r;
    match_end_nxt.enabled = ~dead & ~i_slot_status[slot_r].invalid_layers & ~overflow;
    match_end_nxt.majority = majority;
    match_end_nxt.bank_enable = bank_enable;
    match_end_nxt.count_freeze = i_snapshot[slot_r].count_freeze;
    match_end_nxt.count_clear = i_snapshot[slot_r].count_clear;
  end

  // ==========================================================================
  // REGISTERS
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      synced_r <= 1'b0;
      slot_r <= '0;
      armed_r <= '0;
      done_r <= '0;
      discard_r <= '0;
      finished_r <= '0;
      started_r <= '0;
      owed_r <= '0;
      stale_r <= '0;
      busy_r <= '0;
      end_gap_r <= '0;
      o_bcast <= '0;
      o_match_end <= '0;
      o_open <= '0;
    end else begin
      synced_r <= synced_nxt;
      slot_r <= slot_nxt;
      armed_r <= armed_nxt;
      done_r <= done_nxt;
      discard_r <= discard_nxt;
      finished_r <= finished_nxt;
      started_r <= started_nxt;
      owed_r <= owed_nxt;
      stale_r <= stale_nxt;
      busy_r <= i_slot_busy;
      end_gap_r <= end_gap_nxt;
      o_bcast <= bcast_nxt;
      o_match_end <= match_end_nxt;
      o_open <= open_nxt;
    end
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (o_pop & ~i_head_valid) == '0);

  a_end_gap :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) o_match_end.valid |=> !o_match_end.valid [* END_GAP])
  else $error("match end within %0d cycles of the last one", END_GAP);

  a_end_flags_free :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) finish |-> !i_flags_full);

  // Every superstrip of a finished event was broadcast before its match end
  a_end_after_bcast :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) finish && !abort |-> take_head == '0);

  a_entry_armed :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) take_head != '0 |-> armed_r[slot_r])
  else $error("entry of slot %0d before its event started", slot_r);

  // Every layer's frames in START order, each with the slot and whether its
  // entries are to be dropped, so that every pop is checked against the frame
  // it belongs to
  localparam int FRAMES = 32;

  logic [LAYERS-1:0][FRAMES-1:0][SLOT_W-1:0] frame_slot_r;
  logic [LAYERS-1:0][FRAMES-1:0] frame_drop_r;
  int frame_head_r[LAYERS];
  int frame_count_r[LAYERS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int layer = 0; layer < LAYERS; layer++) begin
        frame_head_r[layer]  <= 0;
        frame_count_r[layer] <= 0;
      end
    end else begin
      for (int layer = 0; layer < LAYERS; layer++) begin
        automatic int head = frame_head_r[layer];
        automatic int count = frame_count_r[layer];
        if (o_pop[layer]) begin
          a_frame_popped :
          assert (count > 0 && i_head_slot[layer] == frame_slot_r[layer][head]
              && drop_head[layer] == frame_drop_r[layer][head])
          else
            $error(
                "layer %0d pops an entry of slot %0d (%s) in frame of slot %0d (%s)",
                layer,
                i_head_slot[layer],
                drop_head[layer] ? "dropped" : "taken",
                frame_slot_r[layer][head],
                frame_drop_r[layer][head] ? "to drop" : "to take"
            );
          if (i_head_end[layer]) begin
            head  = (head + 1) % FRAMES;
            count = count - 1;
          end
        end
        if (finish) begin
          for (int frame = 0; frame < FRAMES; frame++) begin
            if (frame_slot_r[layer][frame] == slot_r) begin
              frame_drop_r[layer][frame] <= 1'b1;
            end
          end
        end
        if (i_start[layer]) begin
          a_frame_room : assert (count < FRAMES);
          frame_slot_r[layer][(head+count)%FRAMES] <= i_start_slot[layer];
          frame_drop_r[layer][(head+count)%FRAMES] <= start_refused[layer];
          count = count + 1;
        end
        frame_head_r[layer]  <= head;
        frame_count_r[layer] <= count;
      end
    end
  end

  // A START is the slot's event's when a join is owed, or the previous event's
  // when it is stale, and only one old START per layer and slot is in flight
  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_start_checks
    a_start_owed :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) i_start[layer] |-> owed_r[layer][i_start_slot[layer]] || start_stale[layer])
    else $error("layer %0d START of slot %0d without a join", layer, i_start_slot[layer]);

    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      a_one_stale :
      assert property (@(posedge i_clk) disable iff (!$sampled(
          i_rst_n
      )) busy_r[slot] && !i_slot_busy[slot] && owed_r[layer][slot] |-> !stale_r[layer][slot])
      else $error("layer %0d has two old STARTs of slot %0d in flight", layer, slot);
    end
  end

  // A finished slot is never armed again, and an entry of its event at a FIFO
  // head is dropped at once, never broadcast
  a_finished_unarmed :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (finished_r & armed_r) == '0)
  else $error("finished slot armed again");

  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_finished_head
    a_finished_head_dropped :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) i_head_valid[layer] && finished_r[i_head_slot[layer]] |-> drop_head[layer])
    else
      $error("layer %0d FIFO head holds an entry of finished slot %0d", layer, i_head_slot[layer]);
  end

  a_finished_not_broadcast :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) take_head != '0 |-> !finished_r[slot_r]);

  logic [LAYERS-1:0] missing;
  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      missing[layer] = i_joined[slot_r][layer] && !started_r[layer][slot_r];
    end
  end

  a_normal_finish_started :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) finish && !abort |-> missing == '0)
  else $error("slot %0d finished without an abort while a joined layer had not started", slot_r);

  a_start_unsynced :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) !synced_r |-> armed_r == '0);
`endif

endmodule
