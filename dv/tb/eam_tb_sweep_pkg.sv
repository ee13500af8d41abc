// Top-level tests of the usage sweep and of the events that follow a late-closed one.
package eam_tb_sweep_pkg;
  import eam_tb_pkg::*;
  import eam_tb_model_pkg::*;
  import eam_tb_env_pkg::*;
  import eam_tb_probe_pkg::*;
  import eam_tb_tests_pkg::*;

  localparam int STATUS_RUN = 4;
  localparam int STATUS_LOADER = 5;

  class tb_sweep_tests extends tb_deadline_tests;
    localparam int SWEEP_POLL_LIMIT = 2000;  // cycles of STATUS polls after a clear
    localparam int HEADER_STOPPED = 24;  // headers after the clear, with the run bit clear
    localparam int RUN_AT = 36;  // run bit written during the sweep
    localparam int HEADER_HELD = 72;  // headers after the run bit, bit 6 still set

    longint sweep_polls;
    longint set_seen;
    longint clear_seen;

    function new(tb_env env);
      super.new(env);
      sweep_polls = 0;
    endfunction

    task run(string name);
      case (name)
        "top_sweep_headers": sweep_headers();
        "top_sweep_busy": sweep_busy();
        "top_sweep_clear_twice": clear_twice();
        "top_sweep_loader": sweep_loader();
        "top_sweep_reset": sweep_reset();
        default: begin
          super.run(name);
          return;
        end
      endcase
      foreach (env.model.scanned[i])
        env.coverage.sample_usage_scan(env.model.scanned[i], env.banks);
      $display("%0d usage reads, the longest done at most %0d cycles after its address write",
               reads, read_cycles_max);
      $display("%0d STATUS polls", sweep_polls);
      env.finish();
    endtask

    // ------------------------------------------------------------------------
    // STATUS
    // ------------------------------------------------------------------------
    // A STATUS read shows the register in some cycle from its address to its data. Bit 6 read
    // clear while the model has it set through the data cycle fails, as does bit 6 read set
    // while the model has it clear from the address cycle on.
    task status_check(string what, output logic [31:0] status);
      longint first;
      longint last;
      bit idle = env.model.busy.size() == 0 && env.inputs_idle();
      poll_read(REG_STATUS, status, first);
      last = env.now;
      sweep_polls++;
      env.compared++;
      if (status[STATUS_SWEEP]) set_seen = last;
      else if (clear_seen < 0) clear_seen = first;
      if (!status[STATUS_SWEEP] && env.model.sweep_state(last) == SWEEP_SET) begin
        env.fail($sformatf(
                 "%s: STATUS bit 6 read clear in cycles %0d to %0d, the sweep of the clear at %0d runs through %0d at least",
                 what,
                 first,
                 last,
                 env.model.sweep_effect,
                 env.model.sweep_set_through
                 ));
      end
      if (status[STATUS_SWEEP] && env.model.sweep_state(first) == SWEEP_CLEAR) begin
        env.fail($sformatf(
                 "%s: STATUS bit 6 read set in cycles %0d to %0d, expected clear from %0d",
                 what,
                 first,
                 last,
                 env.model.sweep_window ? env.model.sweep_clear_from : 0
                 ));
      end
      check_value({what, ": STATUS run bit"}, status[STATUS_RUN], env.model.regs.run);
      if (idle && env.model.busy.size() == 0 && env.inputs_idle()) begin
        check_value({what, ": STATUS loader bit"}, status[STATUS_LOADER], !env.model.regs.run);
        check_value({what, ": STATUS busy slots"}, status[3:0], 0);
      end
    endtask

    // Polls STATUS back to back until bit 6 reads clear, or up to a cycle
    task poll_sweep(string what, longint stop_at = -1);
      logic [31:0] status;
      longint limit = env.now + SWEEP_POLL_LIMIT;
      set_seen   = -1;
      clear_seen = -1;
      do begin
        status_check(what, status);
      end while (status[STATUS_SWEEP] && env.now < limit && (stop_at < 0 || env.now < stop_at));
      if (stop_at >= 0) return;
      if (status[STATUS_SWEEP]) begin
        env.fail($sformatf(
                 "%s: STATUS bit 6 still set %0d cycles after the clear at %0d",
                 what,
                 env.now - env.model.sweep_effect,
                 env.model.sweep_effect
                 ));
      end
      $display(
          "%0d: %s: bit 6 last read set at %0d and first read clear at %0d, clear %0d, model set through %0d and clear from %0d",
          env.now, what, set_seen, clear_seen, env.model.sweep_effect, env.model.sweep_set_through,
          env.model.sweep_clear_from);
    endtask

    // ------------------------------------------------------------------------
    // HELPERS
    // ------------------------------------------------------------------------
    task clear_stopped(output longint effect);
      setting_write(REG_USAGE_CTRL, 32'd1 << USAGE_CLEAR, effect);
      $display("%0d: clear written with the run bit clear", effect);
      if (env.model.sweep_effect != effect) env.fail("stimulus: the clear started no sweep");
      setting_write(REG_USAGE_CTRL, 32'd0, effect);
      effect = env.model.sweep_effect;
    endtask

    task run_write(bit run, output longint effect);
      setting_write(REG_CTRL, 32'(run) << CTRL_RUN, effect);
      $display("%0d: run bit %0d", effect, run);
    endtask

    // Stopped, with no slot busy for the bound, so that the sweep's bound applies
    task stop_idle();
      longint effect;
      env.drain();
      run_write(0, effect);
      env.wait_until(env.model.last_release + SWEEP_BOUND + 2);
    endtask

    // A read written while bit 6 is set returns zero within the read bound
    task sweep_read(int road, string what);
      longint effect;
      int value;
      int cycles;
      setting_write(REG_USAGE_ADDR, 32'(road), effect);
      if (env.model.sweep_state(effect) != SWEEP_SET) begin
        env.fail($sformatf("stimulus: %s: read written at %0d, not while bit 6 is set", what, effect
                 ));
      end
      wait_usage(road, effect, value, cycles);
      env.coverage.sample_usage_read(USAGE_READ_SWEEP, value, cycles);
      $display("%0d: %s: pattern %0d read %0d, done at most %0d cycles after its write", env.now,
               what, road, value, cycles);
      check_value($sformatf("%s: usage count of pattern %0d", what, road), value, 0);
    endtask

    // An event whose six headers move in its start cycle
    function tb_event level_event(tb_track tracks[$]);
      return tracks_event(tracks, 4, 8, 0);
    endfunction

    function void send_at(tb_event ev, longint start);
      if (!env.inputs_idle()) env.fail("stimulus: link beats still queued before a timed header");
      env.send(ev, start);
    endfunction

    task expect_refused(longint refused_before, int events, string what);
      check_value({what, ": events refused by the model"},
                  env.model.event_counter[EC_REFUSED] - refused_before, events);
    endtask

    task expect_wildcards(int expected, string what);
      foreach (wildcards[b]) expect_usage(wildcards[b], expected, what);
    endtask

    task send_events(tb_track tracks[$], int events);
      longint open;
      longint effect;
      if (!env.model.regs.run) run_write(1, effect);
      open = env.now + LEAD_IN;
      if (env.model.sweep_state(open) != SWEEP_CLEAR) begin
        env.fail(
            $sformatf(
            "stimulus: events from %0d, bit 6 clear only from %0d", open, env.model.sweep_clear_from
            ));
      end
      for (int i = 0; i < events; i++) env.send(tracks_event(tracks, 4, 8, 4), open + i * PERIOD);
      env.drain();
    endtask

    // ------------------------------------------------------------------------
    // HEADERS DURING A SWEEP
    // ------------------------------------------------------------------------
    // Headers while bit 6 is set are refused, with the run bit clear and with it written during
    // the sweep. The bit stays set for the sweep's length and clears within its bound, a read
    // meanwhile returns zero, and the first event after the sweep counts from zero.
    task sweep_headers();
      localparam int BEFORE = 3;
      localparam int AFTER = 2;
      tb_track tracks[$];
      int roads[$];
      logic [31:0] status;
      longint effect;
      longint run_effect;
      longint refused;
      int first;
      count_setup(tracks, roads);
      send_events(tracks, BEFORE);
      expect_wildcards(BEFORE, "before the sweep");
      stop_idle();
      first   = env.model.serial;
      refused = env.model.event_counter[EC_REFUSED];

      clear_stopped(effect);
      send_at(level_event(tracks), effect + HEADER_STOPPED);
      env.wait_until(effect + RUN_AT);
      run_write(1, run_effect);
      send_at(level_event(tracks), effect + HEADER_HELD);
      if (run_effect + 2 > effect + HEADER_HELD) begin
        env.fail($sformatf("stimulus: run bit at %0d, after the held headers", run_effect));
      end
      status_check("run bit written during the sweep", status);
      check_value("STATUS bit 6 after the run bit", status[STATUS_SWEEP], 1);
      poll_sweep("before the held headers", effect + HEADER_HELD + 2);
      sweep_read(wildcards[0], "read during the sweep");
      poll_sweep("clear with the run bit clear");
      expect_refused(refused, 2, "headers during the sweep");
      check_value("events opened during the sweep", env.model.serial - first, 0);

      env.wait_until(env.model.sweep_clear_from);
      expect_wildcards(0, "after the sweep");
      send_events(tracks, AFTER);
      check_one_trailer_each(first);
      expect_wildcards(AFTER, "after the sweep and events");
      check_all_usage("after the sweep and events");
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // SWEEP WAITING FOR BUSY SLOTS
    // ------------------------------------------------------------------------
    // The run bit is cleared and the clear written while events are in the block, right after
    // a read that the banks' scan may hold. The read returns a count from before the sweep. Bit
    // 6 is set at once and the sweep waits for the trailers. Reads meanwhile return zero, the
    // run bit written again opens nothing before the sweep ends, and the events' counts are
    // swept.
    task sweep_busy();
      localparam int BEFORE = 2;
      localparam int EVENTS = 4;
      localparam int AFTER = 3;
      tb_track tracks[$];
      int roads[$];
      logic [31:0] status;
      logic [31:0] data;
      longint open;
      longint effect;
      longint run_effect;
      longint read_effect;
      longint taken;
      longint refused;
      int first;
      int road;
      int low;
      int high;
      int value;
      int cycles;
      count_setup(tracks, roads);
      send_events(tracks, BEFORE);
      first = env.model.serial;
      open  = env.now + LEAD_IN;
      for (int i = 0; i < EVENTS; i++) env.send(tracks_event(tracks, 5, 8, 4), open + i * PERIOD);
      env.wait_until(open + (EVENTS - 1) * PERIOD + MIDWAY);
      run_write(0, effect);
      road = wildcards[$urandom%wildcards.size()];
      env.model.usage_busy_range(road, low, high);
      setting_write(REG_USAGE_ADDR, 32'(road), read_effect);
      env.model.usage_read_until = read_effect + USAGE_READ_BOUND;
      setting_write(REG_USAGE_CTRL, 32'd1 << USAGE_CLEAR, effect);
      $display("%0d: clear written with the run bit clear and %0d events busy", effect,
               env.model.busy.size());
      if (env.model.busy.size() < 2) env.fail("stimulus: fewer than two events busy at the clear");
      poll_read(REG_USAGE_DATA, data, taken);
      $display("%0d: read written %0d cycles before the clear %s at %0d", env.now,
               effect - read_effect, data[USAGE_DONE] ? "done" : "still in flight", taken);
      wait_usage(road, read_effect, value, cycles);
      if (value < low || value > high) begin
        env.fail($sformatf(
                 "read written before the clear: pattern %0d is %0d, expected %0d to %0d",
                 road,
                 value,
                 low,
                 high
                 ));
      end
      env.compared++;
      env.coverage.sample_usage_read(USAGE_READ_BUSY, value, cycles);
      setting_write(REG_USAGE_CTRL, 32'd0, run_effect);
      status_check("clear with events busy", status);
      check_value("STATUS bit 6 with events busy", status[STATUS_SWEEP], 1);
      sweep_read(wildcards[0], "read while the sweep waits");
      sweep_read(roads[$urandom%roads.size()], "read while the sweep waits");

      refused = env.model.event_counter[EC_REFUSED];
      run_write(1, run_effect);
      send_at(level_event(tracks), env.now + 6);
      env.wait_until(env.now + 30);
      if (env.model.busy.size() == 0) env.fail("stimulus: no event busy at the held headers");
      sweep_read(wildcards[env.banks-1], "read while the sweep waits");
      poll_sweep("clear with events busy");
      env.model.usage_read_until = -1;
      expect_refused(refused, 1, "headers while the sweep waits");
      check_value("events opened during the sweep", env.model.serial - first, EVENTS);
      check_one_trailer_each(first);

      env.wait_until(env.model.sweep_clear_from);
      expect_wildcards(0, "after the sweep");
      check_usage_list(roads, "after the sweep");
      send_events(tracks, AFTER);
      expect_wildcards(AFTER, "after the sweep and events");
      check_all_usage("after the sweep and events");
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // A READ IN FLIGHT AND A SECOND CLEAR
    // ------------------------------------------------------------------------
    // A read written just before the clear returns the count before the sweep. A clear
    // written during a sweep starts no second one, so bit 6 still clears within the bound of
    // the first.
    task clear_twice();
      localparam int BEFORE = 3;
      localparam int ROUNDS = 3;
      tb_track tracks[$];
      int roads[$];
      longint effect;
      longint read_effect;
      longint second;
      int value;
      int cycles;
      int road;
      int low;
      int high;
      count_setup(tracks, roads);
      send_events(tracks, BEFORE);
      stop_idle();

      // Read in flight at the clear
      road = wildcards[$urandom%wildcards.size()];
      env.model.usage_range(road, low, high);
      if (env.model.usage_inexact == 0) check_value("model count before the sweep", low, BEFORE);
      else if (BEFORE < low || BEFORE > high) env.fail("model range before the sweep misses the count");
      setting_write(REG_USAGE_ADDR, 32'(road), read_effect);
      env.model.usage_read_until = read_effect + USAGE_READ_BOUND;
      clear_stopped(effect);
      wait_usage(road, read_effect, value, cycles);
      $display(
          "%0d: read written %0d cycles before the clear, done at most %0d cycles after its write",
          env.now, effect - read_effect, cycles);
      check_value("read written before the clear", value, BEFORE);
      sweep_read(road, "read after the read in flight");
      poll_sweep("clear with a read in flight");
      env.model.usage_read_until = -1;
      env.wait_until(env.model.sweep_clear_from);
      expect_wildcards(0, "after the sweep with a read in flight");

      // A second clear at a random point of the sweep, late enough that a second sweep would
      // hold bit 6 past the bound of the first
      for (int round = 0; round < ROUNDS; round++) begin
        int offset = SWEEP_BOUND - SWEEP_LENGTH + 8 + $urandom % 80;
        send_events(tracks, 1);
        stop_idle();
        clear_stopped(effect);
        env.wait_until(effect + offset - 3);
        setting_write(REG_USAGE_CTRL, 32'd1 << USAGE_CLEAR, second);
        $display("%0d: second clear %0d cycles after the first", second, second - effect);
        if (env.model.sweep_effect != effect)
          env.fail("stimulus: the second clear moved the sweep");
        setting_write(REG_USAGE_CTRL, 32'd0, second);
        if (round == 0) sweep_read(road, "read after the second clear");
        poll_sweep($sformatf("second clear, round %0d", round));
        env.wait_until(env.model.sweep_clear_from);
      end
      expect_wildcards(0, "after the second clears");
      send_events(tracks, 2);
      expect_wildcards(2, "after the second clears and events");
      check_all_usage("after the second clears and events");
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // LOADER DURING A SWEEP
    // ------------------------------------------------------------------------
    // The loader follows the run bit alone. Beats during a sweep with the run bit clear are
    // written, and read back right during it, and those after the run bit is written are
    // discarded. Every count is zero after the sweep, also of the patterns just loaded.
    task sweep_loader();
      localparam int BEFORE = 3;
      localparam int NEW_PATTERNS = 6;
      localparam int AFTER = 4;
      tb_track tracks[$];
      tb_track more[$];
      int roads[$];
      int loaded[$];
      logic [127:0] beats[$];
      logic [127:0] discarded[$];
      logic [31:0] value;
      longint effect;
      longint run_effect;
      longint done;
      longint discards;
      count_setup(tracks, roads);
      send_events(tracks, BEFORE);
      stop_idle();

      // New patterns, and a loaded one written again with another track's words
      random_tracks(NEW_PATTERNS, more);
      foreach (more[i]) begin
        int road;
        do road = env.random_road(); while (env.road_taken.exists(road));
        env.road_taken[road] = 1;
        loaded.push_back(road);
        beats.push_back(pattern_beat(road, more[i].exact_words(), 1'b1));
        tracks.push_back(more[i]);
      end
      loaded.push_back(roads[0]);
      beats.push_back(pattern_beat(roads[0], more[0].exact_words(), 1'b1));
      discarded.push_back(pattern_beat(roads[1], more[1].exact_words(), 1'b1));
      discarded.push_back(pattern_beat(wildcards[0], more[2].exact_words(), 1'b1));

      clear_stopped(effect);
      foreach (beats[i]) env.loader_queue.push_back(beats[i]);
      while (env.loader_queue.size() > 0) @(posedge env.vif.clk);
      done = env.now;
      $display("%0d: %0d loader beats written during the sweep", done, beats.size());
      if (env.model.sweep_state(done) != SWEEP_SET)
        env.fail("stimulus: loader beats after the sweep");
      readback_check(0, loaded[0]);
      readback_check(0, roads[0]);
      if (env.model.sweep_state(env.now) != SWEEP_SET)
        env.fail("stimulus: readback after the sweep");

      discards = env.model.event_counter[EC_LOADER_DISCARD];
      run_write(1, run_effect);
      env.load(discarded);
      check_value("loader beats discarded during the sweep",
                  env.model.event_counter[EC_LOADER_DISCARD] - discards, discarded.size());
      if (env.model.sweep_state(env.now) != SWEEP_SET) begin
        env.fail("stimulus: discarded beats after the sweep");
      end
      poll_sweep("clear with loader beats");
      env.axil_read(REG_LOADER_STATUS, value);
      check_value("LOADER_STATUS discard flag", value[0], 1);
      readback_check(0, roads[1]);
      readback_check(0, wildcards[0]);

      env.wait_until(env.model.sweep_clear_from);
      foreach (loaded[i]) expect_usage(loaded[i], 0, "pattern loaded during the sweep");
      expect_wildcards(0, "after the sweep");
      check_all_usage("after the sweep with loader beats");
      send_events(tracks, AFTER);
      expect_wildcards(AFTER, "after the sweep and events");
      check_all_usage("after the sweep and events");
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // RESET AROUND SWEEPS
    // ------------------------------------------------------------------------
    // Reset, then a read and a loader beat that restores a wildcard in its first cycle, and
    // STATUS right after. Returns the last cycle of reset and the cycle of the read's write.
    task reset_and_read(int cycles, int road, string what, output longint ended,
                        output longint effect);
      logic [31:0] status;
      $display("%0d: reset for %0d cycles, %s", env.now, cycles, what);
      env.reset_in_traffic(cycles);
      ended = env.now;
      env.loader_queue.push_back(pattern_beat(road, env.tables.pattern[road][71:0], 1'b1));
      first_cycle_read(road, effect);
      status_check({what, ": right after reset"}, status);
      check_value({what, ": STATUS bit 6 right after reset"}, status[STATUS_SWEEP], 0);
    endtask

    task read_after_reset(int road, longint effect, string what);
      int value;
      int cycles;
      wait_usage(road, effect, value, cycles);
      env.coverage.sample_usage_read(USAGE_READ_RESET, value, cycles);
      $display("%0d: %s: read after reset done at most %0d cycles after its write", env.now, what,
               cycles);
      check_value({what, ": count read in the first cycle after reset"}, value, 0);
    endtask

    task restore_loaded();
      logic [127:0] beats[$];
      foreach (env.tables.pattern[road]) begin
        if (!env.tables.pattern[road][72])
          beats.push_back(pattern_beat(road, env.tables.pattern[road][71:0], 1'b1));
      end
      env.load(beats);
    endtask

    // Reset in the reset sweep, in the sweep of a clear and in a scan with events in flight.
    // Counts read zero after each, bit 6 is clear after reset, and the run bit written right
    // after reset opens events that count normally.
    task sweep_reset();
      localparam int BEFORE = 3;
      localparam int IN_SWEEP = 2;
      tb_track tracks[$];
      int roads[$];
      longint ended;
      longint effect;
      longint read_effect;
      longint open;
      int restored;
      int second;
      count_setup(tracks, roads);
      send_events(tracks, BEFORE);
      restored = wildcards[0];

      // Reset in the reset sweep, then events while the second reset sweep may run
      reset_and_read(1 + $urandom % COUNT_RESET_LENGTH, restored, "after counted events", ended,
                     read_effect);
      second = 6 + $urandom % 100;
      env.wait_until(ended + second);
      reset_and_read(1 + $urandom % 4, restored, $sformatf(
                     "%0d cycles into the reset sweep", env.now - ended), ended, read_effect);
      run_write(1, effect);
      open = env.now + 2;
      for (int i = 0; i < IN_SWEEP; i++) env.send(tracks_event(tracks, 5, 8, 0), open + i * PERIOD);
      read_after_reset(restored, read_effect, "reset in the reset sweep");
      env.drain();
      expect_usage(restored, IN_SWEEP, "wildcard after events opened in the reset sweep");
      check_all_usage("after reset in the reset sweep");

      // Reset during the sweep of a clear. No sweep survives it, and the run bit written
      // right after opens events.
      stop_idle();
      restore_loaded();
      env.wait_until(env.model.last_release + SWEEP_BOUND + 2);
      clear_stopped(effect);
      env.wait_until(effect + 20 + $urandom % 90);
      reset_and_read(1 + $urandom % COUNT_RESET_LENGTH, restored, $sformatf(
                     "%0d cycles into the sweep of a clear", env.now - effect), ended, read_effect);
      run_write(1, effect);
      open = env.now + 2;
      for (int i = 0; i < IN_SWEEP; i++) env.send(tracks_event(tracks, 5, 8, 0), open + i * PERIOD);
      read_after_reset(restored, read_effect, "reset in the sweep of a clear");
      env.drain();
      expect_usage(restored, IN_SWEEP, "wildcard after reset in the sweep of a clear");
      check_all_usage("after reset in the sweep of a clear");

      // Short reset while the banks scan the last of three events
      run_write(0, effect);
      restore_loaded();
      run_write(1, effect);
      open = env.now + LEAD_IN;
      for (int i = 0; i < 3; i++) env.send(tracks_event(tracks, 5, 8, 4), open + i * PERIOD);
      env.wait_until(open + 2 * PERIOD + SCAN_FIRST + $urandom % (SCAN_LAST - SCAN_FIRST - 20));
      if (env.model.busy.size() < 2) begin
        env.fail($sformatf("stimulus: %0d events busy as reset starts", env.model.busy.size()));
      end
      reset_and_read(1 + $urandom % 2, restored, "in a scan", ended, read_effect);
      read_after_reset(restored, read_effect, "reset in a scan");
      check_all_usage("after reset in a scan");
      restore_loaded();
      send_events(tracks, BEFORE);
      expect_wildcards(BEFORE, "after reset in a scan and events");
      check_all_usage("after reset in a scan and events");
      env.check_counters();
    endtask
  endclass

  // ==========================================================================
  // EVENTS AFTER A LATE-CLOSED EVENT
  // ==========================================================================
  class tb_late_gap_tests extends tb_sweep_tests;
    // Reserves of the encoder and comb for the event after a late-closed one. When the next
    // event opens fewer cycles than a reserve after a late-closed event, that stage's deadline
    // of the late event moves earlier by the difference.
    localparam int ENC_RESERVE = 240;
    localparam int COMB_RESERVE = 212;
    localparam int FIRST_RECORD_LATEST = 448;  // 64 records before the trailer at 576
    localparam int GAPS = 5;
    localparam int DRAIN_GAP = 720;  // from a whole event to the next late one, the block empty
    localparam int STREAM_ROUNDS = 12;  // late-closed and whole pairs of the count stream
    localparam int FULL_READ_PATTERNS = 2048;  // every count read back up to this build size
    // Reads during the stream start in this window after the schedule's settings writes, so
    // that a read held by a scan for its whole bound ends before the next event's opening
    localparam int READ_AFTER_WRITES = 30;
    localparam int READ_WINDOW = 16;

    int gap_case[GAPS] = '{144, 152, 168, 184, 216};
    int stream_read_count;

    function new(tb_env env);
      super.new(env);
      stream_read_count = 0;
    endfunction

    task run(string name);
      case (name)
        "top_late_close_gaps": late_gaps();
        "top_late_close_counts": late_counts();
        "top_late_close_heavy_next": late_heavy_next();
        default: begin
          super.run(name);
          return;
        end
      endcase
      env.finish();
    endtask

    // ------------------------------------------------------------------------
    // CHECKS
    // ------------------------------------------------------------------------
    // With its heavy roads last, a late-closed event leaves its first record beat by the opening
    // plus 448, whichever stage ended it
    function void check_late_records(string label, planned_event plan[$], int first);
      foreach (plan[k]) begin
        ref_event ev = find_event(first + k);
        if (plan[k].loss == 0 || plan[k].mix != MIX_LAST) continue;
        if (ev == null || ev.presented == 0 || ev.flushed || ev.records_first < 0) continue;
        if (ev.records_first - ev.t_open > FIRST_RECORD_LATEST) begin
          env.fail($sformatf(
                   "%s: first record of %s at %0d after its opening, past %0d",
                   label,
                   ev.name(),
                   ev.records_first - ev.t_open,
                   FIRST_RECORD_LATEST
                   ));
        end
      end
    endfunction

    // Encoder (stage 0) or comb (stage 1) deadline of an event, after the reserve for the event
    // opened next where the event was closed by the input deadline
    function int reserved_deadline(ref_event ev, ref_event following, int stage);
      int deadline = stage == 0 ? int'(ev.snap.enc_deadline) : int'(ev.snap.comb_deadline);
      int reserve = stage == 0 ? ENC_RESERVE : COMB_RESERVE;
      int gap;
      if (following == null || !ev.status[ST_INPUT_DEADLINE]) return deadline;
      gap = int'(following.t_open - ev.t_open);
      if (gap < reserve) deadline -= reserve - gap;
      return deadline;
    endfunction

    // A stage drops an event's work only at its deadline, so an event with the encoder
    // deadline bit ends its roads into comb, and one with the comb deadline bit sends comb's
    // end marker, at that deadline at the earliest. An end later than the deadline without the
    // bit is not checked, because it is seen at the next unit's port a few cycles after the
    // stage has ended. The comb passes are put back for the schedule's timing lines.
    function void check_reserves(string label, planned_event plan[$], int first);
      comb_pass_t saved_roads[$] = comb_timing::roads;
      comb_pass_t saved_combs[$] = comb_timing::combs;
      foreach (plan[k]) begin
        ref_event ev = find_event(first + k);
        ref_event following = find_event(first + k + 1);
        comb_pass_t pass[2];
        string stage_name[2] = '{"encoder", "comb"};
        string opening = "no event after it";
        if (ev == null || ev.presented == 0 || ev.flushed) continue;
        if (following != null) begin
          opening = $sformatf("next opening %0d cycles later", following.t_open - ev.t_open);
        end
        for (int stage = 0; stage < 2; stage++) begin
          int deadline = reserved_deadline(ev, following, stage);
          bit cut = ev.seen_trailer[48+ST_ENC_DEADLINE+stage];
          int stage_end;
          if (!comb_timing::take(stage, ev.slot, pass[stage])) continue;
          stage_end = int'(pass[stage].last - ev.t_open);
          $display("%s: %s, %s, %s deadline %0d, end at %0d, bit %0d", label, ev.name(), opening,
                   stage_name[stage], deadline, stage_end, cut);
          if (cut && stage_end < deadline) begin
            env.fail($sformatf(
                     "%s: %s cut by the %s at %0d, before its deadline %0d",
                     label,
                     ev.name(),
                     stage_name[stage],
                     stage_end,
                     deadline
                     ));
          end
        end
      end
      comb_timing::roads = saved_roads;
      comb_timing::combs = saved_combs;
    endfunction

    task check_gaps(string label, planned_event plan[$], int first);
      check_reserves(label, plan, first);
      check_schedule(label, plan, first);
      check_late_records(label, plan, first);
      check_one_trailer_each(first);
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // GAPS AFTER A LATE-CLOSED EVENT
    // ------------------------------------------------------------------------
    // A late-closed event at the caps with its heavy roads last and 64 kept tracks, then a
    // whole event of single roads at each gap, and the block left to empty before the next
    // pair. The whole event must be exact and uncut, every trailer on time.
    task late_gaps();
      planned_event plan[$];
      planned_event whole;
      int first;
      mix_setup();
      whole = new(MIX_LAST, 0, 0);
      plan.push_back(whole);
      for (int g = 0; g < GAPS; g++) begin
        plan.push_back(late_event(MIX_LAST, 1 + g % 2, DRAIN_GAP, TRACK_CAP));
        plan.push_back(after_late(MIX_LIGHT, gap_case[g]));
      end
      mark_calibration(plan, env.model.serial);
      run_schedule(plan, first);
      check_gaps("late close gaps", plan, first);
    endtask

    // As above at 144 cycles, with the whole event at the caps with its heavy roads last, once
    // with its 64 lowest chi-square values passing and once with every track passing
    task late_heavy_next();
      planned_event plan[$];
      planned_event whole;
      planned_event after;
      int first;
      mix_setup();
      whole = new(MIX_LAST, 0, 0);
      plan.push_back(whole);
      for (int n = 0; n < 2; n++) begin
        plan.push_back(late_event(MIX_LAST, 1 + n, DRAIN_GAP, TRACK_CAP));
        after = after_late(MIX_LAST, PERIOD);
        after.kept = n == 0 ? TRACK_CAP : ALL_PASS;
        plan.push_back(after);
      end
      mark_calibration(plan, env.model.serial);
      run_schedule(plan, first);
      check_gaps("heavy event after a late close", plan, first);
    endtask

    // ------------------------------------------------------------------------
    // USAGE COUNTS ACROSS LATE-CLOSED EVENTS
    // ------------------------------------------------------------------------
    // One event every 144 cycles, every other one late-closed with the heavy roads last or
    // first, and the whole events on every mix. Counts are read while the stream runs and
    // compared with the model at the end.
    task late_counts();
      int late_mix[2] = '{MIX_LAST, MIX_FIRST};
      planned_event plan[$];
      planned_event whole;
      int pool[$];
      int first;
      longint start;
      mix_setup();
      read_all = env.banks * env.patterns_per_bank <= FULL_READ_PATTERNS;
      for (int mix = 0; mix < MIXES; mix++) begin
        foreach (mix_plan[mix].ids[r]) pool.push_back(mix_plan[mix].ids[r]);
      end
      whole = new(MIX_LAST, 0, 0);
      plan.push_back(whole);
      for (int r = 0; r < STREAM_ROUNDS; r++) begin
        plan.push_back(late_event(late_mix[r%2], 1 + r % 2, PERIOD, ALL_PASS));
        plan.push_back(after_late(r % MIXES, PERIOD));
      end
      mark_calibration(plan, env.model.serial);
      start = env.now + LEAD_IN;
      fork
        run_schedule(plan, first);
        stream_reads(plan, start, pool);
      join
      $display("%0d usage reads during the stream", stream_read_count);
      check_gaps("late close counts", plan, first);
      check_all_usage("after the stream");
      foreach (env.model.scanned[i])
        env.coverage.sample_usage_scan(env.model.scanned[i], env.banks);
      $display("%0d usage reads, the longest done at most %0d cycles after its address write",
               reads, read_cycles_max);
    endtask

    // Reads of random loaded patterns after each of the schedule's settings writes, midway
    // after every opening, then until the stream has left the block. A read that waits for a
    // scan holds the bus for up to its bound, and a waiting write would not get it between
    // two reads, so reads start only in a short window after the writes.
    task stream_reads(planned_event plan[$], longint start, int pool[$]);
      longint at = start;
      for (int k = 1; k < plan.size(); k++) begin
        longint from = at + MIDWAY + READ_AFTER_WRITES;
        at += plan[k].gap;
        // A read held past this window's writes skips the window, so that the writes go first
        if (env.now > from) continue;
        env.wait_until(from);
        while (env.now < from + READ_WINDOW) begin
          check_usage(pool[$urandom%pool.size()], "read during the stream");
          stream_read_count++;
        end
      end
      while (!env.inputs_idle() || env.model.busy.size() > 0) begin
        check_usage(pool[$urandom%pool.size()], "read during the stream");
        stream_read_count++;
      end
    endtask
  endclass

endpackage
