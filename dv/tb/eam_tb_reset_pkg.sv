// Top-level tests of short resets at power-up, in mid-traffic and at chosen bank cycles.
package eam_tb_reset_pkg;
  import eam_tb_pkg::*;
  import eam_tb_model_pkg::*;
  import eam_tb_env_pkg::*;
  import eam_tb_probe_pkg::*;
  import eam_tb_tests_pkg::*;
  import eam_tb_sweep_pkg::*;
  import eam_tb_rate_pkg::*;
  import eam_tb_gate_pkg::*;

  typedef enum int {
    PHASE_INPUT,
    PHASE_SCAN,
    PHASE_COMB,
    PHASE_OUTPUT
  } reset_phase_e;

  typedef enum int {
    AT_FIRST_BEAT,
    AT_COPY,
    AT_TAKE
  } reset_target_e;

  class tb_reset_tests extends tb_gate_tests;
    localparam int SHORT_RESET_MAX = 3;
    localparam int PHASES = 4;
    localparam int TRAFFIC_RESETS = 12;  // every length in every phase
    localparam int GAP_MIN = 60;
    localparam int GAP_MAX = 200;
    localparam int EVENTS_PER_RESET_MAX = 12;
    localparam int READY_LOW_MAX = 40;  // percent of cycles with track ready low
    localparam int RESET_SWEEP_WAIT = 150;  // past the reset sweep of the counts
    localparam int TRIAL_STUBS = 12;  // stubs per layer of a timed event
    localparam int TAKE_APART = 40;  // second timed event, copied while the first is scanned
    localparam int CALIBRATE_LIMIT = 600;
    localparam int MARGIN = 3;  // reset starts swept past each side of its target
    localparam int POWER_EVENTS = 16;
    localparam int HEADER_RESETS = 6;
    localparam int TARGETS = 5;
    localparam int BEAT_LEAD_MAX = 2;  // loader beat taken this many cycles before the reset
    localparam int MAP_IN_SECTOR = 47;

    tb_track reset_pool[$];
    int resets_done;
    int phase_hits[PHASES];
    int length_hits[SHORT_RESET_MAX+1];

    function new(tb_env env);
      super.new(env);
      resets_done = 0;
      foreach (phase_hits[p]) phase_hits[p] = 0;
      foreach (length_hits[l]) length_hits[l] = 0;
    endfunction

    task run(string name);
      case (name)
        "top_reset_power_one": power_stream(1);
        "top_reset_power_two": power_stream(2);
        "top_reset_traffic": traffic_resets();
        "top_reset_phase": phase_sweep();
        "top_reset_power_header": power_header();
        "top_reset_traffic_header": traffic_header();
        "top_reset_loader_beat": loader_beat_resets();
        default: env.fail({"unknown test ", name});
      endcase
      foreach (env.model.scanned[i])
        env.coverage.sample_usage_scan(env.model.scanned[i], env.banks);
      $display("%0d short resets", resets_done);
      env.finish();
    endtask

    // ------------------------------------------------------------------------
    // RESET AND THE FIRST CYCLE AFTER IT
    // ------------------------------------------------------------------------
    // The reset input is low from time zero and rises at the negative edge after the given
    // number of rising edges. Rising edges are counted, because a simulator may take the
    // clock's initial value for a falling edge at time zero. The links hold their beats through
    // the reset, so that the first cycle's header and loader beat wait at the ports as it ends.
    task power_up(int cycles, int index, logic [127:0] beat, tb_event ev, bit every_layer = 0);
      if ($time != 0 || env.vif.rst_n !== 1'b0) begin
        env.fail("stimulus: the power-up reset did not start at time zero");
      end
      env.hold_in_reset = 1;
      first_cycle_stimulus(beat, ev, every_layer);
      repeat (cycles) @(posedge env.vif.clk);
      fork
        begin
          @(negedge env.vif.clk);
          env.vif.rst_n = 1'b1;
          check_value("clock edges of the power-up reset", env.now, cycles);
        end
      join_none
      length_hits[cycles]++;
      resets_done++;
      first_cycle_access(index, int'(beat[119:96]));
    endtask

    // Returns at a negative edge with the first reset edge at the next positive edge but one
    task reset_from(longint first_edge, int cycles, string what, bit need_busy = 0);
      @(negedge env.vif.clk);
      if (env.now > first_edge - 2) begin
        env.fail($sformatf(
                 "stimulus: %s: reset due at %0d, placed at %0d", what, first_edge, env.now + 2));
      end
      while (env.now < first_edge - 2) @(negedge env.vif.clk);
      $display("%0d: reset for %0d cycles from edge %0d, %s, %0d events busy", env.now, cycles,
               first_edge, what, env.model.busy.size());
      if (need_busy && env.model.busy.size() == 0) begin
        env.fail($sformatf("stimulus: %s: no event busy as reset starts", what));
      end
      env.reset_in_traffic(cycles);
      length_hits[cycles]++;
      resets_done++;
    endtask

    // In the first cycle after reset a header waits on one link, a loader beat and an AXI4-Lite
    // access are presented. Links that restart with the block drop the beats they held.
    // With every_layer set the header waits on all six links.
    function void first_cycle_stimulus(logic [127:0] beat, tb_event ev, bit every_layer = 0);
      int header_layer = $urandom % LAYERS;
      for (int layer = 0; layer < LAYERS; layer++) begin
        if (every_layer || layer == header_layer || $urandom % 2) env.stub_queue[layer].delete();
      end
      foreach (ev.skew[layer]) ev.skew[layer] = 0;
      env.send(ev, env.now);
      env.loader_queue.push_back(beat);
      fork
        begin
          wait (env.vif.rst_n === 1'b1);
          @(posedge env.vif.clk);
          for (int layer = 0; layer < LAYERS; layer++) begin
            if (!every_layer && layer != header_layer) continue;
            check_value($sformatf("header on layer %0d in the first cycle after reset", layer),
                        env.vif.stub_tvalid[layer] === 1'b1
                        && env.vif.stub_tready[layer] === 1'b1
                        && env.vif.stub_tuser[layer] == BEAT_HEADER,
                        1);
          end
        end
      join_none
    endfunction

    // One ID on every layer with the run bit clear: each layer counts a refused header, the ID
    // counts one refused event, and nothing is counted as a dead header
    task check_refused_headers(string what);
      logic [31:0] value;
      for (int layer = 0; layer < LAYERS; layer++) begin
        logic [11:0] base = REG_LAYER_COUNTERS + 12'(layer) * REG_LAYER_STRIDE;
        env.axil_read(base + 12'(4 * LC_REFUSED), value);
        check_value($sformatf("%s: refused headers on layer %0d", what, layer), value, 1);
        env.axil_read(base + 12'(4 * LC_DEAD_HEADER), value);
        check_value($sformatf("%s: dead headers on layer %0d", what, layer), value, 0);
      end
      env.axil_read(REG_EVENT_COUNTERS + 12'(4 * EC_REFUSED), value);
      check_value($sformatf("%s: refused events", what), value, 1);
      env.axil_read(REG_EVENT_COUNTERS + 12'(4 * EC_ACCEPTED), value);
      check_value($sformatf("%s: events accepted", what), value, 0);
    endtask

    task first_cycle_access(int index, int road);
      logic [31:0] value;
      longint effect;
      int count;
      int cycles;
      if (index % 2 == 0) begin
        write_and_read(REG_CHI2_CUT, 32'(100000 + $urandom % 100000), REG_DUP_THRESHOLD, value);
        check_value("DUP_THRESHOLD read in the first cycle after reset", value, 3);
      end else begin
        first_cycle_read(road, effect);
        wait_usage(road, effect, count, cycles);
        env.coverage.sample_usage_read(USAGE_READ_RESET, count, cycles);
        check_value("usage count read in the first cycle after reset", count, 0);
      end
    endtask

    function int loaded_road();
      int keys[$];
      foreach (env.tables.pattern[road]) keys.push_back(road);
      return keys[$urandom%keys.size()];
    endfunction

    // After a reset in traffic: the first cycle, a pattern read back, the links' frames
    // refused with run clear, with probe set an event on the cleared loaded bits, then the
    // loaded bits and settings again and run
    task recover(int index, bit counters, bit probe);
      int restored = loaded_road();
      int other = loaded_road();
      first_cycle_stimulus(pattern_beat(restored, env.tables.pattern[restored][71:0], 1'b1),
                           tracks_event(reset_pool, 2, 2, 0));
      first_cycle_access(index, restored);
      if (other != restored) readback_check(TARGET_PATTERN, other);
      env.wait_inputs();
      repeat (4) @(posedge env.vif.clk);
      if (env.model.busy.size() > 0) begin
        env.fail($sformatf("stimulus: %0d events opened with run clear", env.model.busy.size()));
      end
      if (counters) env.check_counters();
      if (probe) begin
        env.set_run(1);
        env.send(tracks_event(reset_pool, 6, 4, 4), env.now + LEAD_IN);
        env.drain();
        env.set_run(0);
      end
      restore_loaded();
      random_settings();
      env.set_run(1);
    endtask

    task random_settings();
      env.axil_write(REG_MAJORITY, 32'(4 + $urandom % 3));
      env.axil_write(REG_DUP_THRESHOLD, 32'($urandom % 5));
      env.axil_write(REG_CHI2_CUT, 32'(60000 + $urandom % 202144));
    endtask

    // ------------------------------------------------------------------------
    // TRAFFIC
    // ------------------------------------------------------------------------
    function tb_event traffic_event();
      if ($urandom % 8 == 0) return empty_event($urandom % 8);
      return tracks_event(
          reset_pool, 1 + $urandom % 8, $urandom % 20, $urandom % 8, $urandom % 2 ? 0 : 10
      );
    endfunction

    // Between openings: a setting written in mid-gap, a register read against the model, a
    // loader beat that run discards, or a usage count read against the model's range
    task between_events(longint next_start);
      int pick = $urandom % 100;
      longint effect;
      if (next_start - env.now < 40) return;
      if (pick < 20) begin
        case ($urandom % 3)
          0: setting_write(REG_MAJORITY, 32'(4 + $urandom % 3), effect);
          1: setting_write(REG_DUP_THRESHOLD, 32'($urandom % 5), effect);
          default: setting_write(REG_CHI2_CUT, 32'(20000 + $urandom % 242144), effect);
        endcase
      end else if (pick < 40) begin
        env.expect_read(REG_MAJORITY, 32'(env.model.regs.majority), "MAJORITY in traffic");
      end else if (pick < 55) begin
        int road = env.random_road();
        env.loader_queue.push_back(pattern_beat(road, 72'($urandom), 1'b1));
      end else if (pick < 65 && next_start - env.now > USAGE_READ_BOUND + 30) begin
        check_usage(loaded_road(), "usage read in traffic");
      end
    endtask

    // Events every 60 to 200 cycles until the reset, which falls in a phase of the event
    // sent first
    task segment(reset_phase_e phase, int cycles);
      longint start = env.now + LEAD_IN;
      longint reset_at;
      int events = 0;
      int offset;
      case (phase)
        PHASE_INPUT: offset = 9 + $urandom % 22;
        PHASE_SCAN: offset = 140 + $urandom % 120;
        PHASE_COMB: offset = 100 + $urandom % 130;
        default: offset = 450 + $urandom % 110;
      endcase
      reset_at = start + offset;
      env.backpressure_percent = $urandom % (READY_LOW_MAX + 1);
      while (start < reset_at - 2 && events < EVENTS_PER_RESET_MAX) begin
        longint next_start = start + GAP_MIN + $urandom % (GAP_MAX - GAP_MIN + 1);
        env.send(traffic_event(), start);
        events++;
        if (start + 20 < reset_at - 4) begin
          env.wait_until(start + 20);
          between_events(next_start < reset_at - 4 ? next_start : reset_at - 4);
        end
        while (env.loader_queue.size() > 0) @(posedge env.vif.clk);
        if (next_start < env.now + 2) next_start = env.now + 2;
        start = next_start;
      end
      phase_hits[phase]++;
      reset_from(reset_at, cycles, $sformatf(
                 "%s, %0d cycles after the segment's first event", phase.name(), offset), 1);

    endtask

    // Twelve resets of one to three cycles, each length in each phase, in random order
    task traffic_resets();
      tb_track tracks[$];
      int roads[$];
      int plan[$];
      int first;
      count_setup(tracks, roads);
      reset_pool = tracks;
      env.timing_checks = 0;
      env.loose_stages = 1;
      for (int k = 0; k < TRAFFIC_RESETS; k++) plan.push_back(k);
      plan.shuffle();
      foreach (plan[k]) begin
        int cycles = 1 + plan[k] % SHORT_RESET_MAX;
        reset_phase_e phase = reset_phase_e'(plan[k] / SHORT_RESET_MAX % PHASES);
        segment(phase, cycles);
        recover(k, k % 3 == 0, k % 2 == 1);
      end

      // A last stream, drained and checked whole
      first = env.model.serial;
      begin
        longint start = env.now + LEAD_IN;
        for (int i = 0; i < 8; i++) begin
          env.send(traffic_event(), start);
          env.wait_until(start + 20);
          start += GAP_MIN + $urandom % (GAP_MAX - GAP_MIN + 1);
        end
      end
      env.drain();
      env.backpressure_percent = 0;
      check_one_trailer_each(first);
      env.check_counters();
      check_all_usage("after the resets in traffic");
      foreach (phase_hits[p]) begin
        reset_phase_e phase = reset_phase_e'(p);
        if (phase_hits[p] == 0) env.fail($sformatf("stimulus: no reset in %s", phase.name()));
      end
      for (int l = 1; l <= SHORT_RESET_MAX; l++) begin
        if (length_hits[l] == 0) env.fail($sformatf("stimulus: no reset of %0d cycles", l));
      end
    endtask

    // A stream at the rated rate, drained, with one trailer per event and the counters checked
    task rated_stream_checked(int events, output int first);
      longint start = env.now + LEAD_IN;
      first = env.model.serial;
      for (int i = 0; i < events; i++) begin
        env.send(traffic_event(), start + i * PERIOD);
        env.wait_until(start + i * PERIOD + 20);
      end
      env.drain();
      check_one_trailer_each(first);
      env.check_counters();
    endtask

    // A dead-layer mask, majority and run written ahead of each reset of one cycle, then one ID
    // on every layer in the first cycle after it, which the rules must refuse with the reset
    // values
    task traffic_header();
      tb_track tracks[$];
      int roads[$];
      int first;
      longint start;
      count_setup(tracks, roads);
      reset_pool = tracks;
      env.timing_checks = 0;
      env.loose_stages = 1;
      for (int k = 0; k < HEADER_RESETS; k++) begin
        logic [LAYERS-1:0] dead = LAYERS'(1 + $urandom % ((1 << LAYERS) - 1));
        longint reset_at;
        int restored;
        env.axil_write(REG_DEAD_LAYERS, 32'(dead));
        env.axil_write(REG_MAJORITY, 32'(4 + $urandom % 2));
        env.set_run(1);
        start = env.now + LEAD_IN;
        reset_at = start + (k % 2 ? 30 + $urandom % 200 : 6 + $urandom % 10);
        env.send(traffic_event(), start);
        reset_from(reset_at, 1, $sformatf(
                   "dead layers 0x%02h, %0d cycles after an opening", dead, reset_at - start));
        restored = loaded_road();
        first_cycle_stimulus(pattern_beat(restored, env.tables.pattern[restored][71:0], 1'b1),
                             empty_event(0), 1);
        env.wait_inputs();
        repeat (8) @(posedge env.vif.clk);
        check_refused_headers($sformatf("reset %0d", k));
        env.check_counters();
        restore_loaded();
        env.set_run(1);
        env.send(traffic_event(), env.now + LEAD_IN);
        env.drain();
      end

      // A last stream with the reset values
      rated_stream_checked(4, first);
    endtask

    // ------------------------------------------------------------------------
    // POWER-UP
    // ------------------------------------------------------------------------
    // A reset of one edge from the initial state with one ID on every layer in the first cycle
    // after it, refused because the run bit is clear
    task power_header();
      int first_road;
      next_id = 16'($urandom);
      first_road = env.random_road();
      env.road_taken[first_road] = 1;
      power_up(1, 0, pattern_beat(first_road, 72'($urandom), 1'b1), empty_event(0), 1);
      env.wait_inputs();
      repeat (8) @(posedge env.vif.clk);
      check_refused_headers("power-up");
      env.check_counters();
      readback_check(TARGET_PATTERN, first_road);
    endtask

    // A reset of one or two edges from the initial state, the first cycle after it, then maps,
    // constants and patterns, and a stream with loader beats during run and a second load
    task power_stream(int cycles);
      logic [127:0] beats[$];
      tb_track tracks[$];
      int roads[$];
      int more_roads[$];
      int first_road;
      int hot_per_layer = 2;
      longint start;
      next_id = 16'($urandom);
      first_road = env.random_road();
      env.road_taken[first_road] = 1;
      power_up(cycles, 0, pattern_beat(first_road, 72'($urandom), 1'b1), empty_event(0));
      env.wait_inputs();
      repeat (4) @(posedge env.vif.clk);
      env.geometry.build(16);
      env.geometry.map_beats(beats);
      env.hot_beats(beats, hot_per_layer);
      env.constant_beats(beats, 0);
      env.load(beats);
      random_tracks(env.banks > 2 ? 60 : 80, tracks);
      env.load_patterns(tracks, roads, 15);
      load_wildcards();
      reset_pool = tracks;
      random_settings();
      env.set_run(1);

      start = env.now + LEAD_IN;
      for (int i = 0; i < POWER_EVENTS; i++) begin
        env.send(traffic_event(), start + i * PERIOD);
        env.wait_until(start + i * PERIOD + 20);
        between_events(start + (i + 1) * PERIOD);
        while (env.loader_queue.size() > 0) @(posedge env.vif.clk);

        // Stop, load more patterns, and run again
        if (i == POWER_EVENTS / 2) begin
          env.drain();
          env.set_run(0);
          env.load_patterns(tracks, more_roads, 30);
          env.set_run(1);
          start = env.now + LEAD_IN - (i + 1) * PERIOD;
        end
      end
      env.drain();
      check_one_trailer_each(0);
      env.check_counters();
      foreach (wildcards[b]) begin
        expect_usage(wildcards[b], wildcard_expected(b, 0), $sformatf(
                     "wildcard of bank %0d after power-up", b));
      end
      check_all_usage("after the power-up stream");
      readback_check(TARGET_PATTERN, first_road);
    endtask

    // ------------------------------------------------------------------------
    // RESETS AT BANK CYCLES
    // ------------------------------------------------------------------------
    // Exactly TRIAL_STUBS stubs on every layer and every header at the start, so the input
    // closes at start + TRIAL_STUBS + 2
    function tb_event timed_event();
      tb_event ev = tracks_event(reset_pool, 3, 0, 0);
      for (int layer = 0; layer < LAYERS; layer++) begin
        while (ev.layer[layer].stubs.size() < TRIAL_STUBS) begin
          int ss;
          ev.layer[layer].stubs.push_back(env.geometry.random_stub(layer, ss));
        end
        while (ev.layer[layer].stubs.size() > TRIAL_STUBS) void'(ev.layer[layer].stubs.pop_back());
        ev.layer[layer].stubs.shuffle();
        ev.skew[layer] = 0;
      end
      return ev;
    endfunction

    function int gate_index(gate_kind_e kind);
      foreach (gate_log::path[i]) begin
        if (gate_log::kind[i] == kind && gate_log::bank[i] == 0 && gate_log::group[i] == 0)
          return i;
      end
      env.fail({"no gate ", gate_name(kind), " in bank 0"});
      return -1;
    endfunction

    // Cycles at which bank 0's copy gate, flag gate and scan gate open, from the gate monitor,
    // for one timed event or two TAKE_APART cycles apart
    task calibrate(bit pair, output longint start, output longint beat, output longint copy,
                   output longint take);
      int copy_gate = gate_index(GATE_COPY);
      int flag_gate = gate_index(GATE_FLAG);
      int scan_gate = gate_index(GATE_SCAN);
      int flags_seen = 0;
      int takes_seen = 0;
      start = env.now + LEAD_IN;
      beat  = -1;
      copy  = -1;
      take  = -1;
      env.send(timed_event(), start);
      if (pair) env.send(timed_event(), start + TAKE_APART);
      while (env.now < start + CALIBRATE_LIMIT) begin
        longint edge_time;
        @(negedge env.vif.clk);
        edge_time = $time - 1;
        if (copy_gate < 0 || flag_gate < 0 || scan_gate < 0) break;
        if (beat < 0 && gate_log::last_open[copy_gate] == edge_time) beat = env.now;
        if (gate_log::last_open[flag_gate] == edge_time && ++flags_seen == (pair ? 2 : 1))
          copy = env.now;
        if (gate_log::last_open[scan_gate] == edge_time && ++takes_seen == (pair ? 2 : 1))
          take = env.now;
      end
      env.drain();
      $display("%0d: %s: first copy beat at %0d, copy at %0d, take at %0d after the start",
               env.now, pair ? "pair" : "single", beat - start, copy - start, take - start);
      if (beat < 0 || copy < 0 || take < 0) env.fail("stimulus: a bank cycle was not seen");
    endtask

    task trial(reset_target_e target, int cycles, longint lead, int index);
      longint start = env.now + LEAD_IN;
      longint ended;
      env.send(timed_event(), start);
      if (target == AT_TAKE) env.send(timed_event(), start + TAKE_APART);
      reset_from(start + lead, cycles, $sformatf(
                 "%s trial, %0d after the start", target.name(), lead));
      ended = env.now;
      recover(index, index % 8 == 0, index % 16 == 1);
      env.wait_until(ended + RESET_SWEEP_WAIT);
    endtask

    // For each target and length the first reset edge runs from MARGIN edges before the
    // earliest cycle at which the reset holds the target to MARGIN edges after it. The first
    // beat runs from its cycle at the link to its cycle at the bank's bus copy.
    task phase_sweep();
      tb_track tracks[$];
      int roads[$];
      longint start;
      longint beat;
      longint copy;
      longint take;
      longint single_copy;
      longint pair_take;
      longint beat_lead;
      int index = 0;
      int first;
      count_setup(tracks, roads);
      reset_pool = tracks;
      env.axil_write(REG_MAJORITY, 32'd4);

      calibrate(0, start, beat, copy, take);
      beat_lead   = beat - start;
      single_copy = copy - start;
      calibrate(1, start, beat, copy, take);
      pair_take = take - start - TAKE_APART;
      if (take - copy <= MARGIN) begin
        env.fail($sformatf(
                 "stimulus: the second event's take at %0d is not apart from its copy", take - start
                 ));
      end
      check_value("close of a timed event",
                  env.model.all_events[$].t_close - env.model.all_events[$].t_open,
                  TRIAL_STUBS + 2);

      for (int cycles = 1; cycles <= SHORT_RESET_MAX; cycles++) begin
        for (longint lead = 1 - cycles - MARGIN; lead <= beat_lead + MARGIN; lead++) begin
          trial(AT_FIRST_BEAT, cycles, 1 + lead, index);
          index++;
        end
        for (
            longint lead = single_copy + 1 - cycles - MARGIN; lead <= single_copy + MARGIN; lead++
        ) begin
          trial(AT_COPY, cycles, lead, index);
          index++;
        end
        for (
            longint lead = pair_take + 1 - cycles - MARGIN; lead <= pair_take + MARGIN; lead++
        ) begin
          trial(AT_TAKE, cycles, TAKE_APART + lead, index);
          index++;
        end
      end

      // A stream at the rated rate after the last reset
      rated_stream_checked(6, first);
      foreach (wildcards[b]) begin
        expect_usage(wildcards[b], wildcard_expected(b, first), $sformatf(
                     "wildcard of bank %0d after the sweep of resets", b));
      end
      check_all_usage("after the sweep of resets");
    endtask

    // ------------------------------------------------------------------------
    // LOADER BEATS AHEAD OF A RESET
    // ------------------------------------------------------------------------
    // Takes the beat lead cycles before the first reset edge. It is queued at the rising edge
    // two cycles ahead of its take, so the loader presents it at the next falling edge.
    task beat_before_reset(logic [127:0] beat, int lead, int cycles, string what);
      longint first_edge;
      longint taken = -1;
      @(negedge env.vif.clk);
      if (env.loader_queue.size() > 0 || env.vif.ld_tvalid === 1'b1) begin
        env.fail({"stimulus: ", what, ": the loader is busy ahead of the beat"});
      end
      first_edge = env.now + 4 + lead;
      while (env.now < first_edge - lead - 2) @(negedge env.vif.clk);
      @(posedge env.vif.clk);
      env.loader_queue.push_back(beat);
      fork
        reset_from(first_edge, cycles, what);
        repeat (2) begin
          @(negedge env.vif.clk);
          if (env.loader_moved && taken < 0) taken = env.now;
        end
      join
      if (taken != first_edge - lead) begin
        env.fail($sformatf(
                 "stimulus: %s: beat taken at %0d, due at %0d", what, taken, first_edge - lead));
      end
    endtask

    function tb_event track_event(tb_track track);
      tb_event ev = new(next_id++);
      for (int layer = 0; layer < LAYERS; layer++) begin
        ev.layer[layer].stubs.push_back(track.stub(layer));
      end
      return ev;
    endfunction

    // One beat to the entry, taken lead cycles before a reset, then the entry read back. A map
    // beat flips the sector bit of the track's module and a hot-mask beat the bit of the track's
    // superstrip, and an event of the track after the reset must see the new entry.
    task loader_beat_trial(int target, int address, int lead, int cycles, tb_track track);
      int layer = (address >> 12) & 7;
      string what = $sformatf("target %0d beat %0d cycles ahead", target, lead);
      logic [95:0] old_image;
      logic [95:0] new_image;
      logic [127:0] beat;
      longint ended;
      case (target)
        TARGET_MAP: begin
          old_image = env.tables.image(target, address);
          old_image[MAP_IN_SECTOR] = !old_image[MAP_IN_SECTOR];
          beat = loader_beat(target, address, old_image);
        end
        TARGET_HOT: begin
          old_image = env.tables.image(target, address);
          old_image[track.ss[layer]%HOT_WORD_W] = !old_image[track.ss[layer]%HOT_WORD_W];
          beat = loader_beat(target, address, old_image);
        end
        default: begin
          logic [127:0] first_beat[$];
          first_beat.push_back(loader_beat(target, address, {$urandom, $urandom, $urandom}));
          env.load(first_beat);
          beat = loader_beat(target, address, {$urandom, $urandom, $urandom});
        end
      endcase
      old_image = env.tables.image(target, address);

      beat_before_reset(beat, lead, cycles, what);
      ended = env.now;
      new_image = env.tables.image(target, address);
      if (new_image === old_image) env.fail({"stimulus: ", what, ": the entry is unchanged"});
      repeat (4) @(posedge env.vif.clk);
      readback_check(target, address);
      if (target != TARGET_MAP && target != TARGET_HOT) return;

      env.wait_until(ended + RESET_SWEEP_WAIT);
      restore_loaded();
      env.set_run(1);
      env.send(track_event(track), env.now + LEAD_IN);
      env.drain();
      check_value({what, ": events accepted"}, env.model.event_counter[EC_ACCEPTED], 1);
      if (target == TARGET_MAP) begin
        check_value({what, ": model's sector drops"}, env.model.layer_counter[layer][LC_SECTOR],
                    !new_image[MAP_IN_SECTOR]);
      end else begin
        check_value({what, ": model's hot drops"}, env.model.layer_counter[layer][LC_HOT],
                    new_image[track.ss[layer]%HOT_WORD_W]);
      end
      env.check_counters();
      env.set_run(0);
    endtask

    // Every target, with the beat in the last cycle before resets of one to three cycles and
    // in the cycle before that
    task loader_beat_resets();
      tb_track tracks[$];
      int roads[$];
      int address[TARGETS];
      int map_layer = $urandom % LAYERS;
      int hot_layer = (map_layer + 1 + $urandom % (LAYERS - 1)) % LAYERS;
      int road;
      start(8, 0, 0);
      random_tracks(4, tracks);
      env.load_patterns(tracks, roads, 0);
      do road = env.random_road(); while (env.road_taken.exists(road));
      env.road_taken[road] = 1;
      address[TARGET_PATTERN] = road;
      address[TARGET_MAP] = (map_layer << 12) | tracks[0].module_id[map_layer];
      address[TARGET_HOT] = (hot_layer << 12) | (tracks[0].ss[hot_layer] / HOT_WORD_W);
      address[TARGET_CONST] = (($urandom % FIT_SETS) << 6) | ((1 + $urandom % (FIT_ROWS - 1)) << 2)
          | ($urandom % FIT_GROUPS);
      address[TARGET_FILTER] = (($urandom % FIT_SETS) << 4) | ($urandom % FILTER_ENTRIES);
      for (int lead = 1; lead <= BEAT_LEAD_MAX; lead++) begin
        for (int cycles = 1; cycles <= SHORT_RESET_MAX; cycles++) begin
          for (int target = 0; target < TARGETS; target++) begin
            loader_beat_trial(target, address[target], lead, cycles, tracks[0]);
          end
        end
      end
    endtask
  endclass

endpackage
