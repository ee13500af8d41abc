// Unit test of the output formatter against the output timing rules, at due cycles close together.
`timescale 1ns / 1ps

module tb_eam_out;
  import eam_pkg::*;

  localparam int EVENTS_MAX = 256;
  localparam int RANDOM_EVENTS = 160;
  localparam int RANDOM_BASE = 1300;
  localparam int STALL_FROM = 2500;  // random backpressure on the track stream
  localparam int STALL_TO = 4500;
  localparam int STALL_PERCENT = 12;
  localparam int REUSE_GAP = 48;  // least cycles between the due cycles of one slot's events
  localparam int AMPLE = 16;  // spare cycles beyond two a record in which every record must leave
  localparam int FEED_LEAD = 4;  // a directed event has ended this many cycles before it is due
  localparam int WATCHDOG_CYCLES = 20_000;
  localparam int NEVER = 1 << 30;
  // evt_mgr shows the close of a port cycle C from C + 3 and the slot settled from C + 17, so
  // that the trailer leaves at C + 18 at the earliest. out's close leaves it a cycle after the
  // trailer's first due cycle P and acts as the close of P.
  localparam int SETTLE_AFTER_CLOSED = INPUT_SETTLE - 4;
  localparam int TRAILER_AFTER_CLOSED = INPUT_SETTLE - 3;
  localparam int OUT_CLOSE_SHOWN = 3;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  track_beat_t track;
  logic track_ready;
  slot_status_t [SLOTS-1:0] slot_status;
  logic [SLOTS-1:0] due;
  logic [SLOTS-1:0] input_closed;
  logic [SLOTS-1:0] input_settled;
  logic flush;
  logic [SLOTS-1:0] flushed;
  logic release_valid;
  logic [SLOT_W-1:0] release_slot;
  logic start_valid;
  logic [SLOT_W-1:0] start_slot;
  logic close_valid;
  logic [SLOT_W-1:0] close_slot;
  logic discard_valid;
  logic [SLOT_W-1:0] discard_slot;
  logic tvalid;
  logic tready;
  logic [63:0] tdata;
  logic [1:0] tuser;
  logic tlast;
  logic [EV_STROBES-1:0] event_strobe;

  always #1.389 clk = ~clk;

  eam_out u_out (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_track(track),
      .o_track_ready(track_ready),
      .i_slot_status(slot_status),
      .i_due(due),
      .i_input_closed(input_closed),
      .i_input_settled(input_settled),
      .i_flush(flush),
      .i_flushed(flushed),
      .o_release_valid(release_valid),
      .o_release_slot(release_slot),
      .o_start_valid(start_valid),
      .o_start_slot(start_slot),
      .o_close_valid(close_valid),
      .o_close_slot(close_slot),
      .o_discard_valid(discard_valid),
      .o_discard_slot(discard_slot),
      .o_tvalid(tvalid),
      .i_tready(tready),
      .o_tdata(tdata),
      .o_tuser(tuser),
      .o_tlast(tlast),
      .o_event_strobe(event_strobe)
  );

  // ==========================================================================
  // EVENTS
  // ==========================================================================
  typedef struct {
    int due;
    int records;
    int open_at;  // earliest cycle of the opening
    bit directed;  // must have ended FEED_LEAD cycles before it is due
    logic [EVENT_ID_W-1:0] id;
    logic [STATUS_W-1:0] status;
    logic [ROAD_COUNT_W-1:0] roads;
    logic [COMB_COUNT_W-1:0] combs;
    logic [LAYERS-1:0] invalid;
    int opened;
    int ended;
    bit flushed;
    int flush_cycle;
    int first_shown;  // first beat or trailer first presented
    int presented;  // trailer first presented
    int taken;
    int sent;  // first beats taken
    int beats;
    bit on_time_owed;  // the rules leave it no reason to be late
    int closes;  // cycle from which the input shows closed from upstream, NEVER if it stays open
    int close_asked;  // P of out's close, -1 without one
  } event_t;

  typedef struct {
    int cycle;
    int slot;
    bit late;
    bit cut;
  } release_t;

  typedef struct {
    int cycle;
    int slot;
  } start_t;

  event_t events[EVENTS_MAX];
  int event_count = 0;
  int flush_at[$];
  int stall_from[$];
  int stall_to[$];
  int slot_owner[SLOTS];

  int errors = 0;
  int checks = 0;
  int cycle = 0;
  int next_open = 0;
  int feed_event = 0;
  int feed_index = 0;
  int out_event = 0;
  int stalls[WATCHDOG_CYCLES + 1];  // stalls[c]: stalled cycles before cycle c
  release_t expect_release[$];
  start_t expect_start[$];
  bit held_r = 1'b0;
  logic [63:0] held_data;
  logic [1:0] held_user;
  logic held_last;

  // Cases the test must reach
  int hit_next_on_time = 0;  // due one cycle after the previous event, on time
  int hit_follow_late = 0;  // held previous trailer, presented the cycle after it was taken
  int hit_follow = 0;  // nothing to send, presented at the later of due and the cycle after
  int hit_flushed_follow = 0;
  int hit_cut = 0;
  int hit_every_record = 0;
  int hit_discard = 0;
  int hit_closed_by_out = 0;  // out closed the input and the trailer followed the settle
  int hit_settle_late = 0;  // an upstream close held the trailer past its due cycle

  function automatic void add_event(int due_cycle, int records, int open_at = 0,
                                    bit directed = 1'b1, int closes = -2);
    event_t ev;
    ev = '{default: 0};
    ev.due = due_cycle;
    ev.records = records;
    ev.open_at = open_at;
    ev.directed = directed;
    ev.id = EVENT_ID_W'(16'h4000 + event_count * 37);
    ev.status = STATUS_W'($urandom) & ~STATUS_W'((1 << ST_FLUSHED) | (1 << ST_LATE));
    if ($urandom % 2 == 0) ev.status[ST_DUP_DEADLINE] = 1'b0;
    ev.roads = ROAD_COUNT_W'($urandom);
    ev.combs = COMB_COUNT_W'($urandom);
    ev.invalid = LAYERS'($urandom);
    ev.opened = -1;
    ev.ended = -1;
    ev.flush_cycle = -1;
    ev.first_shown = -1;
    ev.presented = -1;
    ev.taken = -1;
    ev.closes = closes == -2 ? due_cycle - 24 : closes;
    ev.close_asked = -1;
    events[event_count] = ev;
    event_count++;
  endfunction

  function automatic void error(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  // Record fields by the record layout: word 0 holds parameters 0 to 2, word 1 parameter 3,
  // chi-square, road, combination index and set
  function automatic track_t record_of(int number, int index);
    track_t rec;
    rec = '0;
    rec.slot = SLOT_W'(number % SLOTS);
    rec.param[0] = FIT_W'(number);
    rec.param[1] = FIT_W'(index);
    rec.param[2] = FIT_W'(number * 131 + index * 17);
    rec.param[3] = FIT_W'(number * 7 + index);
    rec.chi2 = FIT_W'(index * 1000 + number);
    rec.road = ROAD_ID_W'(number * 3 + index);
    rec.index = COMB_IDX_W'(index);
    rec.set = SET_W'(number % 7);
    rec.pass = 1'b1;
    return rec;
  endfunction

  function automatic logic [63:0] word_of(int number, int index, bit second);
    track_t rec = record_of(number, index);
    if (!second) return {10'd0, rec.param[2], rec.param[1], rec.param[0]};
    return {7'd0, rec.set, rec.index, rec.road, rec.chi2, rec.param[3]};
  endfunction

  // Cycles from which the event's input shows closed and settled at out's inputs
  function automatic int closed_at(int number);
    event_t ev = events[number];
    int closed = ev.closes;
    if (closed != NEVER && closed <= ev.opened) closed = ev.opened + 1;
    if (ev.close_asked >= 0 && ev.close_asked + OUT_CLOSE_SHOWN < closed) begin
      closed = ev.close_asked + OUT_CLOSE_SHOWN;
    end
    return closed;
  endfunction

  function automatic int settled_at(int number);
    int closed = closed_at(number);
    return closed == NEVER ? NEVER : closed + SETTLE_AFTER_CLOSED;
  endfunction

  // Presentation of a trailer whose other rules allow it from cycle first, and whether out must
  // close the input there
  function automatic int presented_after(int number, int first, output bit asks);
    event_t ev = events[number];
    int closed = ev.closes;
    int settle;
    if (closed != NEVER && closed <= ev.opened) closed = ev.opened + 1;
    asks = closed > first;
    if (asks && first + OUT_CLOSE_SHOWN < closed) closed = first + OUT_CLOSE_SHOWN;
    settle = closed + TRAILER_AFTER_CLOSED;
    return settle > first ? settle : first;
  endfunction

  function automatic int stalled_between(int from, int to);
    if (to < from) return 0;
    return stalls[to+1] - stalls[from];
  endfunction

  // ==========================================================================
  // SCENARIOS
  // ==========================================================================
  task automatic build_directed();
    // Trailers with no records due in consecutive cycles, then with gaps of one to three
    for (int i = 0; i < 8; i++) add_event(300 + i, 0);
    add_event(380, 0);
    add_event(381, 0);
    add_event(382, 0);
    add_event(384, 0);
    add_event(385, 0);
    add_event(386, 0);
    add_event(387, 0);
    add_event(389, 0);

    // Records at ample, short and no time after the previous trailer
    add_event(480, 4);
    add_event(481, 0);
    add_event(482, 3);
    add_event(483, 2);
    add_event(485, 5);
    add_event(489, 1);
    add_event(495, 6);
    add_event(502, 3);
    add_event(560, 8);
    add_event(561, 0);
    add_event(562, 0);
    add_event(563, 2);

    // The stream holds the first of four consecutive trailers past all their due cycles
    stall_from.push_back(645);
    stall_to.push_back(660);
    add_event(650, 0);
    add_event(651, 0);
    add_event(652, 0);
    add_event(653, 0);
    add_event(662, 2);
    add_event(664, 0);
    add_event(720, 3);

    // A flush while a trailer waits for its due cycle, with three flushed events behind it
    flush_at.push_back(770);
    add_event(800, 0);
    add_event(801, 3);
    add_event(802, 0);
    add_event(803, 2);
    add_event(900, 4, 780);

    // Inputs that close late or not at all. out closes an open input at the first due cycle and
    // the trailer follows INPUT_SETTLE cycles later, the next one behind it.
    add_event(940, 0, 0, 1'b1, NEVER);
    add_event(941, 0, 0, 1'b1, NEVER);
    add_event(1000, 2, 0, 1'b1, 990);
    add_event(1020, 0, 0, 1'b1, 1020 - TRAILER_AFTER_CLOSED);
    add_event(1040, 0, 0, 1'b1, 1041 - TRAILER_AFTER_CLOSED);
    add_event(1080, 0, 0, 1'b1, 1081);
    add_event(1100, 3, 0, 1'b1, NEVER);
    add_event(1101, 2, 0, 1'b1, 1101);

    // A flush closes the open input of every busy event
    flush_at.push_back(1140);
    add_event(1150, 2, 0, 1'b1, NEVER);
    add_event(1151, 0, 0, 1'b1, 1300);
  endtask

  task automatic build_random();
    int due_cycle = RANDOM_BASE;
    stall_from.push_back(STALL_FROM);
    stall_to.push_back(STALL_TO);
    for (int i = 0; i < RANDOM_EVENTS; i++) begin
      int gap;
      int records;
      int pick = $urandom % 100;
      if (pick < 35) gap = 1;
      else if (pick < 60) gap = 2 + $urandom % 5;
      else gap = 7 + $urandom % 44;
      due_cycle += gap;
      if (event_count >= SLOTS && due_cycle < events[event_count-SLOTS].due + REUSE_GAP) begin
        due_cycle = events[event_count-SLOTS].due + REUSE_GAP;
      end
      records = ($urandom % 100 < 40) ? 0 : 1 + $urandom % 8;
      pick = $urandom % 100;
      if (pick < 80) add_event(due_cycle, records, 0, 1'b0);
      else if (pick < 88) add_event(due_cycle, records, 0, 1'b0, due_cycle - 20 + $urandom % 24);
      else if (pick < 94) add_event(due_cycle, records, 0, 1'b0, due_cycle + 1 + $urandom % 30);
      else add_event(due_cycle, records, 0, 1'b0, NEVER);
    end
  endtask

  // ==========================================================================
  // CHECKS OF ONE CYCLE
  // ==========================================================================
  task automatic check_trailer(int number);
    trailer_word_t word;
    event_t ev = events[number];
    bit late = ev.presented > ev.due;
    logic [STATUS_W-1:0] status;
    word = trailer_word_t'(tdata);
    checks++;
    if (word.event_id !== ev.id) begin
      error($sformatf("event %0d: trailer ID %h, expected %h", number, word.event_id, ev.id));
    end
    if (int'(word.tracks) != ev.sent) begin
      error($sformatf(
            "event %0d: trailer counts %0d records, %0d sent", number, word.tracks, ev.sent));
    end
    if (word.status[ST_LATE] !== late) begin
      error($sformatf(
            "event %0d: late bit %b, presented at %0d, due at %0d",
            number,
            word.status[ST_LATE],
            ev.presented,
            ev.due
            ));
    end
    if (ev.presented < ev.due) begin
      error($sformatf(
            "event %0d: trailer presented at %0d, before its due cycle %0d",
            number,
            ev.presented,
            ev.due
            ));
    end
    if (ev.presented <= settled_at(number)) begin
      error($sformatf(
            "event %0d: trailer presented at %0d, before its input settled at %0d",
            number,
            ev.presented,
            settled_at(
                number
            )
            ));
    end
    if (ev.close_asked >= 0 && ev.close_asked < ev.due) begin
      error($sformatf(
            "event %0d: input closed by out at %0d, before its due cycle %0d",
            number,
            ev.close_asked,
            ev.due
            ));
    end
    if (ev.flushed) begin
      if (!word.status[ST_FLUSHED] || word.status[ST_ENC_DEADLINE] || word.status[ST_COMB_DEADLINE]
          || word.status[ST_DUP_DEADLINE] || ev.beats != 0) begin
        error($sformatf(
              "event %0d: flushed event with status %b and %0d beats", number, word.status, ev.beats
              ));
      end
    end else begin
      status = ev.status;
      status[ST_LATE] = late;
      if (ev.sent < ev.records) status[ST_DUP_DEADLINE] = 1'b1;
      if (word.status !== status || word.roads !== ev.roads || word.combs !== ev.combs
          || word.invalid_layers !== ev.invalid) begin
        error($sformatf("event %0d: trailer %h, status expected %b", number, tdata, status));
      end
      if (ev.sent > ev.records) error($sformatf("event %0d: %0d records sent", number, ev.sent));
    end
  endtask

  // out closes the input in the first cycle in which the trailer could leave, if it is open then
  function automatic void check_close(int number, int first, bit asks);
    int asked = events[number].close_asked;
    checks++;
    if (asks && asked != first) begin
      error($sformatf("event %0d: input closed by out at %0d, expected at %0d", number, asked, first
            ));
    end else if (!asks && asked >= 0) begin
      error($sformatf(
            "event %0d: input closed by out at %0d, closed upstream at %0d",
            number,
            asked,
            events[number].closes
            ));
    end
  endfunction

  // Timing rules, once the trailer has been taken
  task automatic check_timing(int number);
    event_t ev = events[number];
    int previous_taken = number > 0 ? events[number-1].taken : -1;
    bit nothing_left;
    bit stream_free;

    if (ev.directed && (ev.ended < 0 || ev.ended > ev.due - FEED_LEAD)) begin
      error($sformatf(
            "event %0d: input ended at %0d, too late for due cycle %0d", number, ev.ended, ev.due));
    end

    // Late only when the stream held this event's beats, or the previous trailer past D - 2
    stream_free = ev.ended >= 0 && ev.ended <= ev.due - FEED_LEAD;
    if (number > 0) begin
      event_t earlier = events[number-1];
      stream_free = stream_free && stalled_between(earlier.first_shown, ev.presented - 1) == 0 &&
          (earlier.on_time_owed || earlier.taken <= ev.due - 2);
    end
    if (stream_free) begin
      bit asks;
      int expected = presented_after(number, ev.due, asks);
      checks++;
      events[number].on_time_owed = expected == ev.due;
      check_close(number, ev.due, asks);
      if (ev.presented != expected) begin
        error($sformatf(
              "event %0d: trailer presented at %0d, due at %0d, settled at %0d, with the stream free",
              number,
              ev.presented,
              ev.due,
              settled_at(
                  number
              )
              ));
      end else if (expected > ev.due) begin
        if (asks) hit_closed_by_out++;
        else hit_settle_late++;
      end else if (number > 0 && ev.due == events[number-1].due + 1) begin
        hit_next_on_time++;
      end
      if (!ev.flushed && previous_taken + 2 * ev.records + AMPLE <= ev.due) begin
        if (ev.sent != ev.records) begin
          error($sformatf(
                "event %0d: %0d of %0d records sent in %0d cycles",
                number,
                ev.sent,
                ev.records,
                ev.due - previous_taken
                ));
        end else if (ev.records > 0) begin
          hit_every_record++;
        end
      end
    end
    if (!ev.flushed && ev.sent < ev.records && ev.presented == ev.due) hit_cut++;

    // With no record that may still start, the trailer follows the previous one at once
    nothing_left = ev.records == 0 || (ev.flushed && ev.flush_cycle <= previous_taken)
        || previous_taken >= ev.due - 2;
    if (number > 0 && ev.ended >= 0 && ev.ended < previous_taken && nothing_left) begin
      bit asks;
      int first = ev.due > previous_taken + 1 ? ev.due : previous_taken + 1;
      int expected = presented_after(number, first, asks);
      checks++;
      hit_follow++;
      check_close(number, first, asks);
      if (expected > first && asks) hit_closed_by_out++;
      if (ev.presented != expected) begin
        error($sformatf(
              "event %0d: trailer presented at %0d, previous taken at %0d, due at %0d",
              number,
              ev.presented,
              previous_taken,
              ev.due
              ));
      end else if (expected > ev.due) begin
        hit_follow_late++;
      end else if (ev.flushed && ev.due == events[number-1].due + 1) begin
        hit_flushed_follow++;
      end
    end
  endtask

  task automatic check_stream();
    int number = out_event;
    if (held_r && (!tvalid || tdata !== held_data || tuser !== held_user || tlast !== held_last))
    begin
      error("track stream changed before it was taken");
    end
    stalls[cycle+1] = stalls[cycle] + (tvalid && !tready ? 1 : 0);
    if (!tvalid) return;
    if (number >= event_count) begin
      error("track beat with no event due");
      return;
    end

    // Beats as first presented
    if (!held_r) begin
      if (events[number].first_shown < 0) begin
        events[number].first_shown = cycle;
        expect_start.push_back('{cycle + 1, number % SLOTS});
      end
      case (tuser)
        OUT_TRACK_0: begin
          if (cycle > events[number].due - 2) begin
            error($sformatf(
                  "event %0d: record started at %0d, due at %0d", number, cycle, events[number].due
                  ));
          end
          if (tdata !== word_of(number, events[number].sent, 1'b0)) begin
            error($sformatf(
                  "event %0d: record %0d first beat %h", number, events[number].sent, tdata));
          end
        end
        OUT_TRACK_1: begin
          if (tdata !== word_of(number, events[number].sent - 1, 1'b1)) begin
            error($sformatf(
                  "event %0d: record %0d second beat %h", number, events[number].sent - 1, tdata));
          end
        end
        OUT_TRAILER: events[number].presented = cycle;
        default: error("track beat of type 3");
      endcase
      if (tlast != (tuser == OUT_TRAILER)) error("last set on a record beat");
    end

    // Beats as taken
    if (tready) begin
      if (tuser != OUT_TRAILER) begin
        events[number].beats++;
        if (tuser == OUT_TRACK_0) events[number].sent++;
      end else begin
        trailer_word_t word = trailer_word_t'(tdata);
        events[number].taken = cycle;
        check_trailer(number);
        check_timing(number);
        expect_release.push_back('{cycle + 1, number % SLOTS,
                                 events[number].presented > events[number].due,
                                 word.status[ST_DUP_DEADLINE]});
        out_event++;
      end
    end
  endtask

  task automatic check_reports();
    bit want_release = expect_release.size() > 0 && expect_release[0].cycle == cycle;
    bit want_start = expect_start.size() > 0 && expect_start[0].cycle == cycle;
    release_t rel;
    if (release_valid !== want_release) begin
      error($sformatf("release %b, expected %b", release_valid, want_release));
    end
    if (start_valid !== want_start) begin
      error($sformatf("start %b, expected %b", start_valid, want_start));
    end
    if (want_start) begin
      checks++;
      if (int'(start_slot) != expect_start[0].slot) begin
        error($sformatf("start of slot %0d, expected %0d", start_slot, expect_start[0].slot));
      end
      void'(expect_start.pop_front());
    end
    rel = want_release ? expect_release[0] : '{0, 0, 0, 0};
    if (event_strobe[EV_OUTPUT] !== want_release || event_strobe[EV_LATE] !== rel.late
        || event_strobe[EV_DUP_DEADLINE] !== rel.cut) begin
      error($sformatf(
            "event strobes %b, expected output %b late %b cut %b",
            event_strobe,
            want_release,
            rel.late,
            rel.cut
            ));
    end
    if (want_release) begin
      checks++;
      if (int'(release_slot) != rel.slot) begin
        error($sformatf("release of slot %0d, expected %0d", release_slot, rel.slot));
      end
      slot_owner[rel.slot] = -1;
      void'(expect_release.pop_front());
    end
    if (close_valid) begin
      int owner = slot_owner[close_slot];
      checks++;
      if (owner < 0) begin
        error($sformatf("close of free slot %0d", close_slot));
      end else if (events[owner].close_asked >= 0) begin
        error($sformatf("event %0d: input closed by out a second time", owner));
      end else if (closed_at(owner) <= cycle - 1) begin
        error($sformatf("event %0d: out closed an input closed at %0d", owner, closed_at(owner)));
      end else begin
        events[owner].close_asked = cycle - 1;
      end
    end
    if (discard_valid) begin
      int owner = slot_owner[discard_slot];
      hit_discard++;
      if (owner < 0 || (events[owner].ended >= 0 && events[owner].ended < cycle - 1)) begin
        error($sformatf("discard of slot %0d, whose event has ended", discard_slot));
      end
    end
  endtask

  // ==========================================================================
  // INPUTS OF THE NEXT CYCLE
  // ==========================================================================
  task automatic drive();
    int next = cycle + 1;
    bit stall = 1'b0;

    // Input beat taken, then the next one
    if ((track.valid || track.last) && track_ready) begin
      if (track.last) begin
        events[feed_event].ended = cycle;
        feed_event++;
        feed_index = 0;
      end else begin
        feed_index++;
      end
    end
    if (next_open < event_count && next >= events[next_open].open_at
        && slot_owner[next_open%SLOTS] < 0) begin
      slot_owner[next_open%SLOTS] = next_open;
      events[next_open].opened = next;
      slot_status[next_open%SLOTS] <= '{
          event_id: events[next_open].id,
          status: events[next_open].status,
          invalid_layers: events[next_open].invalid,
          roads: events[next_open].roads,
          combs: events[next_open].combs
      };
      next_open++;
    end
    if (feed_event < next_open) begin
      track.valid <= feed_index < events[feed_event].records;
      track.last  <= feed_index == events[feed_event].records;
      track.track <= record_of(feed_event, feed_index);
    end else begin
      track <= '0;
    end

    // A flush marks every busy event whose output has not started
    if (flush_at.size() > 0 && flush_at[0] == cycle) begin
      void'(flush_at.pop_front());
      foreach (slot_owner[slot]) begin
        int owner = slot_owner[slot];
        if (owner >= 0 && events[owner].first_shown < 0) begin
          events[owner].flushed = 1'b1;
          events[owner].flush_cycle = cycle;
        end
        if (owner >= 0 && closed_at(owner) > cycle + OUT_CLOSE_SHOWN) begin
          events[owner].closes = cycle + OUT_CLOSE_SHOWN;
        end
      end
    end
    flush <= flush_at.size() > 0 && flush_at[0] == next;

    // The due level rises at D - 2 and the flushed level three cycles after the pulse
    for (int slot = 0; slot < SLOTS; slot++) begin
      int owner = slot_owner[slot];
      due[slot] <= owner >= 0 && next >= events[owner].due - 2;
      flushed[slot] <= owner >= 0 && events[owner].flushed && next >= events[owner].flush_cycle + 3;
      input_closed[slot] <= owner >= 0 && next >= closed_at(owner);
      input_settled[slot] <= owner >= 0 && next >= settled_at(owner);
    end

    foreach (stall_from[i]) begin
      if (next >= stall_from[i] && next < stall_to[i]) begin
        stall = stall_to[i] - stall_from[i] > 100 ? $urandom % 100 < STALL_PERCENT : 1'b1;
      end
    end
    tready <= !stall;

    held_r <= tvalid && !tready;
    held_data <= tdata;
    held_user <= tuser;
    held_last <= tlast;
  endtask

  // ==========================================================================
  // RESET UNDER A HELD BEAT
  // ==========================================================================
  // A beat is held with ready low, then reset is applied with the sink ready. Track valid must
  // be low in every reset cycle, and the first beat taken from the reset on must be the first
  // record of the event opened after it.
  int reset_cycles = 0;
  int reset_cases = 0;
  bit taking = 1'b0;  // collect the beats taken
  logic [65:0] taken[$];  // tuser and tdata

  task automatic step();
    @(posedge clk);
    if (rst_n === 1'b0) begin
      reset_cycles++;
      if (tvalid !== 1'b0) error($sformatf("track valid %b in a reset cycle", tvalid));
    end
    if (taking && tvalid === 1'b1 && tready === 1'b1) taken.push_back({tuser, tdata});
    cycle++;
  endtask

  task automatic feed(int number, int records);
    for (int index = 0; index <= records; index++) begin
      track.valid <= index < records;
      track.last  <= index == records;
      track.track <= record_of(number, index);
      do step(); while (track_ready !== 1'b1);
    end
    track <= '0;
  endtask

  task automatic wait_valid(string what);
    int waited = 0;
    while (tvalid !== 1'b1 && waited < 100) begin
      step();
      waited++;
    end
    if (tvalid !== 1'b1) error($sformatf("no %s presented", what));
  endtask

  // Events use numbers that are multiples of SLOTS, so their records carry slot 0
  task automatic reset_case(int length, bit hold_trailer, int old_number, int new_number);
    logic [65:0] beat;
    trailer_word_t word;
    logic [EVENT_ID_W-1:0] new_id = EVENT_ID_W'(16'h7000 + new_number);

    // Clean start, so that a failed case leaves nothing to the next
    reset_cases++;
    rst_n <= 1'b0;
    slot_status <= '0;
    due <= '0;
    input_closed <= '0;
    input_settled <= '0;
    track <= '0;
    tready <= 1'b1;
    repeat (2) step();
    rst_n <= 1'b1;
    step();

    // Event in slot 0 with its first beat held, its input settled
    tready <= 1'b0;
    input_closed[0] <= 1'b1;
    input_settled[0] <= 1'b1;
    slot_status[0] <= '{
        event_id: EVENT_ID_W'(16'h6000 + old_number),
        status: '0,
        invalid_layers: '0,
        roads: '0,
        combs: '0
    };
    step();
    if (hold_trailer) begin
      feed(old_number, 0);
      due[0] <= 1'b1;
      wait_valid("held trailer");
      if (tlast !== 1'b1) error("held beat is not the trailer");
    end else begin
      feed(old_number, 3);
      wait_valid("held record");
      if (tuser !== OUT_TRACK_0 || tdata !== word_of(old_number, 0, 1'b0)) begin
        error($sformatf("held beat %h of type %0d", tdata, tuser));
      end
    end
    repeat (3) step();

    // Reset with the sink ready. The inputs from registers upstream hold for the first reset
    // cycle and are cleared from the second.
    taking = 1'b1;
    rst_n  <= 1'b0;
    tready <= 1'b1;
    step();
    slot_status <= '0;
    due <= '0;
    input_closed <= '0;
    input_settled <= '0;
    track <= '0;
    repeat (length - 1) step();
    rst_n <= 1'b1;
    step();

    // New event in slot 0, its input settled
    input_closed[0]  <= 1'b1;
    input_settled[0] <= 1'b1;
    slot_status[0]   <= '{event_id: new_id, status: '0, invalid_layers: '0, roads: '0, combs: '0};
    step();
    feed(new_number, 2);
    while (taken.size() < 4 && cycle < WATCHDOG_CYCLES) step();
    due[0] <= 1'b1;
    while (taken.size() < 5 && cycle < WATCHDOG_CYCLES) step();
    taking = 1'b0;
    due[0] <= 1'b0;
    input_closed[0] <= 1'b0;
    input_settled[0] <= 1'b0;
    slot_status[0] <= '0;
    repeat (3) step();

    // Beats taken from the reset on
    checks++;
    if (taken.size() != 5) begin
      error($sformatf("reset of %0d: %0d beats taken, expected 5", length, taken.size()));
    end
    for (int index = 0; index < 4 && index < taken.size(); index++) begin
      beat = {index % 2 ? OUT_TRACK_1 : OUT_TRACK_0, word_of(new_number, index / 2, index % 2)};
      if (taken[index] !== beat) begin
        error($sformatf(
              "reset of %0d: beat %0d taken %h, expected %h", length, index, taken[index], beat));
      end
    end
    if (taken.size() >= 5) begin
      word = trailer_word_t'(taken[4][63:0]);
      if (taken[4][65:64] !== OUT_TRAILER || word.event_id !== new_id || word.tracks != 2) begin
        error($sformatf("reset of %0d: trailer taken %h", length, taken[4]));
      end
    end
    taken.delete();
  endtask

  task automatic run_reset();
    repeat (4) step();
    rst_n <= 1'b1;
    step();
    reset_case(1, 1'b0, 8, 16);
    reset_case(5, 1'b0, 24, 32);
    reset_case(1, 1'b1, 40, 48);
    reset_case(5, 1'b1, 56, 64);
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    automatic int seed;
    automatic string test = "timing";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("TEST=%s", test));
    foreach (slot_owner[slot]) slot_owner[slot] = -1;
    stalls[0] = 0;
    build_directed();
    build_random();
    track = '0;
    slot_status = '0;
    due = '0;
    input_closed = '0;
    input_settled = '0;
    flush = 1'b0;
    flushed = '0;
    tready = 1'b1;
    if (test == "reset") begin
      run_reset();
      $display("checks %0d, errors %0d, reset cases %0d, reset cycles %0d", checks, errors,
               reset_cases, reset_cycles);
      if (errors == 0 && checks == 4 && reset_cycles == 4 + 4 * 2 + 2 * (1 + 5)) begin
        $display("TEST PASSED");
      end else begin
        $error("%0d errors", errors);
        $display("TEST FAILED");
      end
      $finish;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    while (out_event < event_count && cycle < WATCHDOG_CYCLES) begin
      @(posedge clk);
      check_stream();
      check_reports();
      drive();
      cycle++;
    end
    repeat (4) @(posedge clk);

    $display("checks %0d, errors %0d, events %0d of %0d in %0d cycles", checks, errors, out_event,
             event_count, cycle);
    $display(
        "next on time %0d, follow %0d, follow late %0d, flushed follow %0d, cut %0d, every record %0d, discards %0d, closed by out %0d, settle late %0d",
        hit_next_on_time, hit_follow, hit_follow_late, hit_flushed_follow, hit_cut,
        hit_every_record, hit_discard, hit_closed_by_out, hit_settle_late);
    if (out_event != event_count) begin
      errors++;
      $error("%0d trailers left after %0d cycles", event_count - out_event, cycle);
    end
    if (hit_next_on_time < 20 || hit_follow_late < 3 || hit_flushed_follow < 3 || hit_cut < 5
        || hit_every_record < 5 || hit_closed_by_out < 5 || hit_settle_late < 3) begin
      errors++;
      $error("a required case was never reached");
    end
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
