// One layer's part of the header rules: trailer frame, abort and the slots it may enter.
module eam_evt_mgr_layer
  import eam_pkg::*;
(
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    // Close and layer state
    input  layer_close_t                                  i_close,
    input  logic                                          i_restart,
    input  logic                                          i_in_event,
    input  logic         [     SLOTS-1:0]                 i_layer_hot,
    input  logic         [     SLOTS-1:0]                 i_closed,
    // Slots
    input  logic         [     SLOTS-1:0]                 i_await,
    input  logic         [     SLOTS-1:0]                 i_agreed_hit,
    input  logic         [     SLOTS-1:0][     SLOTS-1:0] i_older,
    input  logic         [     SLOTS-1:0]                 i_next_hot,
    input  logic         [     SLOTS-1:0]                 i_old_jump_hot,
    input  logic         [     SLOTS-1:0][EVENT_ID_W-1:0] i_agreed,
    // Trailer and abort
    output logic                                          o_trailer_valid,
    output logic                                          o_trailer_good,
    output logic                                          o_overlong,
    output logic                                          o_in_event_pre,
    output logic                                          o_in_event_hdr,
    output logic                                          o_abort,
    // Slots for the rules
    output logic         [     SLOTS-1:0]                 o_match,
    output logic         [     SLOTS-1:0]                 o_oldest_match,
    output logic         [     SLOTS-1:0]                 o_oldest_match_other,
    output logic         [     SLOTS-1:0]                 o_oldest_await,
    output logic         [EVENT_ID_W-1:0]                 o_await_id,
    output logic         [     SLOTS-1:0]                 o_skip_match,
    output logic         [     SLOTS-1:0]                 o_skip_match_other,
    output logic         [     SLOTS-1:0]                 o_skip_old_jump,
    output logic         [     SLOTS-1:0]                 o_skip_next
);

  // ==========================================================================
  // SIGNALS
  // ==========================================================================
  logic [CLOSE_FRAMES-1:1] restart_r, restart_nxt;  // decided headers, newest in bit 1
  logic abort_r, abort_nxt;
  logic trailer_valid;
  logic trailer_good;
  logic overlong;
  logic closed;
  logic [SLOTS-1:0] oldest_match;
  logic [SLOTS-1:0] oldest_match_other;
  logic [SLOTS-1:0] oldest_await;
  logic [EVENT_ID_W-1:0] await_id;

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

  // Slots older than the one-hot slot hot
  function automatic logic [SLOTS-1:0] older_than(input logic [SLOTS-1:0] hot,
                                                  input logic [SLOTS-1:0][SLOTS-1:0] order);
    logic [SLOTS-1:0] older;
    older = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (hot[slot]) begin
        older = older | order[slot];
      end
    end
    return older;
  endfunction

  // Slots older than the oldest set slot of vec. The age order is total, so these are the
  // slots older than every set slot, which needs no pick of the oldest first.
  function automatic logic [SLOTS-1:0] older_than_all(input logic [SLOTS-1:0] vec,
                                                      input logic [SLOTS-1:0][SLOTS-1:0] order);
    logic [SLOTS-1:0] older;
    for (int slot = 0; slot < SLOTS; slot++) begin
      older[slot] = |vec;
      for (int other = 0; other < SLOTS; other++) begin
        older[slot] = older[slot] && (!vec[other] || order[other][slot]);
      end
    end
    return older;
  endfunction

  // ==========================================================================
  // TRAILER FRAME
  // ==========================================================================
  // A close left link_rx before the headers just ahead of it were decided. Those decisions
  // were made here in the last cycles, so the newest of them that was not a duplicate picks
  // the frame whose verdict applies.
  always_comb begin
    trailer_valid = i_close.valid[0];
    trailer_good = i_close.good[0];
    overlong = i_close.overlong[0];
    for (int frame = CLOSE_FRAMES - 1; frame >= 1; frame--) begin
      if (restart_r[frame]) begin
        trailer_valid = i_close.valid[frame];
        trailer_good = i_close.good[frame];
        overlong = i_close.overlong[frame];
      end
    end
  end

  assign restart_nxt = {restart_r[CLOSE_FRAMES-2:1], i_restart};

  // ==========================================================================
  // ABORT
  // ==========================================================================
  // A layer still inside a closed or released slot is aborted. Its own trailer is the only one
  // that can close it, so the abort reads the done bits without this cycle's trailers. A layer
  // never sends a header and a close in one cycle, so its rules need not wait for the trailer.
  assign closed = |(i_closed & i_layer_hot);
  assign abort_nxt = i_in_event && !trailer_valid && closed;
  assign o_in_event_pre = i_in_event && !trailer_valid && !closed;
  assign o_in_event_hdr = i_in_event && !closed;

  // ==========================================================================
  // SLOTS
  // ==========================================================================
  // The skips of every join target are ready before the rules pick the target
  always_comb begin
    o_match = i_await & i_agreed_hit;
    oldest_match = oldest_of(o_match, i_older);
    oldest_match_other = oldest_of(o_match & ~i_old_jump_hot, i_older);
    oldest_await = oldest_of(i_await, i_older);
    o_skip_match = i_await & older_than_all(o_match, i_older);
    o_skip_match_other = i_await & older_than_all(o_match & ~i_old_jump_hot, i_older);
    o_skip_old_jump = i_await & older_than(i_old_jump_hot, i_older);
    o_skip_next = i_await & older_than(i_next_hot, i_older);
    await_id = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (oldest_await[slot]) begin
        await_id = await_id | i_agreed[slot];
      end
    end
  end

  // ==========================================================================
  // STATE
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_r <= '0;
      abort_r   <= 1'b0;
    end else begin
      restart_r <= restart_nxt;
      abort_r   <= abort_nxt;
    end
  end

  // ==========================================================================
  // OUTPUTS
  // ==========================================================================
  assign o_trailer_valid = trailer_valid;
  assign o_trailer_good = trailer_good;
  assign o_overlong = overlong;
  assign o_abort = abort_r;
  assign o_oldest_match = oldest_match;
  assign o_oldest_match_other = oldest_match_other;
  assign o_oldest_await = oldest_await;
  assign o_await_id = await_id;

endmodule
