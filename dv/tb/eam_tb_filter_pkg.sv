// Top-level tests of the fine filter.
package eam_tb_filter_pkg;
  import eam_tb_pkg::*;
  import eam_tb_model_pkg::*;
  import eam_tb_env_pkg::*;
  import eam_tb_probe_pkg::*;
  import eam_tb_tests_pkg::*;
  import eam_tb_sweep_pkg::*;

  class tb_filter_tests extends tb_late_gap_tests;
    localparam longint ONE = 4096;  // 1.0 in the coefficient format
    localparam longint WINDOW_MAX = 262143;
    localparam longint FAR = 140000;  // prediction that puts a residual past the signed range
    localparam int EDGE_PLAN = 3;  // one window in this many sits at its residual
    localparam int RESET_LENGTH = 16;
    localparam int STRAY_LOW = 7;  // filter address bits from here up are ignored

    bit enabled[FIT_SETS];
    bit vetoes[FIT_SETS];  // the set vetoes the reference coordinates
    bit toggling;
    bit toggler_done;
    int toggle_writes;

    function new(tb_env env);
      super.new(env);
    endfunction

    task run(string name);
      case (name)
        "top_filter_caps_mix": caps_mix(env.banks > 2 ? 4 : 6);
        "top_filter_ctrl_edge": ctrl_edge();
        "top_filter_readback": filter_readback();
        "top_filter_reset": filter_reset();
        "top_filter_counter": filter_counter();
        "top_filter_flush_cuts": filter_flush_cuts();
        "top_filter_five": five_kinds();
        "top_filter_dup": dup_and_left_out();
        "top_filter_off_random": off_random(env.banks > 2 ? 12 : 40);
        "top_filter_random": toggled_random(env.banks > 2 ? 12 : 40, 0);
        "top_filter_errors": toggled_random(env.banks > 2 ? 16 : 60, 45);
        default: begin
          super.run(name);
          return;
        end
      endcase
      env.finish();
    endtask

    // ------------------------------------------------------------------------
    // CONSTANTS
    // ------------------------------------------------------------------------
    function longint random_range(longint low, longint high);
      return low + longint'({$urandom, $urandom} % 64'(high - low + 1));
    endfunction

    function logic [5:0] set_layers(int set);
      return set == 0 ? 6'b111111 : ~(6'd1 << (set - 1));
    endfunction

    // Random enables with both values, and among the enabled sets one that vetoes the
    // reference and one that passes it
    function void random_enables();
      int on;
      do begin
        on = 0;
        foreach (enabled[set]) begin
          enabled[set] = 1'($urandom);
          on += enabled[set];
        end
      end while (on < 2 || on > FIT_SETS - 2);
      foreach (vetoes[set]) vetoes[set] = 0;
      foreach (enabled[set]) begin
        if (enabled[set]) begin
          vetoes[set] = 1;
          break;
        end
      end
      foreach (enabled[set]) if (enabled[set] && !vetoes[set]) vetoes[set] = 1'($urandom);
      for (int set = FIT_SETS - 1; set >= 0; set--) begin
        if (enabled[set]) begin
          vetoes[set] = 0;
          break;
        end
      end
    endfunction

    // Lines through random seeds, windows set from the residuals of reference coordinates:
    // at or above the residual on a set that passes them, one below it on one coordinate of a
    // set that vetoes them. One phi and one z coordinate of every set have predictions that put
    // the residual past the signed range.
    function void plan_filter(int phi[LAYERS], int z[LAYERS], ref logic [127:0] beats[$]);
      tb_tables scratch = new(env.banks, env.patterns_per_bank);
      for (int set = 0; set < FIT_SETS; set++) begin
        int seed_a = $urandom % 8;
        int seed_b = $urandom % 8;
        int high_entry = 2 * ((set + 1) % LAYERS);
        int low_entry = 2 * ((set + 3) % LAYERS) + 1;
        longint alpha[FIT_COORDS];
        longint beta[FIT_COORDS];
        longint gamma[FIT_COORDS];
        int candidates[$];
        int veto_entry = -1;
        filter_verdict verdict;
        for (int entry = 0; entry < FIT_COORDS; entry++) begin
          alpha[entry] = random_range(-ONE, ONE);
          beta[entry]  = random_range(-ONE, ONE);
          gamma[entry] = sign_extend(64'({$urandom, $urandom}), 28);
          if (entry == high_entry || entry == low_entry) begin
            alpha[entry] = 0;
            beta[entry]  = 0;
            gamma[entry] = (entry == high_entry ? -FAR : FAR) <<< FIT_SHIFT;
          end
          void'(scratch.write(
              filter_beat(set, entry, filter_entry_data(alpha[entry], beta[entry], gamma[entry], 0))
          ));
        end
        void'(scratch.write(
            filter_beat(set, FILTER_SEED_ENTRY, filter_seed_data(seed_a, seed_b, 1))
        ));
        verdict = filter_check(scratch, set, set_layers(set), phi, z, 1);
        for (int entry = 0; entry < FIT_COORDS; entry++) begin
          if (verdict.checked[entry] && verdict.residual[entry] != 0) candidates.push_back(entry);
        end
        if (vetoes[set] && candidates.size() > 0)
          veto_entry = candidates[$urandom%candidates.size()];
        for (int entry = 0; entry < FIT_COORDS; entry++) begin
          longint magnitude = verdict.residual[entry] < 0 ? -verdict.residual[entry]
              : verdict.residual[entry];
          longint window;
          if (entry == veto_entry) window = magnitude - 1;
          else if ($urandom % EDGE_PLAN == 0) window = magnitude;
          else if ($urandom % 2) window = magnitude + random_range(1, 3000);
          else window = WINDOW_MAX;
          beats.push_back(
              filter_beat(
              set, entry, filter_entry_data(alpha[entry], beta[entry], gamma[entry], window)));
        end
        beats.push_back(filter_beat(
                        set, FILTER_SEED_ENTRY, filter_seed_data(seed_a, seed_b, enabled[set])));
      end
    endfunction

    function void track_coords(tb_track track, output int phi[LAYERS], output int z[LAYERS]);
      for (int layer = 0; layer < LAYERS; layer++) begin
        int ss;
        logic [47:0] map = env.tables.module_map[layer*MODULES+track.module_id[layer]];
        void'(map_stub(
            map,
            stub_word(
                track.module_id[layer], track.strip[layer], track.zstrip[layer], 0
            ),
            ss,
            phi[layer],
            z[layer]
        ));
      end
    endfunction

    task load_filter_for(tb_track reference);
      logic [127:0] beats[$];
      int phi[LAYERS];
      int z[LAYERS];
      track_coords(reference, phi, z);
      plan_filter(phi, z, beats);
      env.load(beats);
      $display("%0d: filter sets enabled %p, vetoing the reference %p", env.now, enabled, vetoes);
    endtask

    function void seed_beats(ref logic [127:0] beats[$]);
      for (int set = 0; set < FIT_SETS; set++) begin
        beats.push_back(filter_beat(
                        set,
                        FILTER_SEED_ENTRY,
                        filter_seed_data(
                            env.tables.filter_seed_a[set],
                            env.tables.filter_seed_b[set],
                            enabled[set])
                        ));
      end
    endfunction

    // Every coordinate fails on every set, so each filtered combination is vetoed
    function void veto_all_beats(ref logic [127:0] beats[$]);
      for (int set = 0; set < FIT_SETS; set++) begin
        for (int entry = 0; entry < FIT_COORDS; entry++) begin
          beats.push_back(filter_beat(set, entry, filter_entry_data(0, 0, FAR <<< FIT_SHIFT, 0)));
        end
        beats.push_back(filter_beat(set, FILTER_SEED_ENTRY, filter_seed_data(0, 1, 1)));
      end
    endfunction

    // A write that leaves byte 0 out, so that the register keeps its value
    task write_upper_bytes(logic [11:0] address, logic [31:0] data);
      int cycles = 0;
      bit aw_done = 0;
      bit w_done = 0;
      while (env.axil_busy) @(posedge env.vif.clk);
      env.axil_busy = 1;
      @(negedge env.vif.clk);
      env.vif.axil_awaddr  = address;
      env.vif.axil_wdata   = data;
      env.vif.axil_wstrb   = 4'hE;
      env.vif.axil_awvalid = 1'b1;
      env.vif.axil_wvalid  = 1'b1;
      env.vif.axil_bready  = 1'b1;
      forever begin
        @(posedge env.vif.clk);
        if (env.vif.axil_awvalid && env.vif.axil_awready) aw_done = 1;
        if (env.vif.axil_wvalid && env.vif.axil_wready) w_done = 1;
        if (env.vif.axil_bvalid === 1'b1 && aw_done && w_done) break;
        @(negedge env.vif.clk);
        if (aw_done) env.vif.axil_awvalid = 1'b0;
        if (w_done) env.vif.axil_wvalid = 1'b0;
        if (++cycles > HANDSHAKE_LIMIT) begin
          env.fail($sformatf("AXI write to 0x%03h not answered", address));
          break;
        end
      end
      @(negedge env.vif.clk);
      env.vif.axil_awvalid = 1'b0;
      env.vif.axil_wvalid = 1'b0;
      env.vif.axil_bready = 1'b0;
      env.axil_busy = 0;
    endtask

    // Counter 22 read while events are busy: at least the model's count of the events whose
    // trailers have left, and at most that plus the vetoes of the busy events
    task check_vetoed_bounds(string what);
      logic [31:0] value;
      longint low = env.model.event_counter[EC_VETOED];
      longint high;
      env.axil_read(REG_EVENT_COUNTERS + 12'(4 * EC_VETOED), value);
      high = env.model.event_counter[EC_VETOED];
      foreach (env.model.busy[i]) begin
        foreach (env.model.busy[i].combs[c]) high += env.model.busy[i].combs[c].veto;
      end
      env.compared++;
      if (longint'(value) < low || longint'(value) > high) begin
        env.fail($sformatf(
                 "%s: event counter 22 is %0d, expected %0d to %0d", what, value, low, high));
      end
    endtask

    task filter_on(bit on);
      env.axil_write(REG_FILTER_CTRL, {31'd0, on});
    endtask

    // ------------------------------------------------------------------------
    // STIMULUS
    // ------------------------------------------------------------------------
    // Tracks kept out of the flood track's groups of four superstrips
    function void clear_tracks(int count, ref tb_track tracks[$]);
      tracks.delete();
      while (tracks.size() < count) begin
        tb_track track = env.geometry.random_track();
        bit clash = 0;
        for (int layer = 0; layer < LAYERS; layer++) begin
          if (track.ss[layer] / 4 == flood_track.ss[layer] / 4) clash = 1;
        end
        if (!clash) tracks.push_back(track);
      end
    endfunction

    // Every cap as in capped_event, with the noise kept clear of the flood
    function tb_event clear_capped_event(tb_track tracks[$]);
      tb_event ev = tracks_event(tracks, 8, 0, 4);
      for (int layer = 0; layer < LAYERS; layer++) begin
        for (int bend = 0; bend < SS_CAP + 2; bend++) begin
          ev.layer[layer].stubs.push_back(stub_word(
                                          flood_track.module_id[layer],
                                          flood_track.strip[layer],
                                          flood_track.zstrip[layer],
                                          bend
                                          ));
        end
        while (ev.layer[layer].stubs.size() < MAX_STUBS) begin
          ev.layer[layer].stubs.push_back(clear_stub(layer));
        end
      end
      ev.shuffle_stubs();
      return ev;
    endfunction

    // Combinations of the events from serial first on: vetoed, filtered and passed, unfiltered
    function void count_verdicts(int first, output int vetoed, output int passed,
                                 output int unfiltered, input bit five_only = 0);
      vetoed = 0;
      passed = 0;
      unfiltered = 0;
      foreach (env.model.all_events[k]) begin
        ref_event ev = env.model.all_events[k];
        if (ev.serial < first || ev.flushed) continue;
        foreach (ev.combs[c]) begin
          if (five_only && !ev.combs[c].five_param) continue;
          if (!ev.combs[c].filtered) unfiltered++;
          else if (ev.combs[c].veto) vetoed++;
          else passed++;
        end
      end
    endfunction

    // The reference track and count - 1 others of the pool
    function tb_event reference_event(tb_track pool[$], int count, int noise);
      tb_track chosen[$];
      chosen.push_back(pool[0]);
      for (int i = 1; i < count; i++) chosen.push_back(pool[1+$urandom%(pool.size()-1)]);
      return env.make_event(next_id++, chosen, noise, 4);
    endfunction

    function void check_mix(string what, int first, bit five_only = 0);
      int vetoed;
      int passed;
      int unfiltered;
      count_verdicts(first, vetoed, passed, unfiltered, five_only);
      $display("%s: %0d combinations vetoed, %0d filtered and passed, %0d not filtered", what,
               vetoed, passed, unfiltered);
      if (vetoed == 0 || passed == 0 || unfiltered == 0) begin
        env.fail($sformatf("stimulus: %s lacks a vetoed, passed or unfiltered combination", what));
      end
    endfunction

    // Every vetoed combination of the model, for a failure of counter 22
    function void list_vetoes();
      foreach (env.model.all_events[k]) begin
        ref_event ev = env.model.all_events[k];
        foreach (ev.combs[c]) begin
          if (!ev.combs[c].veto) continue;
          $display("vetoed in %s, trailer %s: lane %0d %s", ev.name(), env.trailer_text(
                   ev.seen_trailer), ev.combs[c].lane, ev.combs[c].track_text());
        end
      end
    endfunction

    task check_vetoed_counter(string what);
      logic [31:0] value;
      env.axil_read(REG_EVENT_COUNTERS + 12'(4 * EC_VETOED), value);
      env.compared++;
      if (env.model.event_uncertain[EC_VETOED]) return;
      if (longint'(value) != env.model.event_counter[EC_VETOED]) begin
        env.fail($sformatf(
                 "%s: event counter 22 is %0d, expected %0d",
                 what,
                 value,
                 env.model.event_counter[EC_VETOED]
                 ));
      end
    endtask

    task check_filter_entries(string what);
      for (int set = 0; set < FIT_SETS; set++) begin
        for (int entry = 0; entry <= FILTER_SEED_ENTRY; entry++) begin
          int address = (set << 4) | entry;
          address[STRAY_LOW+:17] = 17'($urandom);
          readback_check(TARGET_FILTER, address);
        end
      end
      $display("%0d: filter constants read back %s", env.now, what);
    endtask

    // ------------------------------------------------------------------------
    // STREAM AT THE CAPS
    // ------------------------------------------------------------------------
    // Capped events whose granted flood roads take the sets in turn, with filtered sets that
    // veto the flood track and sets that pass it, and unfiltered sets. The fitter stream
    // compares every veto with the model, and every trailer must leave on time.
    task caps_mix(int events);
      tb_track tracks[$];
      int roads[$];
      longint open;
      int first;
      int capped = 0;
      start(16, 0, 0);
      load_flood_sets(300);
      clear_tracks(60, tracks);
      env.load_patterns(tracks, roads, 10);
      random_enables();
      load_filter_for(flood_track);
      env.axil_write(REG_DUP_THRESHOLD, 32'd0);
      filter_on(1);
      env.set_run(1);
      first = env.model.serial;
      open  = env.now + LEAD_IN;
      for (int i = 0; i < events; i++) begin
        env.send(clear_capped_event(tracks), open + i * PERIOD);
        env.wait_until(open + i * PERIOD + MIDWAY);
      end
      env.drain();
      foreach (env.model.all_events[k]) begin
        ref_event ev = env.model.all_events[k];
        if (ev.serial < first) continue;
        if (ev.granted == env.comb_cap && ev.status[ST_COMB_CAP] && ev.status[ST_TRACK_CAP])
          capped++;
        else env.fail($sformatf("stimulus: %s missed a cap (status %b)", ev.name(), ev.status));
      end
      check_value("events at the combination and track caps", capped, events);
      check_mix("stream at the caps", first);
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // FILTER_CTRL NEXT TO THE OPENING
    // ------------------------------------------------------------------------
    // Every filtered combination is vetoed, so an event with the bit in its snapshot has no
    // record. The bit is toggled with its effect one cycle before, at and one cycle after the
    // opening, twice each in random order.
    task ctrl_edge();
      localparam int ROUNDS = 2;
      tb_track tracks[$];
      int roads[$];
      int plan[$];
      logic [127:0] beats[$];
      bit value = 0;
      longint start_cycle;
      longint effect;
      longint open_lead;
      longint write_lead;
      ref_event ev;
      env.reset();
      repeat (2) @(posedge env.vif.clk);
      env.expect_read(REG_FILTER_CTRL, 32'd0, "reset");
      env.axil_write(REG_FILTER_CTRL, 32'hFFFF_FFFF);
      env.expect_read(REG_FILTER_CTRL, 32'd1, "all ones written");
      env.axil_write(REG_FILTER_CTRL, 32'hFFFF_FFFE);
      env.expect_read(REG_FILTER_CTRL, 32'd0, "bit 0 clear written");
      write_upper_bytes(REG_FILTER_CTRL, 32'hFFFF_FFFF);
      env.expect_read(REG_FILTER_CTRL, 32'd0, "byte 0 left out of the write");
      env.axil_write(REG_FILTER_CTRL, 32'd1);
      write_upper_bytes(REG_FILTER_CTRL, 32'd0);
      env.expect_read(REG_FILTER_CTRL, 32'd1, "byte 0 left out of the write");

      start(8, 0, 0);
      veto_all_beats(beats);
      env.load(beats);
      apart_tracks(12, tracks);
      env.load_patterns(tracks, roads, 0);
      env.set_run(1);

      start_cycle = env.now + LEAD_IN;
      env.send(tracks_event(tracks, 4, 0, 0), start_cycle);
      env.wait_until(start_cycle + MIDWAY);
      ev = env.model.all_events[$];
      open_lead = ev.t_open - start_cycle;
      setting_write(REG_FILTER_CTRL, {31'd0, value}, effect);
      write_lead = effect - (start_cycle + MIDWAY);
      env.drain();

      for (int round = 0; round < ROUNDS; round++) begin
        for (int offset = -1; offset <= 1; offset++) plan.push_back(offset);
      end
      plan.shuffle();
      foreach (plan[p]) begin
        int offset = plan[p];
        bit old_value = value;
        longint target;
        start_cycle = env.now + LEAD_IN;
        target = start_cycle + open_lead + offset;
        env.send(tracks_event(tracks, 4, 0, 0), start_cycle);
        env.wait_until(target - write_lead);
        value = !value;
        setting_write(REG_FILTER_CTRL, {31'd0, value}, effect);
        env.drain();

        ev = env.model.all_events[$];
        $display("%s: FILTER_CTRL written with effect at %0d (%0d from the opening), %0d to %0d",
                 ev.name(), effect, effect - ev.t_open, old_value, value);
        if (effect - ev.t_open != longint'(offset)) begin
          env.fail($sformatf(
                   "stimulus: %s: write took effect at %0d, planned %0d",
                   ev.name(),
                   effect,
                   ev.t_open + offset
                   ));
        end
        check_value($sformatf("%s: model snapshot of FILTER_CTRL", ev.name()),
                    ev.snap.filter_enable, offset < 0 ? value : old_value);
        if (ev.combs.size() == 0) env.fail({"stimulus: no combination in ", ev.name()});
        check_value($sformatf("%s: records", ev.name()), ev.records.size() > 0,
                    !ev.snap.filter_enable);
        env.expect_read(REG_FILTER_CTRL, {31'd0, value}, "after the edge write");
      end
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // READBACK AND LOADER BEATS WHILE RUNNING
    // ------------------------------------------------------------------------
    // Every entry loaded with random words, ignored data and address bits random, beats of set
    // 7 and entries 13 to 15 among them, then read back. Filter beats sent while events run are
    // discarded and counted, and the constants read back unchanged, also after a reset.
    task filter_readback();
      logic [127:0] beats[$];
      logic [127:0] running[$];
      tb_track tracks[$];
      int roads[$];
      int outside = 0;
      int discards;
      int written;
      longint open;
      int first;
      start(8, 0, 0);
      for (int set = 0; set <= FIT_SETS; set++) begin
        for (int entry = 0; entry < 16; entry++) begin
          int address = (set << 4) | entry;
          address[STRAY_LOW+:17] = 17'($urandom);
          if (set == FIT_SETS || entry > FILTER_SEED_ENTRY) begin
            if ($urandom % 3 != 0) continue;
            outside++;
          end
          beats.push_back(loader_beat(TARGET_FILTER, address, random_data()));
        end
      end
      beats.shuffle();
      discards = env.model.event_counter[EC_LOADER_DISCARD];
      written  = env.tables.beats_written;
      env.load(beats);
      check_value("filter beats discarded outside the build",
                  env.model.event_counter[EC_LOADER_DISCARD] - discards, outside);
      check_value("filter beats written", env.tables.beats_written - written,
                  beats.size() - outside);
      env.expect_read(REG_LOADER_STATUS, {16'(env.tables.beats_written), 16'(outside > 0)},
                      "after the filter load");
      check_filter_entries("after a random load");
      for (int entry = 0; entry < 16; entry++)
        readback_check(TARGET_FILTER, (FIT_SETS << 4) | entry);
      for (int entry = FILTER_SEED_ENTRY + 1; entry < 16; entry++) begin
        readback_check(TARGET_FILTER, (($urandom % FIT_SETS) << 4) | entry);
      end
      env.axil_write(REG_LOADER_STATUS, 32'd1);

      // Beats of every entry while running, between events filtered by the loaded constants
      random_tracks(30, tracks);
      env.load_patterns(tracks, roads, 10);
      filter_on(1);
      env.set_run(1);
      for (int set = 0; set < FIT_SETS; set++) begin
        for (int entry = 0; entry <= FILTER_SEED_ENTRY; entry++) begin
          running.push_back(loader_beat(TARGET_FILTER, (set << 4) | entry, random_data()));
        end
      end
      discards = env.model.event_counter[EC_LOADER_DISCARD];
      first = env.model.serial;
      open = env.now + LEAD_IN;
      for (int i = 0; i < 6; i++) begin
        env.send(tracks_event(tracks, 5, 6, 4), open + i * PERIOD);
        if (i == 2) begin
          env.wait_until(open + i * PERIOD + 20);
          env.load(running);
        end
        env.wait_until(open + i * PERIOD + MIDWAY);
      end
      env.drain();
      check_value("filter beats discarded while running",
                  env.model.event_counter[EC_LOADER_DISCARD] - discards, running.size());
      env.expect_read(REG_LOADER_STATUS, {16'(env.tables.beats_written), 16'd1},
                      "after filter beats while running");
      env.check_counters();
      env.set_run(0);
      check_filter_entries("after beats while running");

      env.reset();
      repeat (4) @(posedge env.vif.clk);
      env.expect_read(REG_FILTER_CTRL, 32'd0, "after reset");
      check_filter_entries("after reset");
    endtask

    // ------------------------------------------------------------------------
    // RESET IN MID-TRAFFIC
    // ------------------------------------------------------------------------
    // Reset with filtered events in flight. FILTER_CTRL returns to 0 and the constants stay, so
    // after the patterns are loaded again and the bit is set the stream is filtered as before.
    task filter_reset();
      tb_track tracks[$];
      tb_track reference;
      int roads[$];
      logic [127:0] beats[$];
      longint open;
      int first;
      start(8, 0, 0);
      random_tracks(30, tracks);
      env.load_patterns(tracks, roads, 10);
      random_enables();
      reference = tracks[0];
      load_filter_for(reference);
      filter_on(1);
      env.set_run(1);

      open = env.now + LEAD_IN;
      for (int i = 0; i < 4; i++) env.send(reference_event(tracks, 5, 8), open + i * PERIOD);
      env.wait_until(open + 2 * PERIOD + MIDWAY);
      if (env.model.busy.size() < 2) begin
        env.fail($sformatf("stimulus: %0d events busy as reset starts", env.model.busy.size()));
      end
      env.reset_in_traffic(RESET_LENGTH);
      env.wait_inputs();
      repeat (4) @(posedge env.vif.clk);
      env.expect_read(REG_FILTER_CTRL, 32'd0, "after reset");
      check_filter_entries("after reset in traffic");

      foreach (roads[i])
        beats.push_back(pattern_beat(roads[i], env.tables.pattern[roads[i]][71:0], 1'b1));
      env.load(beats);

      // One event with the bit still clear, then the stream filtered
      env.set_run(1);
      first = env.model.serial;
      env.send(tracks_event(tracks, 6, 8, 4), env.now + LEAD_IN);
      env.drain();
      check_value("vetoes with FILTER_CTRL at its reset value", env.model.event_counter[EC_VETOED],
                  0);
      filter_on(1);
      open = env.now + LEAD_IN;
      for (int i = 0; i < 6; i++) env.send(reference_event(tracks, 5, 8), open + i * PERIOD);
      env.drain();
      check_mix("stream after reset", first);
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // EVENT COUNTER 22
    // ------------------------------------------------------------------------
    // The counter against the model after a filtered stream, cleared by the counter clear bit
    // with no event busy, and counting again after it
    task filter_counter();
      tb_track tracks[$];
      int roads[$];
      longint open;
      longint counted;
      start(8, 0, 0);
      random_tracks(30, tracks);
      env.load_patterns(tracks, roads, 10);
      random_enables();
      load_filter_for(tracks[0]);
      env.expect_read(REG_EVENT_COUNTERS + 12'(4 * EC_VETOED), 32'd0, "after reset");
      filter_on(1);
      env.set_run(1);
      for (int phase = 0; phase < 2; phase++) begin
        open = env.now + LEAD_IN;
        for (int i = 0; i < 8; i++) begin
          env.send(reference_event(tracks, 3 + $urandom % 5, 10), open + i * PERIOD);
          env.wait_until(open + i * PERIOD + MIDWAY);
          check_vetoed_bounds($sformatf("during phase %0d", phase));
        end
        env.drain();
        counted = env.model.event_counter[EC_VETOED];
        $display("%0d combinations vetoed in phase %0d", counted, phase);
        if (counted == 0) env.fail("stimulus: no combination vetoed");
        check_vetoed_counter($sformatf("after phase %0d", phase));
        env.check_counters();
        env.axil_write(REG_CTRL, (32'd1 << CTRL_RUN) | (32'd1 << CTRL_CLEAR));
        check_vetoed_counter("after the counter clear");
        env.expect_read(REG_EVENT_COUNTERS + 12'(4 * EC_VETOED), 32'd0, "after the counter clear");
      end
    endtask

    // ------------------------------------------------------------------------
    // FLUSH AND STAGE DEADLINES
    // ------------------------------------------------------------------------
    // Filtered busy events with the comb and then the dup deadline lowered for two events each,
    // then a soft flush on a full event
    task filter_flush_cuts();
      tb_track tracks[$];
      int roads[$];
      start(16, 0, 0);
      load_flood_sets(300);
      clear_tracks(60, tracks);
      env.load_patterns(tracks, roads, 10);
      random_enables();
      load_filter_for(flood_track);
      env.axil_write(REG_DUP_THRESHOLD, 32'd6);
      filter_on(1);
      env.set_run(1);
      cuts_and_flush(tracks, 1);
    endtask

    virtual function void check_cut_stream(int first, int lowered_stage[]);
      check_mix("events with lowered deadlines", first);
    endfunction

    virtual function void check_flush_stream(int first, int flush_event);
      check_mix("events around the flush", first);
    endfunction

    // ------------------------------------------------------------------------
    // FIVE-PARAMETER SETS
    // ------------------------------------------------------------------------
    // Sets of both kinds, filtered or not, then every set's enable bit inverted with run clear
    task five_kinds();
      bit kinds[FIT_SETS];
      tb_track tracks[$];
      int roads[$];
      logic [127:0] beats[$];
      longint open;
      int first;
      int fives;
      start(8, 0, 0);
      random_tracks(30, tracks);
      env.load_patterns(tracks, roads, 10);
      random_enables();

      // An enabled and a disabled five-parameter set, and a four-parameter set
      do begin
        int on_five = 0;
        int off_five = 0;
        fives = 0;
        foreach (kinds[set]) begin
          kinds[set] = 1'($urandom);
          fives += kinds[set];
          if (kinds[set] && enabled[set]) on_five++;
          if (kinds[set] && !enabled[set]) off_five++;
        end
        if (on_five == 0 || off_five == 0) fives = 0;
      end while (fives == 0 || fives == FIT_SETS);
      $display("kinds by set %p", kinds);
      for (int set = 0; set < FIT_SETS; set++) begin
        beats.push_back(
            const_beat(
            set, KIND_ROW, FIT_GROUPS - 1, offset_data(env.tables.offset[set][KIND_ROW], kinds[set])
            ));
      end
      env.load(beats);
      beats.delete();
      load_filter_for(tracks[0]);
      filter_on(1);
      for (int phase = 0; phase < 2; phase++) begin
        if (phase == 1) begin
          env.set_run(0);
          foreach (enabled[set]) enabled[set] = !enabled[set];
          beats.delete();
          seed_beats(beats);
          env.load(beats);
          $display("%0d: filter enables inverted to %p", env.now, enabled);
        end
        env.set_run(1);
        first = env.model.serial;
        open  = env.now + LEAD_IN;
        for (int i = 0; i < 6; i++) begin
          env.send(reference_event(tracks, 5, 8), open + i * PERIOD);
          env.wait_until(open + i * PERIOD + MIDWAY);
        end
        env.drain();
        check_mix($sformatf("five-parameter combinations of phase %0d", phase), first, 1);
        check_mix($sformatf("combinations of phase %0d", phase), first);
      end
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // DUPLICATE REMOVAL AND THE LEFT-OUT RULE
    // ------------------------------------------------------------------------
    // Offsets alone give each set one chi-square. Track A has four roads, wild on layers 0 to
    // 3 (sets 1 to 4), whose tracks share stubs: set 1 has the lowest chi-square and is
    // vetoed, set 2 fails the cut and passes the filter, set 3 is kept, and set 4 fails the cut
    // and is vetoed, which counter 22 counts all the same. Track B has an exact road whose full
    // combination (set 0) is vetoed, so its left-out combinations are considered and the one of
    // set 1, which the filter passes, is kept.
    task dup_and_left_out();
      localparam int EVENTS = 3;
      longint chi_value[FIT_SETS] = '{3, 3, 70, 10, 80, 25, 30};
      tb_track tracks[$];
      logic [127:0] beats[$];
      int road_a[4];
      int road_b;
      int phi_a[LAYERS];
      int z_a[LAYERS];
      int phi_b[LAYERS];
      int z_b[LAYERS];
      int split_entry = -1;
      int split_high = -1;  // split coordinate of set 4, off its missing layer 3
      longint open;
      int first;
      start(8, 0, 0);
      for (int set = 0; set < FIT_SETS; set++) begin
        for (int row = 0; row < FIT_ROWS; row++) begin
          longint offset = row < FIT_PARAMS ? longint'($signed(
              $urandom % 2001
          ) - 1000) <<< FIT_SHIFT : row == FIT_PARAMS ? chi_value[set] <<< FIT_SHIFT : 0;
          for (int group = 0; group < FIT_GROUPS - 1; group++)
          beats.push_back(const_beat(set, row, group, '0));
          beats.push_back(const_beat(set, row, FIT_GROUPS - 1, offset_data(offset, 0)));
        end
      end

      // Set 0 vetoes track B, set 1 vetoes track A and passes track B on one coordinate of
      // layers 1 to 5, the other sets pass both
      apart_tracks(2, tracks);
      track_coords(tracks[0], phi_a, z_a);
      track_coords(tracks[1], phi_b, z_b);
      for (int entry = 2; entry < FIT_COORDS && split_entry < 0; entry++) begin
        int a = entry % 2 == 0 ? phi_a[entry/2] : z_a[entry/2];
        int b = entry % 2 == 0 ? phi_b[entry/2] : z_b[entry/2];
        if (a != b) split_entry = entry;
      end
      for (int entry = 0; entry < FIT_COORDS && split_high < 0; entry++) begin
        int a = entry % 2 == 0 ? phi_a[entry/2] : z_a[entry/2];
        int b = entry % 2 == 0 ? phi_b[entry/2] : z_b[entry/2];
        if (a != b && entry / 2 != 3) split_high = entry;
      end
      if (split_entry < 0 || split_high < 0) begin
        env.fail("stimulus: tracks A and B have the same coordinates");
      end
      for (int set = 0; set < FIT_SETS; set++) begin
        for (int entry = 0; entry < FIT_COORDS; entry++) begin
          longint center = entry % 2 == 0 ? phi_b[entry/2] : z_b[entry/2];
          longint other = entry % 2 == 0 ? phi_a[entry/2] : z_a[entry/2];
          longint window = WINDOW_MAX;
          if (set == 0 && entry == split_entry) begin
            center += 5;
            window = 4;
          end
          if ((set == 1 && entry == split_entry) || (set == 4 && entry == split_high))
            window = (other > center ? other - center : center - other) - 1;
          beats.push_back(filter_beat(
                          set, entry, filter_entry_data(0, 0, center <<< FIT_SHIFT, window)));
        end
        beats.push_back(filter_beat(set, FILTER_SEED_ENTRY, filter_seed_data(6, 7, 1)));
      end
      foreach (road_a[i]) begin
        int code[LAYERS];
        foreach (code[layer]) code[layer] = layer == i ? 3 : 0;
        road_a[i] = free_road();
        beats.push_back(pattern_beat(road_a[i], tracks[0].words(code), 1'b1));
      end
      road_b = free_road();
      beats.push_back(pattern_beat(road_b, tracks[1].exact_words(), 1'b1));
      env.load(beats);
      env.axil_write(REG_CHI2_CUT, 32'd1000);
      env.axil_write(REG_DUP_THRESHOLD, 32'd3);
      filter_on(1);
      env.set_run(1);

      first = env.model.serial;
      open  = env.now + LEAD_IN;
      for (int i = 0; i < EVENTS; i++)
        env.send(env.make_event(next_id++, tracks, 0, 2), open + i * PERIOD);
      env.drain();

      // Stimulus check: the planned tracks are the ones kept
      foreach (env.model.all_events[k]) begin
        ref_event ev = env.model.all_events[k];
        int kept_a = 0;
        int kept_b = 0;
        bit vetoed_low = 0;
        bit vetoed_high = 0;
        if (ev.serial < first) continue;
        foreach (ev.combs[c]) begin
          if (ev.combs[c].road == road_a[3] && ev.combs[c].veto && ev.combs[c].chi2 > 1000)
            vetoed_high = 1;
          if (ev.combs[c].road == road_a[0] && ev.combs[c].veto && ev.combs[c].chi2 <= 1000)
            vetoed_low = 1;
        end
        foreach (ev.kept[t]) begin
          if (ev.kept[t].road == road_a[2]) kept_a++;
          if (ev.kept[t].road == road_b && ev.kept[t].left_out && ev.kept[t].set == 1) kept_b++;
        end
        if (!vetoed_low) env.fail({"stimulus: no vetoed track within the cut in ", ev.name()});
        if (!vetoed_high) env.fail({"stimulus: no vetoed track above the cut in ", ev.name()});
        check_value({ev.name(), ": tracks kept"}, ev.kept.size(), 2);
        check_value({ev.name(), ": kept track of set 3 on track A"}, kept_a, 1);
        check_value({ev.name(), ": kept left-out track of set 1 on track B"}, kept_b, 1);
      end
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // RANDOM STREAMS WITH FILTER_CTRL TOGGLED
    // ------------------------------------------------------------------------
    // Random lines with most windows open, so that filtered combinations of random tracks both
    // pass and fail, and every window of the closed set shut
    function void loose_beats(int closed, ref logic [127:0] beats[$]);
      for (int set = 0; set < FIT_SETS; set++) begin
        for (int entry = 0; entry < FIT_COORDS; entry++) begin
          longint window = $urandom % 8 == 0 ? random_range(0, WINDOW_MAX) : WINDOW_MAX;
          if (set == closed) window = 0;
          beats.push_back(filter_beat(
                          set,
                          entry,
                          filter_entry_data(
                              random_range(
                                  -ONE, ONE
                              ),
                              random_range(
                                  -ONE, ONE
                              ),
                              sign_extend(
                                  64'({$urandom, $urandom}), 30
                              ),
                              window)
                          ));
        end
        beats.push_back(
            filter_beat(
            set, FILTER_SEED_ENTRY, filter_seed_data($urandom % 8, $urandom % 8, enabled[set])));
      end
    endfunction

    // FILTER_CTRL written at random times once the run bit is set, until stopped. The model
    // takes each write after the cycle's openings, as the block does.
    task toggle_filter();
      longint effect;
      while (!env.model.regs.run) @(posedge env.vif.clk);
      while (toggling) begin
        repeat (50 + $urandom % 250) @(posedge env.vif.clk);
        if (!toggling) break;
        setting_write(REG_FILTER_CTRL, {31'd0, !env.model.regs.filter_enable}, effect);
        $display("%0d: FILTER_CTRL %0d", effect, env.model.regs.filter_enable);
        toggle_writes++;
      end
      toggler_done = 1;
    endtask

    // The random stream of top_random_small or top_errors, with FILTER_CTRL toggled under it
    task toggled_random(int events, int error_percent);
      logic [127:0] beats[$];
      int closed;
      int on = 0;
      int off = 0;
      env.reset();
      repeat (4) @(posedge env.vif.clk);
      // Set 0 takes most combinations of these streams, the left-out combinations of another
      // enabled set are vetoed
      random_enables();
      enabled[0] = 1;
      closed = 1 + $urandom % (FIT_SETS - 1);
      enabled[closed] = 1;
      loose_beats(closed, beats);
      env.load(beats);
      toggling = 1;
      toggler_done = 0;
      toggle_writes = 0;
      fork
        toggle_filter();
      join_none
      random_stream(events, error_percent, 0);
      toggling = 0;
      while (!toggler_done) @(posedge env.vif.clk);
      foreach (env.model.all_events[k]) begin
        if (env.model.all_events[k].snap.filter_enable) on++;
        else off++;
      end
      $display("%0d FILTER_CTRL writes, %0d events filtered and %0d not", toggle_writes, on, off);
      if (on == 0 || off == 0) env.fail("stimulus: no events with the filter on or off");
      check_mix("random stream", 0);
      list_vetoes();
      env.drain(10);
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // FILTER OFF
    // ------------------------------------------------------------------------
    // Every set enabled with windows that veto most combinations, FILTER_CTRL clear, and a
    // random stream compared with the model, which then has no veto
    task off_random(int events);
      logic [127:0] beats[$];
      int phi[LAYERS];
      int z[LAYERS];
      int would_veto = 0;
      env.reset();
      repeat (4) @(posedge env.vif.clk);
      foreach (enabled[set]) begin
        enabled[set] = 1;
        vetoes[set]  = 1;
      end
      for (int layer = 0; layer < LAYERS; layer++) begin
        phi[layer] = $urandom % 65536;
        z[layer]   = $urandom % 1024;
      end
      plan_filter(phi, z, beats);
      env.load(beats);
      random_stream(events, 0, 0);
      foreach (env.model.all_events[k]) begin
        ref_event ev = env.model.all_events[k];
        foreach (ev.combs[c]) begin
          stream_item item = ev.combs[c];
          filter_verdict verdict = filter_check(
              env.tables, item.set, item.present, item.phi, item.z, 1
          );
          would_veto += verdict.veto;
          if (item.filtered)
            env.fail({"model filtered a combination with FILTER_CTRL clear in ", ev.name()});
        end
      end
      $display("%0d combinations would have been vetoed with the filter on", would_veto);
      if (would_veto == 0) env.fail("stimulus: no combination that the filter would veto");
      check_vetoed_counter("with FILTER_CTRL clear");
      env.expect_read(REG_EVENT_COUNTERS + 12'(4 * EC_VETOED), 32'd0, "with FILTER_CTRL clear");
    endtask
  endclass

endpackage
