// Layer link receiver: framing checks, header decisions and slot-tagged stub tokens.
module eam_link_rx
  import eam_pkg::*;
  import eam_link_rx_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_tvalid,
    output logic                        o_tready,
    input  logic           [STUB_W-1:0] i_tdata,
    input  logic           [       1:0] i_tuser,
    input  logic                        i_tlast,
    output hdr_req_t                    o_hdr_req,
    input  hdr_rsp_t                    i_hdr_rsp,
    output layer_close_t                o_close,
    input  logic                        i_abort,
    output link_token_t                 o_token,
    output layer_strobes_t              o_strobe
);

  // ==========================================================================
  // ARRIVAL
  // ==========================================================================
  logic take;
  beat_t beat;
  hdr_action_e action;

  assign o_tready = i_rst_n;
  assign take = i_tvalid && o_tready;

  eam_link_rx_frame u_frame (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_take(take),
      .i_tdata(i_tdata),
      .i_tuser(i_tuser),
      .i_tlast(i_tlast),
      .i_duplicate(action == HDR_DUPLICATE),
      .i_abort(i_abort),
      .o_hdr_req(o_hdr_req),
      .o_close(o_close),
      .o_decide_beat(beat)
  );

  // ==========================================================================
  // MEMBERSHIP AND TOKENS
  // ==========================================================================
  layer_mode_e mode_r;
  layer_mode_e mode_nxt;
  logic [SLOT_W-1:0] slot_r;
  logic [SLOT_W-1:0] slot_nxt;
  frame_state_e state_r;
  frame_state_e state_nxt;
  logic [KEPT_W-1:0] kept_r;
  logic [KEPT_W-1:0] kept_nxt;
  logic overlong_r;
  logic overlong_nxt;
  layer_strobes_t strobe_r;
  layer_strobes_t strobe_nxt;

  logic header_beat;
  layer_mode_e mode_header;  // membership that the header decision applies to
  logic end_before;  // the open event ends ahead of the beat
  logic end_after;  // the open event ends behind the beat
  logic start;
  logic stub_kept;
  logic push;
  token_entry_t push_entry;

  assign header_beat = beat.valid && beat.kind == BEAT_HEADER;
  assign mode_header = header_beat && i_abort ? MODE_LATE : mode_r;

  // Decisions without a response act as a drop, and a duplicate outside an event too
  always_comb begin
    action = i_hdr_rsp.valid ? i_hdr_rsp.action : HDR_DROP;
    if (action == HDR_DUPLICATE && mode_header != MODE_IN) begin
      action = HDR_DROP;
    end
  end

  always_comb begin
    mode_nxt = mode_r;
    slot_nxt = slot_r;
    state_nxt = state_r;
    kept_nxt = kept_r;
    overlong_nxt = overlong_r;
    strobe_nxt = '0;
    end_before = 1'b0;
    end_after = 1'b0;
    start = 1'b0;
    stub_kept = 1'b0;

    // evt_mgr applies an abort before the header rules of its cycle, so the abort ends the
    // current event ahead of a header. Behind any other beat it comes after that beat, because
    // evt_mgr took the beat's close before the abort.
    if (i_abort && header_beat && mode_r == MODE_IN) begin
      end_before = 1'b1;
      mode_nxt   = MODE_LATE;
      state_nxt  = FRAME_OUTSIDE;
    end

    // Beat at the decision point
    if (header_beat) begin
      if (action != HDR_DUPLICATE) begin
        if (mode_header == MODE_IN) begin
          end_before = 1'b1;
          strobe_nxt[CLS_MISSING_TRAILER] = 1'b1;
        end
        if (action == HDR_ENTER) begin
          start = 1'b1;
          mode_nxt = MODE_IN;
          slot_nxt = i_hdr_rsp.slot;
        end else begin
          mode_nxt = MODE_DROP;
        end
        state_nxt = FRAME_STUBS;
        kept_nxt = '0;
        overlong_nxt = 1'b0;
      end
    end else if (beat.valid) begin
      case (mode_r)
        MODE_IDLE: strobe_nxt[CLS_OUTSIDE_EVENT] = 1'b1;
        MODE_LATE: strobe_nxt[CLS_LATE_BEAT] = 1'b1;
        MODE_IN: begin
          if (beat.kind == BEAT_CRC) begin
            if (beat.close) begin
              end_after = 1'b1;
              strobe_nxt[CLS_CRC] = !beat.crc_ok;
              strobe_nxt[CLS_COUNT] = !beat.count_ok;
              mode_nxt = MODE_IDLE;
              state_nxt = FRAME_OUTSIDE;
            end else begin
              strobe_nxt[CLS_BAD_BEAT] = 1'b1;
            end
          end else if (!beat_fits(state_r, beat.kind, beat.last)) begin
            strobe_nxt[CLS_BAD_BEAT] = 1'b1;
          end else if (beat.kind == BEAT_COUNT) begin
            state_nxt = FRAME_COUNTED;
          end else if (kept_r < KEPT_W'(MAX_STUBS)) begin
            stub_kept = 1'b1;
            kept_nxt  = kept_r + 1'b1;
          end else if (!overlong_r) begin
            strobe_nxt[CLS_OVERLONG] = 1'b1;
            overlong_nxt = 1'b1;
          end
        end
        default:   ;
      endcase
    end

    if (i_abort && !header_beat && mode_nxt == MODE_IN) begin
      end_after = 1'b1;
      mode_nxt  = MODE_LATE;
      state_nxt = FRAME_OUTSIDE;
    end
  end

  // ==========================================================================
  // TOKEN
  // ==========================================================================
  // A cycle has at most one start or kept stub, and an end ahead of a start or behind a stub
  // rides on it. An end on its own leaves as END.
  always_comb begin
    push = start || stub_kept || end_before || end_after;
    if (start) begin
      push_entry = '{kind: TOKEN_START, ends: end_before, slot: i_hdr_rsp.slot, stub: '0};
    end else if (stub_kept) begin
      push_entry = '{kind: TOKEN_STUB, ends: end_after, slot: slot_r, stub: beat.data};
    end else begin
      push_entry = '{kind: TOKEN_END, ends: 1'b0, slot: slot_r, stub: '0};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r <= MODE_IDLE;
      slot_r <= '0;
      state_r <= FRAME_OUTSIDE;
      kept_r <= '0;
      overlong_r <= 1'b0;
      strobe_r <= '0;
    end else begin
      mode_r <= mode_nxt;
      slot_r <= slot_nxt;
      state_r <= state_nxt;
      kept_r <= kept_nxt;
      overlong_r <= overlong_nxt;
      strobe_r <= strobe_nxt;
    end
  end

  assign o_strobe = strobe_r;

  eam_link_rx_fifo u_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push(push),
      .i_push_entry(push_entry),
      .o_token(o_token)
  );

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // Event state as the pushed and the sent token streams imply it
  logic push_open_r;
  logic [SLOT_W-1:0] push_slot_r;
  logic out_open_r;
  logic [SLOT_W-1:0] out_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_open_r <= 1'b0;
      push_slot_r <= '0;
    end else if (push) begin
      push_open_r <= push_entry.kind == TOKEN_START || push_entry.kind == TOKEN_STUB
          && !push_entry.ends;
      push_slot_r <= push_entry.slot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_open_r <= 1'b0;
      out_slot_r <= '0;
    end else if (o_token.valid) begin
      out_open_r <= o_token.kind == TOKEN_START || o_token.kind == TOKEN_STUB && !o_token.ends;
      out_slot_r <= o_token.slot;
    end
  end

  a_one_push :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) !(start && stub_kept) && !(end_before && end_after) && !(start && end_after) &&
      !(stub_kept && end_before))
  else $error("two tokens in one cycle");

  a_push_tracks_mode :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) push_open_r == (mode_r == MODE_IN) && (!push_open_r || push_slot_r == slot_r));

  a_push_ends_open :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) push && push_entry.kind == TOKEN_START |-> push_entry.ends == push_open_r);

  a_push_stub_end_open :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) push && push_entry.kind != TOKEN_START |-> push_open_r && push_entry.slot == push_slot_r);

  a_tready_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_tready);

  a_rsp_for_header :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_hdr_rsp.valid |-> beat.valid && beat.kind == BEAT_HEADER);

  a_header_answered :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) beat.valid && beat.kind == BEAT_HEADER |-> i_hdr_rsp.valid);

  a_duplicate_inside :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_hdr_rsp.valid && i_hdr_rsp.action == HDR_DUPLICATE |-> mode_header == MODE_IN);

  a_abort_inside :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_abort |-> mode_r == MODE_IN);

  a_abort_then_header :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_abort && header_beat |-> mode_nxt == (action == HDR_ENTER ? MODE_IN : MODE_DROP));

  a_abort_after_beat :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_abort && !header_beat |-> mode_nxt == MODE_LATE);

  a_start_ends_open :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) o_token.valid && o_token.kind == TOKEN_START |-> o_token.ends == out_open_r);

  a_stub_end_when_open :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) o_token.valid && o_token.kind != TOKEN_START |-> out_open_r && o_token.slot == out_slot_r);

  a_kept_cap :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) 32'(kept_r) <= MAX_STUBS);

  a_token_kind :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) o_token.valid |-> o_token.kind inside {TOKEN_START, TOKEN_STUB, TOKEN_END});

  a_end_alone :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) o_token.valid && o_token.kind == TOKEN_END |-> !o_token.ends);
`endif

endmodule
