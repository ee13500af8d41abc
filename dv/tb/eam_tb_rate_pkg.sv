// Top-level tests above and at the rated event rate: output cuts, skipped usage scans and links
// that send any sequence of beats.
package eam_tb_rate_pkg;
  import eam_tb_pkg::*;
  import eam_tb_model_pkg::*;
  import eam_tb_env_pkg::*;
  import eam_tb_probe_pkg::*;
  import eam_tb_tests_pkg::*;
  import eam_tb_sweep_pkg::*;

  class tb_rate_tests extends tb_late_gap_tests;
    localparam int KEPT_TRACKS = 64;
    localparam int FAST_PERIOD = 72;
    localparam int MEDIUM_PERIOD = 100;
    localparam int LONG_FRAME_STUBS = 127;
    localparam int LONG_FRAMES = 40;
    localparam int SHORT_FRAME_MAX = 8;
    localparam int HEADER_EVENTS = 4;  // events of the stream whose layers send only headers
    localparam int BIG_LAYER_STUBS = 128;
    localparam int SMALL_LAYER_STUBS = 10;
    localparam int CLOSE_LIMIT = 137;  // latest input close of the rated usage stream
    localparam int HOLD_FROM = 6;  // event of the held stream whose first record starts the hold
    localparam int HOLD_CYCLES = 300;
    localparam int CATCH_UP = 32;  // cycles after a hold within which the output has caught up

    int wild_road;
    longint not_scanned_before;
    int serial_before;
    tb_track pool[$];

    function new(tb_env env);
      super.new(env);
    endfunction

    task run(string name);
      case (name)
        "top_rate_frames_72": frames_stream(FAST_PERIOD, env.banks > 2 ? 14 : 24);
        "top_rate_frames_100": frames_stream(MEDIUM_PERIOD, env.banks > 2 ? 12 : 20);
        "top_rate_headers_one": header_storm(1);
        "top_rate_headers_all": header_storm(LAYERS);
        "top_rate_long_frames_one": open_frames(1, 0);
        "top_rate_long_frames_all": open_frames(LAYERS, 0);
        "top_rate_short_frames_one": open_frames(1, 1);
        "top_rate_short_frames_all": open_frames(LAYERS, 1);
        "top_rate_usage_ab": usage_pairs(env.banks > 2 ? 8 : 16);
        "top_rate_usage_random": usage_random(env.banks > 2 ? 10 : 24);
        "top_rate_skip_clear": skip_clear();
        "top_rate_backpressure": held_stream(env.banks > 2 ? 16 : 24);
        "top_rate_refused_layers": refused_layers();
        default: begin
          super.run(name);
          return;
        end
      endcase
      env.finish();
    endtask

    // ------------------------------------------------------------------------
    // SETUP AND USAGE CHECKS
    // ------------------------------------------------------------------------
    // Patterns of exact words on random tracks and one all-wildcard pattern. With duplicate
    // removal off and the default cut every track passes, so an event that carries every track
    // of the pool at majority 6 keeps all of them.
    task rate_setup(int tracks, int majority, int dup_threshold, bit distinct = 0);
      int roads[$];
      start(8, 0, 0);
      if (distinct) distinct_pool(tracks);
      else random_tracks(tracks, pool);
      env.load_patterns(pool, roads, 0);
      load_wildcard(wild_road);
      env.axil_write(REG_MAJORITY, 32'(majority));
      env.axil_write(REG_DUP_THRESHOLD, 32'(dup_threshold));
      env.set_run(1);
      not_scanned_before = env.model.event_counter[EC_NOT_SCANNED];
      serial_before = env.model.serial;
    endtask

    // Tracks on one free module per layer whose superstrip is its strip, each on strips of its
    // own, so that each road has one combination
    task distinct_pool(int count);
      logic [127:0] beats[$];
      int ids[LAYERS];
      bit used[LAYERS][int];
      free_modules(ids, beats);
      env.load(beats);
      pool.delete();
      for (int i = 0; i < count; i++) begin
        tb_track track = new();
        for (int layer = 0; layer < LAYERS; layer++) begin
          int strip;
          do strip = $urandom % SS_MAX; while (used[layer].exists(strip));
          used[layer][strip] = 1;
          track.module_id[layer] = ids[layer];
          track.strip[layer] = strip;
          track.zstrip[layer] = $urandom % 32;
          track.ss[layer] = strip;
        end
        pool.push_back(track);
      end
    endtask

    // Above the rated rate a stage may reach its default deadline
    function void allow_cuts(int events);
      for (int serial = env.model.serial; serial < env.model.serial + events + SLOTS; serial++) begin
        env.cut_at_defaults[serial] = 1;
      end
    endfunction

    task read_usage(int road, output int value);
      longint effect;
      int cycles;
      setting_write(REG_USAGE_ADDR, 32'(road), effect);
      wait_usage(road, effect, value, cycles);
    endtask

    // Every accepted event since the setup is counted by the all-wildcard pattern or in
    // counter 21, exactly once. An event whose match may have been cut counts zero or one.
    // With exact set, no event may be skipped.
    task check_wildcard_usage(string what, bit exact);
      int value;
      logic [31:0] not_scanned;
      int accepted = env.model.serial - serial_before;
      int open_flags = 0;
      int flagged = 0;
      longint skipped;
      for (int serial = serial_before; serial < env.model.serial; serial++) begin
        ref_event ev = find_event(serial);
        if (ev == null) continue;
        if (env.model.usage_cut(ev)) open_flags++;
        else if (!ev.flushed) foreach (ev.flagged[i]) if (ev.flagged[i] == wild_road) flagged++;
      end
      read_usage(wild_road, value);
      env.axil_read(REG_EVENT_COUNTERS + 12'(4 * EC_NOT_SCANNED), not_scanned);
      env.compared++;
      skipped = longint'(not_scanned) - not_scanned_before;
      env.coverage.sample_rate(0, skipped > 0, 0);
      $display("%0d: %s: %0d events accepted, wildcard count %0d, %0d not scanned", env.now, what,
               accepted, value, skipped);
      if (flagged + open_flags != accepted) begin
        env.fail($sformatf(
                 "%s: stimulus flags the wildcard in %0d of %0d events", what, flagged, accepted));
      end
      if (longint'(value) + skipped > accepted || longint'(value) + skipped < flagged) begin
        env.fail($sformatf(
                 "%s: wildcard count %0d and %0d events not scanned, %0d events accepted",
                 what,
                 value,
                 skipped,
                 accepted
                 ));
      end
      if (exact) begin
        check_value({what, ": events not scanned"}, skipped, 0);
        check_value({what, ": events the model lets skip"}, env.model.not_scanned_extra, 0);
        check_value({what, ": wildcard count"}, value, accepted);
      end
    endtask

    // ------------------------------------------------------------------------
    // FRAMES ABOVE THE RATED RATE
    // ------------------------------------------------------------------------
    function tb_event pool_event(int skew);
      tb_event ev = env.make_event(next_id, pool, 0, skew);
      next_id++;
      return ev;
    endfunction

    // Complete frames on all layers with 64 kept tracks each. The trailers are 72 or 100 cycles
    // apart, so each event sends the records that fit before its D - 2 and sets bit 13.
    task frames_stream(int period, int events);
      longint open;
      rate_setup(KEPT_TRACKS, LAYERS, 0, 1);
      allow_cuts(events);
      env.loose_stages = 1;
      env.dup_cut_allowed = 0;
      open = env.now + LEAD_IN;
      for (int i = 0; i < events; i++) env.send(pool_event(period - KEPT_TRACKS - 5), open + i * period);
      env.drain();
      check_one_trailer_each(serial_before);
      check_counters_cut(events);
      check_wildcard_usage($sformatf("frames every %0d cycles", period), 0);
      check_all_usage($sformatf("frames every %0d cycles", period));
    endtask

    // Events past the rate must be cut at the output once their records outgrow the gap
    task check_counters_cut(int events);
      int cuts = 0;
      for (int serial = serial_before; serial < env.model.serial; serial++) begin
        ref_event ev = find_event(serial);
        if (ev != null && ev.out_cut) cuts++;
      end
      $display("%0d of %0d events cut at the output", cuts, env.model.serial - serial_before);
      if (cuts == 0) env.fail("stimulus: no event was cut at its due cycle");
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // HEADERS ON EVERY BEAT
    // ------------------------------------------------------------------------
    // Headers on every cycle for one event period: mostly the ID the other layers send, else
    // the next ID or a random one
    function void header_run(int layer, logic [15:0] id, longint start, int cycles);
      for (int c = 0; c < cycles; c++) begin
        link_beat_t beat;
        int pick = $urandom % 100;
        logic [15:0] header_id = pick < 60 ? id : pick < 85 ? id + 16'd1 : 16'($urandom);
        beat.kind  = BEAT_HEADER;
        beat.data  = {16'($urandom), header_id};
        beat.last  = 1'b0;
        beat.cycle = start + c;
        env.stub_queue[layer].push_back(beat);
      end
    endfunction

    // A stream at one event per 144 cycles in which the first layers send only headers during
    // a few events, then frames again. The events after must be whole.
    task header_storm(int layers);
      localparam int EVENTS = 12;
      localparam int FIRST_STORM = 3;
      longint open;
      rate_setup(30, 0, 3);
      allow_cuts(3 * EVENTS);
      env.loose_stages = 1;
      open = env.now + LEAD_IN;
      for (int i = 0; i < EVENTS; i++) begin
        tb_event ev = tracks_event(pool, 4, 6, 3);
        longint at = open + i * PERIOD;
        if (i >= FIRST_STORM && i < FIRST_STORM + HEADER_EVENTS) begin
          for (int layer = 0; layer < layers; layer++) begin
            ev.layer[layer] = null;
            header_run(layer, ev.id, at, PERIOD);
          end
        end
        env.send(ev, at);
        env.wait_until(at + MIDWAY);
      end
      env.drain();
      check_one_trailer_each(serial_before);
      for (int serial = serial_before; serial < env.model.serial; serial++) begin
        ref_event ev = find_event(serial);
        if (ev == null || ev.t_open < open + (FIRST_STORM + HEADER_EVENTS + 2) * PERIOD) continue;
        if (ev.invalid_mask != '0) env.fail({ev.name(), ": invalid layers after the headers"});
      end
      env.check_counters();
      check_wildcard_usage(layers == 1 ? "headers on one layer" : "headers on every layer", 0);
    endtask

    // ------------------------------------------------------------------------
    // FRAMES WITHOUT COUNT AND CRC
    // ------------------------------------------------------------------------
    // Back-to-back frames of a header and stubs with no count or CRC beat on the first layers,
    // the others dead. Long frames carry 127 stubs, short ones 0 to 8. Majority 0 makes every
    // loaded pattern a road, so the wildcard counts every event. A whole event follows.
    task open_frames(int layers, bit short_frames);
      int frames = short_frames ? 200 : LONG_FRAMES;
      longint at;
      tb_track none[$];
      rate_setup(20, 0, 3);
      allow_cuts(frames + 2);
      env.loose_stages = 1;
      env.axil_write(REG_DEAD_LAYERS, 32'(6'b111111 & ~((1 << layers) - 1)));
      at = env.now + LEAD_IN;
      for (int i = 0; i < frames; i++) begin
        int stubs = short_frames ? $urandom % (SHORT_FRAME_MAX + 1) : LONG_FRAME_STUBS;
        tb_event ev = env.make_event(next_id, none, 0, 0);
        next_id++;
        for (int layer = 0; layer < LAYERS; layer++) begin
          if (layer >= layers) begin
            ev.layer[layer] = null;
            continue;
          end
          for (int s = 0; s < stubs; s++) begin
            int ss;
            ev.layer[layer].stubs.push_back(env.geometry.random_stub(layer, ss));
          end
          ev.layer[layer].trailer_loss = 2;
          ev.error[layer] = ERR_MISSING_TRAILER;
        end
        env.send(ev, at);
        at += 1 + stubs;
      end
      env.drain();
      check_one_trailer_each(serial_before);
      check_wildcard_usage(short_frames ? "short frames" : "long frames", 0);

      // Whole event after the frames
      env.axil_write(REG_DEAD_LAYERS, 32'd0);
      env.axil_write(REG_MAJORITY, 32'd5);
      begin
        int after_frames = env.model.serial;
        env.send(tracks_event(pool, 4, 5, 3), env.now + PERIOD);
        env.drain();
        check_value("whole events after the frames", env.model.serial - after_frames, 1);
        for (int serial = after_frames; serial < env.model.serial; serial++) begin
          ref_event ev = find_event(serial);
          if (ev != null && (ev.invalid_mask != '0 || (ev.seen_trailer[63:48] & 16'hF81F) != '0))
          begin
            env.fail({ev.name(), ": the event after the frames is not whole"});
          end
        end
      end
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // USAGE COUNTS AT THE RATED RATE
    // ------------------------------------------------------------------------
    // Event A closes at about 130 cycles with 128 stubs on one layer, event B opens 144 cycles
    // after A with 10 stubs a layer. Every event must be counted. Layer 0 opens every event, so
    // the openings are exactly 144 cycles apart.
    task usage_pairs(int pairs);
      longint open;
      rate_setup(30, 5, 3);
      open = env.now + LEAD_IN;
      for (int i = 0; i < 2 * pairs; i++) begin
        bit big = i % 2 == 0;
        int layer_big = (i / 2) % LAYERS;
        tb_event ev = tracks_event(pool, 3, 0, 0);
        for (int layer = 0; layer < LAYERS; layer++) begin
          int wanted = big && layer == layer_big ? BIG_LAYER_STUBS : SMALL_LAYER_STUBS;
          while (ev.layer[layer].stubs.size() < wanted) begin
            int ss;
            ev.layer[layer].stubs.push_back(env.geometry.random_stub(layer, ss));
          end
          ev.layer[layer].stubs.shuffle();
          ev.skew[layer] = layer == 0 ? 0 : $urandom % 2;
        end
        env.send(ev, open + i * PERIOD);
        env.wait_until(open + i * PERIOD + MIDWAY);
      end
      env.drain();
      check_closes(CLOSE_LIMIT);
      check_one_trailer_each(serial_before);
      env.check_counters();
      check_wildcard_usage("A and B events", 1);
      check_all_usage("A and B events");
    endtask

    // One event per 144 cycles, each layer closing at a random time up to 137 cycles. Layer 0
    // starts every event, so the openings are exactly 144 cycles apart.
    task usage_random(int events);
      longint open;
      rate_setup(30, 5, 3);
      open = env.now + LEAD_IN;
      for (int i = 0; i < events; i++) begin
        tb_event ev = tracks_event(pool, 2 + $urandom % 4, 0, 0);
        for (int layer = 0; layer < LAYERS; layer++) begin
          int wanted = $urandom % 100;
          int close;
          while (ev.layer[layer].stubs.size() < wanted) begin
            int ss;
            ev.layer[layer].stubs.push_back(env.geometry.random_stub(layer, ss));
          end
          while (ev.layer[layer].stubs.size() > MAX_STUBS) void'(ev.layer[layer].stubs.pop_back());
          ev.layer[layer].stubs.shuffle();
          close = ev.layer[layer].stubs.size() + 2;
          ev.skew[layer] = layer == 0 ? 0 : $urandom % (CLOSE_LIMIT - close + 1);
        end
        env.send(ev, open + i * PERIOD);
        env.wait_until(open + i * PERIOD + MIDWAY);
      end
      env.drain();
      check_closes(CLOSE_LIMIT);
      check_one_trailer_each(serial_before);
      env.check_counters();
      check_wildcard_usage("random closes", 1);
      check_all_usage("random closes");
    endtask

    function void check_closes(int limit);
      for (int serial = serial_before; serial < env.model.serial; serial++) begin
        ref_event ev = find_event(serial);
        if (ev == null) continue;
        if (ev.t_close < 0 || ev.t_close - ev.t_open > limit) begin
          env.fail($sformatf("stimulus: %s closed at %0d", ev.name(), ev.t_close - ev.t_open));
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // A SKIPPED EVENT WITH THE CLEAR
    // ------------------------------------------------------------------------
    // Two whole events count every pattern twice. Then three small events open a few cycles
    // apart: the first is counted at once, the second waits and is skipped when the third's
    // copy comes, and the third is counted after the first. The clear bit is set for the second
    // alone, so it passes to the third, and the counts restart with it: each track of the third
    // counts 1, the wildcard 1 and every other pattern 0.
    task skip_clear();
      localparam int APART = 12;
      tb_track sets[3][$];
      tb_event ev;
      int expected[int];
      int value;
      longint effect;
      longint at;
      logic [31:0] not_scanned;
      int first;
      rate_setup(12, 5, 3);
      for (int k = 0; k < 3; k++) for (int t = 0; t < 4; t++) sets[k].push_back(pool[4*k+t]);

      // Counts of two
      at = env.now + LEAD_IN;
      for (int i = 0; i < 2; i++) begin
        ev = env.make_event(next_id, pool, 0, 2);
        next_id++;
        env.send(ev, at + i * PERIOD);
      end
      env.drain();

      // The fast triple, the clear set from the first opening to the second
      first = env.model.serial;
      at = env.now + LEAD_IN;
      for (int k = 0; k < 3; k++) begin
        ev = env.make_event(next_id, sets[k], 0, 0);
        next_id++;
        env.send(ev, at + k * APART);
      end
      env.wait_until(at + 1);
      setting_write(REG_USAGE_CTRL, 32'd1 << USAGE_CLEAR, effect);
      env.wait_until(at + APART + 1);
      setting_write(REG_USAGE_CTRL, 32'd0, effect);
      env.drain(300);
      check_value("events of the triple", env.model.serial - first, 3);
      for (int k = 0; k < 3; k++) begin
        ref_event e = find_event(first + k);
        if (e == null) continue;
        check_value($sformatf("clear bit of event %0d of the triple", k), e.snap.usage_clear,
                    k == 1);
      end

      // Every pattern against the restart at the third event
      foreach (env.tables.pattern[road]) expected[road] = 0;
      expected[wild_road] = 1;
      begin
        ref_event third = find_event(first + 2);
        if (third != null) foreach (third.flagged[i]) expected[third.flagged[i]] = 1;
      end
      env.axil_read(REG_EVENT_COUNTERS + 12'(4 * EC_NOT_SCANNED), not_scanned);
      env.compared++;
      env.coverage.sample_rate(0, longint'(not_scanned) > not_scanned_before, 0);
      check_value("events not scanned after the triple", longint'(not_scanned) - not_scanned_before,
                  1);
      foreach (expected[road]) begin
        read_usage(road, value);
        check_value($sformatf("usage count of pattern %0d after the skipped clear", road), value,
                    expected[road]);
      end
      check_all_usage("after the skipped clear");
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // BACKPRESSURE ON A FAST STREAM
    // ------------------------------------------------------------------------
    // Frames every 72 cycles with 64 kept tracks, and track ready low for 300 cycles from the
    // first record of one event. Trailers may be late only while the stream is held; once it
    // is released and the queued trailers have left, every trailer is on time.
    task held_stream(int events);
      longint open;
      longint released;
      int late_after = 0;
      int late_seen = 0;
      rate_setup(KEPT_TRACKS, LAYERS, 0, 1);
      allow_cuts(events);
      env.loose_stages = 1;
      open = env.now + LEAD_IN;
      env.hold_for[serial_before+HOLD_FROM] = HOLD_CYCLES;
      for (int i = 0; i < events; i++) begin
        env.send(pool_event(FAST_PERIOD - KEPT_TRACKS - 5), open + i * FAST_PERIOD);
      end
      env.drain();
      check_one_trailer_each(serial_before);
      if (env.ready_low_first.size() == 0) begin
        env.fail("stimulus: the track stream was never held");
        released = 0;
      end else begin
        released = env.ready_low_last[0] + 1;
      end
      for (int serial = serial_before; serial < env.model.serial; serial++) begin
        ref_event ev = find_event(serial);
        if (ev == null) continue;
        if (ev.late_seen) late_seen++;
        if (ev.due() > released + CATCH_UP && (ev.late_seen || ev.presented != ev.due())) begin
          late_after++;
          env.fail($sformatf(
                   "%s: trailer at %0d, due at %0d, after the stream was released at %0d",
                   ev.name(),
                   ev.presented,
                   ev.due(),
                   released
                   ));
        end
      end
      $display("%0d late trailers, %0d of them after the release", late_seen, late_after);
      if (late_seen == 0) env.fail("stimulus: no trailer was late under the hold");
      check_counters_cut(events);
      check_wildcard_usage("held stream", 0);
    endtask
    // ------------------------------------------------------------------------
    // REFUSED IDS OF SEVERAL LAYERS IN ONE CYCLE
    // ------------------------------------------------------------------------
    // Eight empty events fill the slots, then every layer sends a header with an ID of its own
    // in one cycle. Each opens by a jump and is refused, so counter 2 rises by six.
    task refused_layers();
      logic [31:0] count_before;
      logic [31:0] count_after;
      longint at;
      tb_track none[$];
      rate_setup(4, 5, 3);
      at = env.now + LEAD_IN;
      for (int i = 0; i < SLOTS; i++) begin
        tb_event ev = env.make_event(next_id, none, 0, 0);
        next_id++;
        env.send(ev, at + 4 * i);
      end
      env.wait_until(at + 4 * SLOTS + 20);
      env.axil_read(REG_EVENT_COUNTERS + 12'(4 * EC_REFUSED), count_before);
      at = env.now + 10;
      for (int layer = 0; layer < LAYERS; layer++) begin
        link_beat_t beat;
        beat.kind  = BEAT_HEADER;
        beat.data  = {16'($urandom), next_id + 16'h4000 + 16'(16'h111 * layer)};
        beat.last  = 1'b0;
        beat.cycle = at;
        env.stub_queue[layer].push_back(beat);
      end
      env.wait_until(at + 20);
      env.axil_read(REG_EVENT_COUNTERS + 12'(4 * EC_REFUSED), count_after);
      env.compared++;
      for (int layer = 0; layer < LAYERS; layer++) begin
        check_value($sformatf("refused headers of layer %0d", layer),
                    env.model.layer_counter[layer][LC_REFUSED], 1);
      end
      check_value("refused IDs of one cycle", count_after - count_before, LAYERS);
      env.drain();
      env.check_counters();
    endtask
  endclass

endpackage
