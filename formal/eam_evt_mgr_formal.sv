// Formal harness of the event manager: slots open in ring order and are freed only by release.
module eam_evt_mgr_formal
  import eam_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input snapshot_t                  i_active,
    input logic                       i_run,
    input logic                       i_flush,
    input hdr_req_t      [LAYERS-1:0] i_hdr_req,
    input layer_close_t  [LAYERS-1:0] i_close,
    input stage_report_t [LAYERS+2:0] i_report,
    input logic                       i_release,
    input logic                       i_out_close,
    input logic          [SLOT_W-1:0] i_out_close_slot
);

  localparam int REPORTERS = LAYERS + 3;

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
  // REFERENCE RING
  // ==========================================================================
  logic [SLOTS-1:0] ref_busy_r;
  logic [SLOT_W-1:0] ref_next_r;
  logic [SLOT_W-1:0] ref_oldest_r;
  logic pending_valid_r;  // released last cycle, still busy in the unit
  logic [SLOT_W-1:0] pending_slot_r;

  logic [SLOTS-1:0] opened;
  logic [SLOTS-1:0] pending;
  logic [SLOTS-1:0] live;
  logic [SLOTS-1:0] released;
  logic [SLOTS-1:0] held;  // busy in the unit
  logic release_valid;

  logic [SLOTS-1:0] slot_busy;
  logic [SLOTS-1:0] input_closed;
  logic [SLOTS-1:0] input_settled;
  logic [SLOTS-1:0] closed_last_r;
  logic [SLOTS-1:0] settled_last_r;
  logic [SLOTS-1:0] out_closed_r;  // out has closed the input of the event in the slot
  logic out_close_valid;
  logic [EV_STROBES-1:0] event_strobe;
  hdr_rsp_t [LAYERS-1:0] hdr_rsp;

  // Openings show as the accepted strobe, and each takes the slot after the last one taken
  assign opened = event_strobe[EV_ACCEPTED] ? SLOTS'(1) << ref_next_r : '0;
  assign pending = pending_valid_r ? SLOTS'(1) << pending_slot_r : '0;
  assign live = ref_busy_r | opened;
  assign held = live | pending;

  // Out releases the oldest event once its trailer has left, which it presents only once the slot
  // has settled. It closes an input at most once per event, only while the input showed open in
  // the cycle of its decision.
  assign release_valid = i_release && live[ref_oldest_r] && settled_last_r[ref_oldest_r];
  assign released = release_valid ? SLOTS'(1) << ref_oldest_r : '0;
  assign out_close_valid = i_out_close && slot_busy[i_out_close_slot]
      && !closed_last_r[i_out_close_slot] && !out_closed_r[i_out_close_slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      closed_last_r  <= '0;
      settled_last_r <= '0;
      out_closed_r   <= '0;
    end else begin
      closed_last_r <= input_closed;
      settled_last_r <= input_settled;
      out_closed_r <= (out_closed_r & ~pending)
          | (out_close_valid ? SLOTS'(1) << i_out_close_slot : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_busy_r <= '0;
      ref_next_r <= '0;
      ref_oldest_r <= '0;
      pending_valid_r <= 1'b0;
      pending_slot_r <= '0;
    end else begin
      ref_busy_r <= live & ~released;
      ref_next_r <= ref_next_r + SLOT_W'(event_strobe[EV_ACCEPTED]);
      ref_oldest_r <= ref_oldest_r + SLOT_W'(release_valid);
      pending_valid_r <= release_valid;
      pending_slot_r <= ref_oldest_r;
    end
  end

  // ==========================================================================
  // STIMULUS
  // ==========================================================================
  layer_close_t [LAYERS-1:0] close;
  stage_report_t [REPORTERS-1:0] report;
  logic [LAYERS-1:0][CLOSE_FRAMES-1:1] header_history_r;  // headers of the last cycles

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      header_history_r <= '0;
    end else begin
      for (int layer = 0; layer < LAYERS; layer++) begin
        header_history_r[layer] <= {
          header_history_r[layer][CLOSE_FRAMES-2:1], i_hdr_req[layer].valid
        };
      end
    end
  end

  // A layer sends one message a cycle, a close has a restarted frame only after that frame's
  // header, and stages report only on events not yet released
  always_comb begin
    close  = i_close;
    report = i_report;
    for (int layer = 0; layer < LAYERS; layer++) begin
      close[layer].valid = i_close[layer].valid & {header_history_r[layer], 1'b1}
          & {CLOSE_FRAMES{!i_hdr_req[layer].valid}};
    end
    for (int reporter = 0; reporter < REPORTERS; reporter++) begin
      report[reporter].valid = i_report[reporter].valid && live[i_report[reporter].slot];
    end
  end

  eam_evt_mgr u_evt_mgr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_active         (i_active),
      .i_run            (i_run),
      .i_flush          (i_flush),
      .i_hdr_req        (i_hdr_req),
      .o_hdr_rsp        (hdr_rsp),
      .i_close          (close),
      .o_layer_abort    (),
      .i_report         (report),
      .i_release_valid  (release_valid),
      .i_release_slot   (ref_oldest_r),
      .i_out_start_valid(1'b0),
      .i_out_start_slot ('0),
      .i_out_close_valid(out_close_valid),
      .i_out_close_slot (i_out_close_slot),
      .o_snapshot       (),
      .o_slot_status    (),
      .o_slot_busy      (slot_busy),
      .o_input_closed   (input_closed),
      .o_input_settled  (input_settled),
      .o_joined         (),
      .o_abort_enc      (),
      .o_abort_comb     (),
      .o_abort_dup      (),
      .o_flushed        (),
      .o_due            (),
      .o_layer_strobe   (),
      .o_event_strobe   (event_strobe),
      .o_refused_count  (),
      .o_hwm_slots      (),
      .o_hwm_latency    ()
  );

  // ==========================================================================
  // PROPERTIES
  // ==========================================================================
  logic [LAYERS-1:0] enters_opened;

  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      enters_opened[layer] = hdr_rsp[layer].valid && hdr_rsp[layer].action == HDR_ENTER
          && hdr_rsp[layer].slot == ref_next_r;
    end
  end

  // Busy slots are the opened ones not yet released, with a release taking two cycles
  p_busy_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_busy == held);

  // An event opens only into a slot that is free in the unit, so at most eight are busy
  p_open_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (opened & (ref_busy_r | pending)) == '0);

  // The header that opens an event enters it
  p_open_entered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !event_strobe[EV_ACCEPTED] || enters_opened != '0);

  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_layer
    // A layer only ever enters a busy slot
    p_enter_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(hdr_rsp[layer].valid && hdr_rsp[layer].action == HDR_ENTER)
        || held[hdr_rsp[layer].slot]);
  end

  // The unit's own pointers follow the reference
  p_oldest_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_evt_mgr.u_release.oldest_slot_r == (pending_valid_r ? pending_slot_r : ref_oldest_r));

  p_next_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_evt_mgr.u_header.next_slot_r == ref_next_r + SLOT_W'(event_strobe[EV_ACCEPTED]));

  // The one-hot copies of the slots and the early copy of the release and flush follow their
  // sources. Induction needs them stated, because an unreached state may hold any pair.
  p_hot_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_evt_mgr.u_header.next_hot_r == SLOTS'(1) << u_evt_mgr.u_header.next_slot_r
      && u_evt_mgr.u_header.jump_hot_r == SLOTS'(1) << u_evt_mgr.u_header.jump_slot_r);

  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_layer_slot
    p_hot_layer_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        u_evt_mgr.u_header.layer_hot_r[layer] == SLOTS'(1) << u_evt_mgr.u_header.layer_slot_r[layer]);
  end

  p_closing_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_evt_mgr.closing_r == ({SLOTS{u_evt_mgr.flush_s2_r}} | u_evt_mgr.release_hot_r
      | u_evt_mgr.out_close_hot_r));

  // ==========================================================================
  // COVER
  // ==========================================================================
  c_ring_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) event_strobe[EV_ACCEPTED] && held == '1);

  c_slot_reused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      event_strobe[EV_ACCEPTED] && ref_next_r == '0 && ref_oldest_r != '0);

endmodule
