// Output formatter: record buffer, track records cut at the due cycle and the event trailer.
module eam_out
  import eam_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  track_beat_t                   i_track,
    output logic                          o_track_ready,
    input  slot_status_t [     SLOTS-1:0] i_slot_status,
    input  logic         [     SLOTS-1:0] i_due,
    input  logic         [     SLOTS-1:0] i_input_closed,
    input  logic         [     SLOTS-1:0] i_input_settled,
    input  logic                          i_flush,
    input  logic         [     SLOTS-1:0] i_flushed,
    output logic                          o_release_valid,
    output logic         [    SLOT_W-1:0] o_release_slot,
    output logic                          o_start_valid,
    output logic         [    SLOT_W-1:0] o_start_slot,
    output logic                          o_close_valid,
    output logic         [    SLOT_W-1:0] o_close_slot,
    output logic                          o_discard_valid,
    output logic         [    SLOT_W-1:0] o_discard_slot,
    output logic                          o_tvalid,
    input  logic                          i_tready,
    output logic         [          63:0] o_tdata,
    output logic         [           1:0] o_tuser,
    output logic                          o_tlast,
    output logic         [EV_STROBES-1:0] o_event_strobe
);

  localparam int BUFFER_DEPTH = 256;
  localparam int PTR_W = $clog2(BUFFER_DEPTH);
  localparam int USED_W = PTR_W + 1;
  localparam int WORD_W = 64;
  localparam int RECORD_W = 2 * WORD_W;
  localparam int EVENT_DEPTH = SLOTS;
  localparam int EVENT_PTR_W = $clog2(EVENT_DEPTH);
  localparam int STAGE_DEPTH = 2;  // read records waiting for the output register
  localparam int STAGE_PTR_W = 1;
  localparam int STAGE_COUNT_W = 2;
  localparam int TRACKS_W = TRACK_COUNT_W + 1;  // 0 to 64
  localparam int FLUSH_LAG = 2;  // cycles from a flush pulse until i_flushed shows it, less one

  localparam logic [STATUS_W-1:0] DEADLINE_BITS = STATUS_W'((1 << ST_ENC_DEADLINE)
      | (1 << ST_COMB_DEADLINE) | (1 << ST_DUP_DEADLINE));

  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_RECORDS,
    SEQ_TRAILER
  } out_state_e;

  typedef struct packed {
    logic [SLOT_W-1:0]   slot;
    logic [TRACKS_W-1:0] count;
  } event_entry_t;

  // ==========================================================================
  // RECORD BUFFER WRITE
  // ==========================================================================
  logic [PTR_W-1:0] write_ptr_r;
  logic [USED_W-1:0] used_r;
  logic [USED_W-1:0] used_nxt;
  logic [USED_W-1:0] used_left;  // records held once this cycle's reads and frees are out
  logic [TRACKS_W-1:0] in_count_r;
  logic record_write;
  logic event_push;
  logic [RECORD_W-1:0] record_in;
  track_word0_t word0_in;
  track_word1_t word1_in;
  track5_word0_t word0_five_in;
  track5_word1_t word1_five_in;

  assign o_track_ready = used_r < USED_W'(BUFFER_DEPTH);
  assign record_write = i_track.valid && o_track_ready;
  assign event_push = i_track.last && !i_track.valid && o_track_ready;

  always_comb begin
    word0_in = '0;
    word0_in.param0 = i_track.track.param[0];
    word0_in.param1 = i_track.track.param[1];
    word0_in.param2 = i_track.track.param[2];
    word1_in = '0;
    word1_in.param3 = i_track.track.param[3];
    word1_in.chi2 = i_track.track.chi2;
    word1_in.road = i_track.track.road;
    word1_in.index = i_track.track.index;
    word1_in.set = i_track.track.set;

    word0_five_in = '0;
    word0_five_in.param0 = i_track.track.param[0];
    word0_five_in.param1 = i_track.track.param[1];
    word0_five_in.param2 = i_track.track.param[2];
    word0_five_in.road_high = i_track.track.road[ROAD_ID_W-1:ROAD_LOW_W];
    word0_five_in.index = i_track.track.index;
    word0_five_in.set_not_zero = i_track.track.set != '0;
    word0_five_in.five_param = 1'b1;
    word1_five_in = '0;
    word1_five_in.param3 = i_track.track.param[3];
    word1_five_in.chi2 = i_track.track.chi2;
    word1_five_in.param4 = i_track.track.param4;
    word1_five_in.road_low = i_track.track.road[ROAD_LOW_W-1:0];

    if (i_track.track.five_param) begin
      record_in = {word1_five_in, word0_five_in};
    end else begin
      record_in = {word1_in, word0_in};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      in_count_r  <= '0;
    end else begin
      if (record_write) begin
        write_ptr_r <= write_ptr_r + PTR_W'(1);
      end
      if (event_push) begin
        in_count_r <= '0;
      end else if (record_write) begin
        in_count_r <= in_count_r + TRACKS_W'(1);
      end
    end
  end

  // ==========================================================================
  // EVENT QUEUE
  // ==========================================================================
  event_entry_t event_q[EVENT_DEPTH];
  logic [EVENT_PTR_W:0] event_write_r;
  logic [EVENT_PTR_W:0] event_read_r;
  logic [EVENT_PTR_W:0] event_held;
  logic [EVENT_PTR_W-1:0] event_next_ptr;
  logic event_pop;
  logic event_ready;
  logic next_ended;  // the event after the head has ended too
  event_entry_t event_head;
  event_entry_t event_next;

  assign event_held = event_write_r - event_read_r;
  assign event_next_ptr = event_read_r[EVENT_PTR_W-1:0] + 1'b1;
  assign event_ready = event_held != '0;
  assign next_ended = event_held > (EVENT_PTR_W + 1)'(1);
  assign event_head = event_q[event_read_r[EVENT_PTR_W-1:0]];
  assign event_next = event_q[event_next_ptr];

  always_ff @(posedge i_clk) begin
    if (event_push) begin
      event_q[event_write_r[EVENT_PTR_W-1:0]] <= '{slot: i_track.track.slot, count: in_count_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_write_r <= '0;
      event_read_r  <= '0;
    end else begin
      if (event_push) begin
        event_write_r <= event_write_r + 1'b1;
      end
      if (event_pop) begin
        event_read_r <= event_read_r + 1'b1;
      end
    end
  end

  // ==========================================================================
  // FLUSH
  // ==========================================================================
  // A flush reaches i_flushed three cycles after its pulse. An event whose output has not
  // started is treated as flushed from the pulse on, so that out and evt_mgr agree on every
  // event that starts in between.
  logic [FLUSH_LAG-1:0] flush_history_r;
  logic recent_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_history_r <= '0;
    end else begin
      flush_history_r <= {flush_history_r[FLUSH_LAG-2:0], i_flush};
    end
  end

  assign recent_flush = i_flush || |flush_history_r;

  // ==========================================================================
  // DUE LEVELS
  // ==========================================================================
  // The due level rises OUT_DUE_DELAY cycles ahead of the due cycle. From its rise no record may
  // start, and the trailer is due once the level has been high for OUT_DUE_DELAY more cycles.
  logic [SLOTS-1:0][OUT_DUE_DELAY-1:0] due_history_r;
  logic [SLOTS-1:0] due_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      due_history_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        due_history_r[slot][0] <= i_due[slot];
        for (int step = 1; step < OUT_DUE_DELAY; step++) begin
          due_history_r[slot][step] <= due_history_r[slot][step-1];
        end
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      due_now[slot] = i_due[slot] && &due_history_r[slot];
    end
  end

  // ==========================================================================
  // EVENT SEQUENCE
  // ==========================================================================
  out_state_e state_r;
  out_state_e state_nxt;
  logic [SLOT_W-1:0] slot_r;
  logic [SLOT_W-1:0] slot_nxt;
  logic [TRACKS_W-1:0] read_r;  // records of the event read or freed
  logic [TRACKS_W-1:0] read_nxt;
  logic [TRACKS_W-1:0] sent_r;
  logic [TRACKS_W-1:0] sent_nxt;
  logic [PTR_W-1:0] read_ptr_r;
  logic [PTR_W-1:0] read_ptr_nxt;
  logic [SLOT_W-1:0] open_slot_r;  // slot of the records written since the last event end
  logic open_ready;
  logic ended;
  logic [TRACKS_W-1:0] written;  // records of the current event in the buffer so far
  logic [TRACKS_W-1:0] unread;
  logic start_event;
  logic discard;
  logic flush_stop;
  logic stop_first;
  logic drop;
  logic record_read;
  logic beat_load;
  logic record_done;
  logic trailer_load;
  logic trailer_taken;
  logic next_bare;
  logic trailer_chain;
  logic read_inflight_r;
  logic [STAGE_COUNT_W-1:0] stage_count_r;

  // An event starts with its first record while dup still drains the rest, so
  // that the drain overlaps the two beats of every record. A flushed event, or
  // one whose due level is already high, waits for its end instead and is
  // discarded.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_slot_r <= '0;
    end else if (record_write) begin
      open_slot_r <= i_track.track.slot;
    end
  end

  assign open_ready = !event_ready && in_count_r != '0 && !i_flushed[open_slot_r] && !recent_flush;
  assign ended = event_ready;
  assign written = event_ready ? event_head.count : in_count_r;
  assign unread = written - read_r;

  assign start_event = state_r == SEQ_IDLE && (event_ready || open_ready);
  assign discard = start_event && event_ready
      && (i_flushed[event_head.slot] || recent_flush || i_due[event_head.slot]);
  assign record_read = state_r == SEQ_RECORDS && unread != '0 && !stop_first
      && 32'(stage_count_r) + 32'(read_inflight_r) < STAGE_DEPTH;
  assign event_pop = trailer_taken;

  // The next event's trailer is loaded as the current one is taken when that event has ended
  // with no record to send, so that trailers due in consecutive cycles both leave on time
  assign next_bare = next_ended && (event_next.count == '0 || i_flushed[event_next.slot]
      || recent_flush || i_due[event_next.slot]);
  assign trailer_chain = trailer_taken && next_bare;

  always_comb begin
    state_nxt = state_r;
    slot_nxt = slot_r;
    read_nxt = read_r;
    sent_nxt = sent_r;
    read_ptr_nxt = read_ptr_r;
    used_left = used_r;

    case (state_r)
      SEQ_IDLE: begin
        if (start_event) begin
          slot_nxt = event_ready ? event_head.slot : open_slot_r;
          read_nxt = '0;
          sent_nxt = '0;
          // A flushed or overdue event frees its records at once and sends only its trailer
          if (discard) begin
            read_ptr_nxt = read_ptr_r + PTR_W'(event_head.count);
            used_left = used_left - USED_W'(event_head.count);
            state_nxt = SEQ_TRAILER;
          end else begin
            state_nxt = event_ready && event_head.count == '0 ? SEQ_TRAILER : SEQ_RECORDS;
          end
        end
      end
      SEQ_RECORDS: begin
        // A flush before the first beat, or the due level once no record is
        // under way, frees the records written so far and those that still
        // arrive, and empties the stage
        if (drop) begin
          read_nxt = written;
          read_ptr_nxt = read_ptr_r + PTR_W'(unread);
          used_left = used_left - USED_W'(unread);
          if (ended) begin
            state_nxt = SEQ_TRAILER;
          end
        end
        if (record_read) begin
          read_nxt = read_r + TRACKS_W'(1);
          read_ptr_nxt = read_ptr_r + PTR_W'(1);
          used_left = used_left - USED_W'(1);
        end
        if (record_done) begin
          sent_nxt = sent_r + TRACKS_W'(1);
        end
        if (ended && !drop && sent_nxt == event_head.count) begin
          state_nxt = SEQ_TRAILER;
        end
      end
      default: begin
        if (trailer_chain) begin
          slot_nxt = event_next.slot;
          read_nxt = '0;
          sent_nxt = '0;
          read_ptr_nxt = read_ptr_r + PTR_W'(event_next.count);
          used_left = used_left - USED_W'(event_next.count);
        end else if (trailer_taken) begin
          state_nxt = SEQ_IDLE;
        end
      end
    endcase

    // The record write comes late from dup, so it only selects the count
    used_nxt = record_write ? used_left + USED_W'(1) : used_left;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SEQ_IDLE;
      slot_r <= '0;
      read_r <= '0;
      sent_r <= '0;
      read_ptr_r <= '0;
      used_r <= '0;
    end else begin
      state_r <= state_nxt;
      slot_r <= slot_nxt;
      read_r <= read_nxt;
      sent_r <= sent_nxt;
      read_ptr_r <= read_ptr_nxt;
      used_r <= used_nxt;
    end
  end

  // ==========================================================================
  // RECORD BUFFER AND READ STAGE
  // ==========================================================================
  logic [RECORD_W-1:0] record_out;
  logic [RECORD_W-1:0] stage_q[STAGE_DEPTH];
  logic [STAGE_PTR_W-1:0] stage_write_r;
  logic [STAGE_PTR_W-1:0] stage_read_r;
  logic stage_pop;

  eam_ram_1r1w #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(RECORD_W)
  ) u_records (
      .i_clk  (i_clk),
      .i_re   (record_read),
      .i_raddr(read_ptr_r),
      .o_rdata(record_out),
      .i_we   (record_write),
      .i_waddr(write_ptr_r),
      .i_wdata(record_in)
  );

  always_ff @(posedge i_clk) begin
    if (read_inflight_r) begin
      stage_q[stage_write_r] <= record_out;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_inflight_r <= 1'b0;
      stage_write_r <= '0;
      stage_read_r <= '0;
      stage_count_r <= '0;
    end else begin
      read_inflight_r <= record_read;
      if (read_inflight_r) begin
        stage_write_r <= stage_write_r + 1'b1;
      end
      // A drop also clears the read in flight, whose record lands behind the read pointer
      if (drop) begin
        stage_read_r  <= stage_write_r + STAGE_PTR_W'(read_inflight_r);
        stage_count_r <= '0;
      end else begin
        if (stage_pop) begin
          stage_read_r <= stage_read_r + 1'b1;
        end
        stage_count_r <= stage_count_r + STAGE_COUNT_W'(read_inflight_r)
            - STAGE_COUNT_W'(stage_pop);
      end
    end
  end

  // ==========================================================================
  // OUTPUT REGISTER
  // ==========================================================================
  logic beat_valid_r;
  logic [WORD_W-1:0] beat_data_r;
  logic [1:0] beat_user_r;
  logic second_half_r;
  logic trailer_r;
  logic late_r;
  logic out_free;
  logic trailer_due;  // loaded and due, so the trailer leaves once the slot has settled
  logic trailer_valid;
  logic [SLOTS-1:0] settled_r;  // the slot status of the last cycle holds every input effect
  logic cut_tracks;
  logic presented_r;
  logic [RECORD_W-1:0] stage_head;
  trailer_word_t trailer_word;

  assign stage_head = stage_q[stage_read_r];
  assign out_free = !beat_valid_r || i_tready;
  // A record whose first beat has been presented is always completed, so the
  // drop at the due level waits for its second beat
  assign flush_stop = sent_r == '0 && !second_half_r && (i_flushed[slot_r] || recent_flush);
  assign stop_first = state_r == SEQ_RECORDS && (i_due[slot_r] || flush_stop);
  assign beat_load = state_r == SEQ_RECORDS && stage_count_r != '0 && out_free
      && (second_half_r || !stop_first);
  assign record_done = beat_load && second_half_r;
  assign drop = stop_first && (!second_half_r || record_done);
  assign stage_pop = record_done;
  assign trailer_load = state_r == SEQ_TRAILER && !trailer_r && out_free;
  assign trailer_due = trailer_r && due_now[slot_r];
  assign trailer_valid = trailer_due && settled_r[slot_r];
  assign cut_tracks = event_head.count != sent_r;
  assign trailer_taken = trailer_valid && i_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      beat_user_r <= OUT_TRACK_0;
      second_half_r <= 1'b0;
      trailer_r <= 1'b0;
    end else begin
      if (beat_load) begin
        beat_valid_r  <= 1'b1;
        beat_user_r   <= second_half_r ? OUT_TRACK_1 : OUT_TRACK_0;
        second_half_r <= !second_half_r;
      end else if (i_tready) begin
        beat_valid_r <= 1'b0;
      end
      if (trailer_load) begin
        trailer_r <= 1'b1;
      end else if (trailer_taken && !next_bare) begin
        trailer_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_load) begin
      beat_data_r <= second_half_r ? stage_head[RECORD_W-1:WORD_W] : stage_head[WORD_W-1:0];
    end
  end

  function automatic trailer_word_t trailer_of(slot_status_t slot_status, logic late, logic cut,
                                               logic flushed, logic [TRACKS_W-1:0] sent);
    trailer_word_t word;
    word = '0;
    word.status = slot_status.status;
    word.status[ST_LATE] = late;
    word.status[ST_DUP_DEADLINE] = word.status[ST_DUP_DEADLINE] || cut;
    if (sent == '0 && flushed) begin
      word.status = word.status & ~DEADLINE_BITS;
      word.status[ST_FLUSHED] = 1'b1;
    end
    word.invalid_layers = slot_status.invalid_layers;
    word.combs = slot_status.combs;
    word.roads = slot_status.roads;
    word.tracks = TRACK_COUNT_W'(sent);
    word.event_id = slot_status.event_id;
    return word;
  endfunction

  logic trailer_refresh;
  logic late_nxt;
  logic next_late;
  trailer_word_t next_word;

  // The trailer follows the slot status until it is first presented, so that
  // status bits set while it waits for its due time or the slot's settle are still sent. It is
  // late when its due cycle had already come in the cycle it was last loaded.
  assign trailer_refresh = trailer_load || (trailer_r && !trailer_valid);
  assign late_nxt = due_now[slot_r];
  assign next_late = due_now[event_next.slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_r <= 1'b0;
    end else if (trailer_chain) begin
      late_r <= next_late;
    end else if (trailer_refresh) begin
      late_r <= late_nxt;
    end
  end

  assign trailer_word = trailer_of(
      i_slot_status[slot_r], late_nxt, cut_tracks, i_flushed[slot_r] || recent_flush, sent_r
  );
  assign next_word = trailer_of(
      i_slot_status[event_next.slot],
      next_late,
      event_next.count != '0,
      i_flushed[event_next.slot] || recent_flush,
      '0
  );

  trailer_word_t trailer_data_r;

  always_ff @(posedge i_clk) begin
    if (trailer_chain) begin
      trailer_data_r <= next_word;
    end else if (trailer_refresh) begin
      trailer_data_r <= trailer_word;
    end
  end

  assign o_tvalid = i_rst_n && (beat_valid_r || trailer_valid);
  assign o_tdata  = trailer_r ? WORD_W'(trailer_data_r) : beat_data_r;
  assign o_tuser  = trailer_r ? OUT_TRAILER : beat_user_r;
  assign o_tlast  = trailer_r;

  // ==========================================================================
  // OUTPUT START
  // ==========================================================================
  // The start leaves a cycle after the first beat is presented, and evt_mgr takes it a stage
  // later than the flush pulse to make up for it
  logic start;
  logic start_valid_r;
  logic [SLOT_W-1:0] start_slot_r;

  assign start = o_tvalid && !presented_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      presented_r <= 1'b0;
    end else if (trailer_taken) begin
      presented_r <= 1'b0;
    end else if (o_tvalid) begin
      presented_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_valid_r <= 1'b0;
      start_slot_r  <= '0;
    end else begin
      start_valid_r <= start;
      start_slot_r  <= slot_r;
    end
  end

  assign o_start_valid = start_valid_r;
  assign o_start_slot  = start_slot_r;

  // ==========================================================================
  // INPUT CLOSE AND SETTLE
  // ==========================================================================
  // An event whose input is still open in the first cycle in which its trailer is due has its
  // input closed there. A beat of the last cycles may have closed the input already, which
  // evt_mgr allows. The trailer waits until the slot status it is loaded from has settled,
  // INPUT_SETTLE cycles after the close.
  logic due_seen_r;  // the trailer was due in an earlier cycle
  logic close_valid_r;
  logic [SLOT_W-1:0] close_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_valid_r <= 1'b0;
    end else begin
      close_valid_r <= trailer_due && !due_seen_r && !i_input_closed[slot_r];
    end
  end

  // No reset: a trailer is loaded no sooner than in the second cycle after reset, when these
  // hold values from cycles out of reset
  always_ff @(posedge i_clk) begin
    settled_r <= i_input_settled;
    due_seen_r <= trailer_due && !trailer_taken;
    close_slot_r <= slot_r;
  end

  assign o_close_valid = close_valid_r;
  assign o_close_slot  = close_slot_r;

  // ==========================================================================
  // DISCARD
  // ==========================================================================
  // While an event that has not ended is dropped, dup is told to discard the
  // rest of its keep list at once, so that the next event's tracks do not
  // queue behind it
  logic discard_valid_r;
  logic [SLOT_W-1:0] discard_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_valid_r <= 1'b0;
      discard_slot_r  <= '0;
    end else begin
      discard_valid_r <= drop && !ended;
      discard_slot_r  <= slot_r;
    end
  end

  assign o_discard_valid = discard_valid_r;
  assign o_discard_slot  = discard_slot_r;

  // ==========================================================================
  // RELEASE AND STROBES
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_release_valid <= 1'b0;
      o_release_slot  <= '0;
      o_event_strobe  <= '0;
    end else begin
      o_release_valid <= trailer_taken;
      o_release_slot <= slot_r;
      o_event_strobe <= '0;
      o_event_strobe[EV_OUTPUT] <= trailer_taken;
      o_event_strobe[EV_LATE] <= trailer_taken && late_r;
      o_event_strobe[EV_DUP_DEADLINE] <= trailer_taken && trailer_data_r.status[ST_DUP_DEADLINE];
    end
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_no_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_tvalid)
  else $error("track valid high in reset");

  a_tvalid_stable :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) o_tvalid && !i_tready |=> o_tvalid && $stable(
      o_tdata
  ) && $stable(
      o_tuser
  ) && $stable(
      o_tlast
  ))
  else $error("track stream changed while not taken");

  a_track_held :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_track.valid && !o_track_ready |=> i_track.valid && $stable(
      i_track.track
  ))
  else $error("kept track withdrawn before it was taken");

  a_buffer_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) used_r <= USED_W'(BUFFER_DEPTH))
  else $error("record buffer holds %0d records", used_r);

  // The difference is cast at pointer width, because a wider cast extends the
  // pointers before the subtraction and fails once the write pointer wraps.
  a_event_queue_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) event_push |-> (EVENT_PTR_W + 1)'(event_write_r - event_read_r) <
      (EVENT_PTR_W + 1)'(EVENT_DEPTH))
  else $error("more than %0d events waiting for output", EVENT_DEPTH);

  // Slots open in round-robin order from slot 0, so each event end from dup
  // must carry the slot after the previous one.
  logic [SLOT_W-1:0] end_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_slot_r <= '0;
    end else if (event_push) begin
      end_slot_r <= i_track.track.slot + 1'b1;
    end
  end

  a_event_slot_order :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) event_push |-> i_track.track.slot == end_slot_r)
  else $error("event end of slot %0d out of slot order", i_track.track.slot);

  a_event_count :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) record_write |-> in_count_r < TRACKS_W'(TRACK_CAP))
  else $error("more than %0d tracks in one event", TRACK_CAP);

  a_stage_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) 32'(stage_count_r) + 32'(read_inflight_r) <= STAGE_DEPTH)
  else $error("record read stage overflow");

  a_due_held :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) trailer_valid && !i_tready |=> trailer_valid)
  else $error("due level fell while the trailer was presented");

  a_one_beat_source :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) !(beat_valid_r && trailer_r))
  else $error("record beat and trailer in the output register together");

  a_no_record_after_flush :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) start && !trailer_r |-> !i_flushed[slot_r])
  else $error("records of flushed slot %0d started", slot_r);

  a_open_one_slot :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) record_write && in_count_r != '0 |-> i_track.track.slot == open_slot_r)
  else $error("records of one event from two slots");

  a_open_is_current :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) state_r == SEQ_RECORDS && !event_ready |-> slot_r == open_slot_r)
  else $error("records of slot %0d sent before its end while slot %0d fills", slot_r, open_slot_r);

  a_read_written :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) state_r == SEQ_RECORDS |-> read_r <= written)
  else $error("record read before it was written");

  // Record beats, records started by the due cycle and the cut's status bit
  logic after_trailer_r;  // trailer taken and no event started since
  logic first_shown_r;  // a record's first beat newly presented
  logic [TRACKS_W-1:0] first_taken_r;  // first beats of the event taken on the stream
  logic stream_cut;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      after_trailer_r <= 1'b0;
      first_shown_r   <= 1'b0;
      first_taken_r   <= '0;
    end else begin
      if (start_event) begin
        after_trailer_r <= 1'b0;
      end else if (trailer_taken) begin
        after_trailer_r <= 1'b1;
      end
      first_shown_r <= beat_load && !second_half_r;
      if (trailer_taken) begin
        first_taken_r <= '0;
      end else if (o_tvalid && i_tready && o_tuser == OUT_TRACK_0) begin
        first_taken_r <= first_taken_r + TRACKS_W'(1);
      end
    end
  end

  assign stream_cut = first_taken_r != event_head.count && !trailer_data_r.status[ST_FLUSHED];

  a_no_record_after_trailer :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) beat_valid_r |-> !after_trailer_r)
  else $error("record beat of slot %0d after its trailer", slot_r);

  // The level and its first delay are both high from the cycle before the due cycle on
  a_record_start_by_due :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) first_shown_r |-> !(i_due[slot_r] && due_history_r[slot_r][0]))
  else $error("record of slot %0d started after two cycles before its due cycle", slot_r);

  a_cut_flagged :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) trailer_taken && stream_cut |-> trailer_data_r.status[ST_DUP_DEADLINE])
  else $error("records of slot %0d dropped without the deadline bit", slot_r);

  a_trailer_count :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) trailer_taken |-> TRACKS_W'(trailer_data_r.tracks) == first_taken_r)
  else
    $error(
        "trailer of slot %0d counts %0d records, %0d sent",
        slot_r,
        trailer_data_r.tracks,
        first_taken_r
    );

  a_discard_open :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) $past(
      i_rst_n
  ) && o_discard_valid |-> $past(
      state_r
  ) == SEQ_RECORDS)
  else $error("discard outside an event's records");

  a_release_order :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) o_release_valid ##1 o_release_valid |-> o_release_slot == $past(
      o_release_slot
  ) + 1'b1)
  else $error("slot %0d released out of slot order", o_release_slot);

  // An event that has ended with no record that may still start (none kept, flushed, or due
  // level high, so that a first beat would come after D - 2) presents its trailer in the
  // cycle after the previous one is taken once its due cycle has come
  logic follow_r;
  logic [SLOT_W-1:0] follow_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      follow_r <= 1'b0;
      follow_slot_r <= '0;
    end else begin
      follow_r <= trailer_taken && next_ended && (event_next.count == '0
          || i_flushed[event_next.slot] || recent_flush || i_due[event_next.slot]);
      follow_slot_r <= event_next.slot;
    end
  end

  a_trailer_follows :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) follow_r && due_now[follow_slot_r] &&
      settled_r[follow_slot_r] |-> o_tvalid && o_tlast && slot_r == follow_slot_r)
  else $error("trailer of slot %0d not presented after the previous trailer", follow_slot_r);
`endif

endmodule
