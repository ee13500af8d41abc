// Directed and constrained-random top-level tests, selected by name.
package eam_tb_tests_pkg;
  import eam_tb_pkg::*;
  import eam_tb_model_pkg::*;
  import eam_tb_env_pkg::*;

  localparam int PERIOD = EVENT_PERIOD;
  localparam int MIDWAY = 72;
  localparam int LEAD_IN = 20;

  // Scalar knobs of one random event
  class event_knobs;
    rand int tracks;
    rand int noise;
    rand int skew;
    rand int drop_percent;
    rand bit flood;
    rand bit gaps;
    error_e error;
    rand int error_layer;
    rand bit second_error;

    int error_percent;

    constraint c_sizes {
      tracks inside {[0 : 8]};
      noise dist {
        0 := 2,
        [1 : 10] := 5,
        [11 : 25] := 3
      };
      skew inside {[0 : 8]};
      drop_percent inside {0, 5, 15};
      flood dist {
        0 := 9,
        1 := 1
      };
      error_layer inside {[0 : LAYERS - 1]};
    }

    // The error kind is drawn after the solver, so the same knobs work in every simulator
    function void post_randomize();
      error = ERR_NONE;
      if (error_percent > 0 && ($urandom % 100) < error_percent) begin
        error = error_e'(ERR_BAD_CRC + $urandom % (ERR_RESEND - ERR_BAD_CRC + 1));
        if (error == ERR_DEAD) error = ERR_RESEND;
      end
    endfunction
  endclass

  class tb_tests;
    tb_env env;
    logic [15:0] next_id;
    tb_track flood_track;
    bit have_flood;

    function new(tb_env env);
      this.env   = env;
      have_flood = 0;
    endfunction

    task run(string name);
      case (name)
        "top_model_selftest": model_selftest();
        "top_one_track": one_track();
        "top_empty_between_full": empty_between_full();
        "top_all_dont_care": all_dont_care();
        "top_dead_layer": dead_layer();
        "top_alternating": alternating();
        "top_lost_trailer": lost_trailer();
        "top_corrupt_id": corrupt_id();
        "top_resend_flush": resend_flush();
        "top_load_in_flight": load_in_flight();
        "top_threshold_switch": threshold_switch();
        "top_random_small": random_stream(60, 0, 1);
        "top_random_large": random_stream(8, 0, 0);
        "top_errors": random_stream(80, 45, 0);
        default: env.fail({"unknown test ", name});
      endcase
      env.finish();
    endtask

    // ------------------------------------------------------------------------
    // HELPERS
    // ------------------------------------------------------------------------
    function tb_track pick(tb_track pool[$]);
      return pool[$urandom%pool.size()];
    endfunction

    function void pick_some(tb_track pool[$], int count, ref tb_track chosen[$]);
      chosen.delete();
      for (int i = 0; i < count; i++) chosen.push_back(pick(pool));
    endfunction

    function void random_tracks(int count, ref tb_track tracks[$]);
      tracks.delete();
      for (int i = 0; i < count; i++) tracks.push_back(env.geometry.random_track());
    endfunction

    // Patterns of don't-care code 2 around one track, all matched by its stubs
    task load_flood(int count);
      logic [127:0] beats[$];
      int code[LAYERS];
      foreach (code[layer]) code[layer] = 2;
      flood_track = env.geometry.random_track();
      have_flood  = 1;
      for (int i = 0; i < count; i++) begin
        int road;
        do road = env.random_road(); while (env.road_taken.exists(road));
        env.road_taken[road] = 1;
        beats.push_back(pattern_beat(road, flood_track.words(code), 1'b1));
      end
      env.load(beats);
    endtask

    function void add_flood(tb_event ev, int per_layer);
      for (int layer = 0; layer < LAYERS; layer++) begin
        if (ev.layer[layer] == null || env.hot(layer, flood_track.ss[layer])) continue;
        for (int i = 0; i < per_layer; i++)
        ev.layer[layer].stubs.push_back(flood_track.stub(layer));
      end
      ev.shuffle_stubs();
    endfunction

    task load_wildcard(output int road);
      logic [71:0] words;
      for (int layer = 0; layer < LAYERS; layer++) words[12*layer+:12] = {2'd3, 10'($urandom)};
      do road = env.random_road(); while (env.road_taken.exists(road));
      env.road_taken[road] = 1;
      env.load('{pattern_beat(road, words, 1'b1)});
    endtask

    function tb_event tracks_event(tb_track pool[$], int count, int noise, int skew,
                                   int drop_percent = 0);
      tb_track chosen[$];
      tb_event ev;
      pick_some(pool, count, chosen);
      ev = env.make_event(next_id, chosen, noise, skew);
      if (drop_percent > 0) begin
        for (int layer = 0; layer < LAYERS; layer++) begin
          for (int i = ev.layer[layer].stubs.size() - 1; i >= 0; i--) begin
            if (($urandom % 100) < drop_percent) ev.layer[layer].stubs.delete(i);
          end
        end
      end
      next_id++;
      return ev;
    endfunction

    function tb_event empty_event(int skew);
      tb_track none[$];
      tb_event ev = env.make_event(next_id, none, 0, skew);
      next_id++;
      return ev;
    endfunction

    task write_midway(longint open, logic [11:0] address, logic [31:0] data);
      env.wait_until(open + MIDWAY);
      env.axil_write(address, data);
    endtask

    task start(int modules, int hot, int constant_style);
      env.setup(modules, hot, constant_style);
      next_id = 16'($urandom);
    endtask

    task readback_check(int target, int address);
      logic [95:0] expected;
      logic [31:0] status;
      logic [31:0] data[3];
      int polls = 0;
      if (!env.tables.readback(target, address, expected)) return;
      env.axil_write(REG_READBACK_ADDR, {4'd0, 4'(target), 24'(address)});
      do begin
        env.axil_read(REG_READBACK_STATUS, status);
        polls++;
      end while (!status[0] && polls < READBACK_LIMIT);
      if (!status[0]) begin
        env.fail($sformatf("readback of target %0d address 0x%06h never valid", target, address));
        return;
      end
      for (int i = 0; i < 3; i++) env.axil_read(REG_READBACK_DATA0 + 12'(4 * i), data[i]);
      env.compared++;
      if ({data[2], data[1], data[0]} !== expected) begin
        env.fail($sformatf(
                 "readback of target %0d address 0x%06h is 0x%024h, expected 0x%024h",
                 target,
                 address,
                 {
                   data[2], data[1], data[0]
                 },
                 expected
                 ));
      end
    endtask

    // ------------------------------------------------------------------------
    // MODEL SELF-TEST
    // ------------------------------------------------------------------------
    // Reference values from zlib and from hand arithmetic
    task model_selftest();
      logic [31:0] crc;
      stream_item item = new();
      regs_t snap = reset_regs(env.banks);
      longint expected_param[FIT_PARAMS] = '{1000, -4, 131071, -1};

      crc = crc_final(crc_update(CRC_INIT, 32'h0000_0005));
      check_value("CRC of one word", crc, 32'h169A_2F2E);
      crc = CRC_INIT;
      crc = crc_update(crc, 32'hABCD_1234);
      crc = crc_update(crc, 32'h1234_5678);
      crc = crc_update(crc, 32'h0000_0001);
      check_value("CRC of three words", crc_final(crc), 32'h7317_9FAA);
      crc = crc_update(CRC_INIT, 32'h0000_FFFF);
      for (int i = 0; i < 5; i++) crc = crc_update(crc, 32'h8000_0000 + i);
      crc = crc_update(crc, 32'd5);
      check_value("CRC of an event", crc_final(crc), 32'h04C3_B0F3);

      // Set 2: identity, rounding, saturation, offsets and the chi-square terms
      for (int row = 0; row < FIT_ROWS; row++) begin
        for (int group = 0; group < FIT_GROUPS; group++) env.tables.const_known[2][row][group] = 1;
        env.tables.offset[2][row] = 0;
        for (int j = 0; j < FIT_COORDS; j++) env.tables.coef[2][row][j] = 0;
      end
      env.tables.coef[2][0][0] = 4096;
      env.tables.coef[2][1][1] = -6144;
      env.tables.coef[2][2][0] = 131071;
      env.tables.coef[2][2][4] = 131071;
      env.tables.offset[2][3] = -2049;
      env.tables.offset[2][4] = 4096 * 100;
      env.tables.offset[2][5] = -4096 * 200;
      item.set = 2;
      item.present = 6'b111101;
      for (int layer = 0; layer < LAYERS; layer++) begin
        item.phi[layer] = layer == 0 ? 1000 : 65535;
        item.z[layer]   = layer == 0 ? 3 : 1023;
      end
      snap.chi2_cut = 50000;
      env.model.fit(item, snap);
      for (int k = 0; k < FIT_PARAMS; k++) begin
        check_value($sformatf("fit parameter %0d", k), item.param[k], expected_param[k]);
      end
      check_value("chi-square", item.chi2, 50000);
      check_value("pass at the cut", item.pass, 1);
      snap.chi2_cut = 49999;
      env.model.fit(item, snap);
      check_value("pass below the cut", item.pass, 0);

      // Superstrip of a stub: base 100, phi width 4, z width 8
      begin
        int ss;
        int phi;
        int z;
        bit ok = map_stub(
            map_entry(1, 200, 400, 100, 2, 3, 5, 7), stub_word(9, 213, 17, 0), ss, phi, z
        );
        check_value("stub in sector", ok, 1);
        check_value("superstrip", ss, 100 + ((13 >> 2) << 2 | (17 >> 3)));
        check_value("phi coordinate", phi, 5 * 1024 + 213);
        check_value("z coordinate", z, 7 * 32 + 17);
        ok =
            map_stub(map_entry(1, 200, 400, 100, 2, 3, 5, 7), stub_word(9, 401, 17, 0), ss, phi, z);
        check_value("strip past the window", ok, 0);
        ok = map_stub(map_entry(1, 0, 1023, 1000, 0, 7, 0, 0), stub_word(9, 30, 0, 0), ss, phi, z);
        check_value("superstrip past 1023", ok, 0);
      end
    endtask

    function void check_value(string what, longint got, longint expected);
      env.compared++;
      if (got != expected)
        env.fail($sformatf(
                 "%s is %0d (0x%0h), expected %0d (0x%0h)", what, got, got, expected, expected));
    endfunction

    // ------------------------------------------------------------------------
    // DIRECTED
    // ------------------------------------------------------------------------
    task one_track();
      tb_track tracks[$];
      int roads[$];
      tb_event ev;
      longint open;
      env.reset();
      repeat (2) @(posedge env.vif.clk);

      // Reset values
      env.expect_read(REG_CTRL, 32'd0, "reset");
      env.expect_read(REG_STATUS, 32'h20, "reset");
      env.expect_read(REG_MAJORITY, 32'd5, "reset");
      env.expect_read(REG_DEAD_LAYERS, 32'd0, "reset");
      env.expect_read(REG_BANK_ENABLE, (32'd1 << env.banks) - 1, "reset");
      env.expect_read(REG_CHI2_CUT, 32'h3FFFF, "reset");
      env.expect_read(REG_DUP_THRESHOLD, 32'd3, "reset");
      env.expect_read(REG_OUT_LATENCY, 32'd576, "reset");
      env.expect_read(REG_INPUT_DEADLINE, 32'd256, "reset");
      env.expect_read(REG_ENC_DEADLINE, 32'd420, "reset");
      env.expect_read(REG_COMB_DEADLINE, 32'd436, "reset");
      env.expect_read(REG_DUP_DEADLINE, 32'd446, "reset");
      env.expect_read(REG_LOADER_STATUS, 32'd0, "reset");
      env.expect_read(REG_READBACK_STATUS, 32'd0, "reset");
      env.expect_read(
          REG_BUILD, {
          4'd0, 12'(env.comb_cap), 4'($clog2(env.patterns_per_bank)), 4'(env.lanes), 8'(env.banks)},
          "build");
      env.expect_read(REG_VERSION, VERSION_VALUE, "reset");
      env.expect_read(REG_LAST_EVENT_ID, 32'd0, "reset");

      start(4, 0, 0);
      random_tracks(1, tracks);
      env.load_patterns(tracks, roads, 0);
      env.expect_read(REG_LOADER_STATUS, {16'(env.tables.beats_written), 16'd0}, "loader");
      env.set_run(1);
      env.expect_read(REG_STATUS, 32'h10, "run");
      ev   = tracks_event(tracks, 1, 0, 0);
      open = env.now + LEAD_IN;
      env.send(ev, open);
      env.wait_until(open + 10);
      env.expect_read(REG_LAST_EVENT_ID, {16'd0, ev.id}, "opening");
      env.drain();
    endtask

    task empty_between_full();
      tb_track tracks[$];
      int roads[$];
      longint open;
      start(8, 0, 0);
      random_tracks(40, tracks);
      env.load_patterns(tracks, roads, 20);
      env.set_run(1);
      open = env.now + LEAD_IN;
      env.send(tracks_event(tracks, 12, 20, 6), open);
      env.send(empty_event(6), open + PERIOD);
      env.send(tracks_event(tracks, 12, 20, 6), open + 2 * PERIOD);
      env.send(empty_event(0), open + 3 * PERIOD);
      env.drain();
    endtask

    task all_dont_care();
      tb_track tracks[$];
      int roads[$];
      int wildcard_road;
      tb_event ev;
      longint open;
      start(8, 0, 0);
      random_tracks(20, tracks);
      env.load_patterns(tracks, roads, 20);
      load_wildcard(wildcard_road);
      env.set_run(1);
      open = env.now + LEAD_IN;
      env.send(empty_event(4), open);
      env.send(tracks_event(tracks, 5, 10, 4), open + PERIOD);
      ev = tracks_event(tracks, 5, 10, 4);
      ev.layer[4].bad_crc = 1;
      env.send(ev, open + 2 * PERIOD);

      // At 6/6 an invalid layer leaves the wildcard_road short of the threshold
      write_midway(open + 2 * PERIOD, REG_MAJORITY, 32'd6);
      ev = empty_event(4);
      ev.layer[1].bad_crc = 1;
      env.send(ev, open + 3 * PERIOD);
      env.send(empty_event(4), open + 4 * PERIOD);
      write_midway(open + 4 * PERIOD, REG_MAJORITY, 32'd0);
      env.send(tracks_event(tracks, 2, 3, 4), open + 5 * PERIOD);
      env.drain();
    endtask

    task dead_layer();
      tb_track tracks[$];
      int roads[$];
      tb_event ev;
      longint open;
      start(8, 0, 0);
      random_tracks(30, tracks);
      env.load_patterns(tracks, roads, 10);
      env.axil_write(REG_DEAD_LAYERS, 32'b000100);
      env.axil_write(REG_MAJORITY, 32'd4);
      env.set_run(1);
      open = env.now + LEAD_IN;
      for (int i = 0; i < 5; i++) begin
        ev = tracks_event(tracks, 6, 8, 4, i == 0 ? 0 : 20);
        if (i != 3) ev.layer[2] = null;
        env.send(ev, open + i * PERIOD);
      end
      env.drain();
    endtask

    task alternating();
      tb_track tracks[$];
      int roads[$];
      tb_event ev;
      longint open;
      start(8, 0, 0);
      random_tracks(60, tracks);
      env.load_patterns(tracks, roads, 10);
      load_flood(300);
      env.axil_write(REG_DUP_THRESHOLD, 32'd0);
      env.set_run(1);
      open = env.now + LEAD_IN;
      for (int i = 0; i < 12; i++) begin
        if (i % 2 == 0) begin
          ev = tracks_event(tracks, 10, 15, 4);
          add_flood(ev, 6);

          // Overlong on layer 0, a crowded superstrip on layer 1
          while (ev.layer[0].stubs.size() < MAX_STUBS + 2 + i / 2) begin
            int ss;
            ev.layer[0].stubs.push_back(env.geometry.random_stub(0, ss));
          end
          for (int j = 0; j < 4; j++) ev.layer[1].stubs.push_back(flood_track.stub(1));
        end else begin
          ev = tracks_event(tracks, 1, 2, 4);
        end
        env.send(ev, open + i * PERIOD);
      end
      env.drain();
    endtask

    task lost_trailer();
      tb_track tracks[$];
      int roads[$];
      tb_event ev;
      longint open;
      start(8, 0, 0);
      random_tracks(20, tracks);
      env.load_patterns(tracks, roads, 10);
      env.set_run(1);
      open = env.now + LEAD_IN;

      // Closed by the next header
      env.send(tracks_event(tracks, 4, 5, 3), open);
      ev = empty_event(3);
      ev.layer[3].trailer_loss = 1;
      env.send(ev, open + PERIOD);
      env.send(tracks_event(tracks, 4, 5, 3), open + 2 * PERIOD);

      // Closed by the input deadline
      ev = empty_event(3);
      ev.layer[1].trailer_loss = 2;
      env.send(ev, open + 3 * PERIOD);
      env.send(tracks_event(tracks, 4, 5, 3), open + 3 * PERIOD + 400);
      ev = empty_event(3);
      ev.layer[0].trailer_loss = 1;
      env.send(ev, open + 4 * PERIOD + 400);
      env.send(tracks_event(tracks, 4, 5, 3), open + 4 * PERIOD + 800);
      env.drain();
    endtask

    task corrupt_id();
      tb_track tracks[$];
      int roads[$];
      tb_event ev;
      longint open;
      start(8, 0, 0);
      random_tracks(20, tracks);
      env.load_patterns(tracks, roads, 10);
      env.set_run(1);
      open = env.now + LEAD_IN;

      // First header after reset corrupted
      ev   = tracks_event(tracks, 3, 4, 0);
      ev.layer[0].id ^= 16'h0100;
      for (int layer = 1; layer < LAYERS; layer++) ev.skew[layer] = 2 + layer;
      env.send(ev, open);

      // Opening header of a later event corrupted
      env.send(tracks_event(tracks, 3, 4, 4), open + PERIOD);
      ev = tracks_event(tracks, 3, 4, 0);
      ev.layer[3].id ^= 16'h0400;
      for (int layer = 0; layer < LAYERS; layer++) ev.skew[layer] = layer == 3 ? 0 : 3 + layer;
      env.send(ev, open + 2 * PERIOD);

      // A later header of an event corrupted
      ev = tracks_event(tracks, 3, 4, 0);
      ev.layer[4].id ^= 16'h0040;
      ev.skew[4] = 5;
      env.send(ev, open + 3 * PERIOD);

      // A header corrupted into the next ID two cycles after the opening
      ev = tracks_event(tracks, 3, 4, 0);
      ev.layer[2].id = ev.id + 16'd1;
      ev.skew[2] = 2;
      env.send(ev, open + 4 * PERIOD);
      env.send(tracks_event(tracks, 3, 4, 4), open + 5 * PERIOD);
      env.send(tracks_event(tracks, 3, 4, 4), open + 6 * PERIOD);
      env.drain();
    endtask

    task resend_flush();
      tb_track tracks[$];
      int roads[$];
      tb_event ev;
      link_beat_t beats[$];
      longint open;
      longint finish;
      start(8, 0, 0);
      random_tracks(20, tracks);
      env.load_patterns(tracks, roads, 10);
      env.set_run(1);
      open = env.now + LEAD_IN;

      // Layer 2 sends its event again right after the trailer
      ev   = tracks_event(tracks, 3, 4, 2);
      env.send(ev, open);
      finish = ev.layer[2].build(open + ev.skew[2], beats);
      beats.delete();
      void'(ev.layer[2].build(finish + 2, beats));
      foreach (beats[i]) env.stub_queue[2].push_back(beats[i]);
      env.coverage.sample_error(ERR_RESEND, 2);
      env.send(tracks_event(tracks, 3, 4, 2), open + PERIOD);
      env.send(tracks_event(tracks, 3, 4, 2), open + 2 * PERIOD);
      env.drain();

      // Soft flush while layer 5 lags by 20 cycles
      open = env.now + LEAD_IN;
      ev = tracks_event(tracks, 3, 30, 0);
      ev.skew[5] = 20;
      env.send(ev, open);
      env.wait_until(open + 2);
      env.axil_write(REG_CTRL, (32'd1 << CTRL_RUN) | (32'd1 << CTRL_FLUSH));
      env.send(tracks_event(tracks, 3, 4, 2), open + PERIOD);
      env.send(tracks_event(tracks, 3, 4, 2), open + 2 * PERIOD);
      env.drain();
    endtask

    task load_in_flight();
      tb_track tracks[$];
      tb_track new_tracks[$];
      int roads[$];
      logic [127:0] beats[$];
      logic [31:0] status;
      longint open;
      start(8, 0, 0);
      random_tracks(30, tracks);
      env.load_patterns(tracks, roads, 10);
      env.set_run(1);

      open = env.now + LEAD_IN;
      for (int i = 0; i < 4; i++) env.send(tracks_event(tracks, 6, 8, 4), open + i * PERIOD);

      // New patterns on the same roads, new module positions, new constants
      random_tracks(30, new_tracks);
      foreach (roads[i]) beats.push_back(pattern_beat(roads[i], new_tracks[i].exact_words(), 1'b1));
      for (int layer = 0; layer < LAYERS; layer++) begin
        foreach (env.geometry.module_id[layer][i]) begin
          env.geometry.entry[layer][i][10:0] = 11'($urandom);
          beats.push_back(map_beat(
                          layer, env.geometry.module_id[layer][i], env.geometry.entry[layer][i]));
        end
      end
      env.constant_beats(beats, 1);
      env.wait_until(open + 3 * PERIOD + 40);
      env.set_run(0);
      env.timing_checks = 0;
      env.backpressure_percent = 30;
      fork
        env.load(beats);
        begin
          repeat (20) @(posedge env.vif.clk);
          env.axil_read(REG_STATUS, status);
          env.compared++;
          if (status[5:4] != 2'b00 || status[3:0] == 0) begin
            env.fail($sformatf("STATUS 0x%08h while events drain with run clear", status));
          end
          env.axil_read(REG_LOADER_STATUS, status);
          if (!status[1]) env.fail("loader not flagged as waiting for the pipeline");
        end
      join
      if (env.model.busy.size() > 0) env.fail("loader finished while events were busy");

      // Readback of a sample of every table
      for (int i = 0; i < 8; i++) begin
        int layer = $urandom % LAYERS;
        readback_check(TARGET_PATTERN, roads[$urandom%roads.size()]);
        readback_check(TARGET_MAP,
                       (layer << 12)
                       | env.geometry.module_id[layer][$urandom%env.geometry.module_id[layer].size()]);
        readback_check(TARGET_HOT, (layer << 12) | ($urandom % HOT_WORDS));
        readback_check(
            TARGET_CONST,
            (($urandom % FIT_SETS) << 6) | (($urandom % FIT_ROWS) << 2) | ($urandom % FIT_GROUPS));
      end

      env.set_run(1);
      env.backpressure_percent = 0;
      open = env.now + LEAD_IN;
      for (int i = 0; i < 3; i++) env.send(tracks_event(new_tracks, 6, 8, 4), open + i * PERIOD);
      env.drain();
    endtask

    task threshold_switch();
      tb_track tracks[$];
      int roads[$];
      longint open;
      logic [11:0] address[6] = '{
          REG_MAJORITY,
          REG_MAJORITY,
          REG_CHI2_CUT,
          REG_DUP_THRESHOLD,
          REG_BANK_ENABLE,
          REG_MAJORITY
      };
      logic [31:0] value[6] = '{32'd6, 32'd4, 32'd150000, 32'd1, 32'd1, 32'd5};
      start(8, 0, 0);
      random_tracks(30, tracks);
      env.load_patterns(tracks, roads, 10);
      env.set_run(1);
      open = env.now + LEAD_IN;
      for (int i = 0; i < 7; i++) begin
        env.send(tracks_event(tracks, 6, 6, 4, 12), open + i * PERIOD);
        if (i < 6) write_midway(open + i * PERIOD, address[i], value[i]);
      end
      env.drain();
    endtask

    // ------------------------------------------------------------------------
    // CONSTRAINED RANDOM
    // ------------------------------------------------------------------------
    function void inject(tb_event ev, error_e error, int layer);
      link_event link = ev.layer[layer];
      int ss;
      if (link == null) return;
      ev.error[layer] = error;
      case (error)
        ERR_BAD_CRC: link.bad_crc = 1;
        ERR_WRONG_COUNT: link.wrong_count = 1;
        ERR_MISSING_TRAILER: link.trailer_loss = 1 + $urandom % 2;
        ERR_DUP_HEADER: link.dup_header = 1;
        ERR_CORRUPT_ID: link.id ^= 16'd1 << ($urandom % ID_W);
        ERR_OVERLONG: begin
          while (link.stubs.size() < MAX_STUBS + 1 + $urandom % 6) begin
            link.stubs.push_back(env.geometry.random_stub(layer, ss));
          end
        end
        ERR_BAD_BEAT: link.bad_beat = bad_beat_e'(1 + $urandom % 5);
        ERR_OUTSIDE: link.outside_beats = 1 + $urandom % 3;
        ERR_SILENT: ev.layer[layer] = null;
        ERR_HOT: begin
          for (int tries = 0; tries < 200; tries++) begin
            logic [31:0] word = env.geometry.random_stub(layer, ss);
            if (env.hot(layer, ss)) begin
              link.stubs.push_back(word);
              break;
            end
          end
        end
        ERR_DUP_STUB: begin
          if (link.stubs.size() == 0) link.stubs.push_back(env.geometry.random_stub(layer, ss));
          link.stubs.push_back(link.stubs[$urandom%link.stubs.size()]);
        end
        ERR_SECTOR: begin
          link.stubs.push_back(env.geometry.sector_stub(layer));
          link.stubs.push_back(env.geometry.sector_stub(layer));
        end
        default: ;
      endcase
    endfunction

    task random_stream(int events, int error_percent, bit backpressure_phase);
      tb_track tracks[$];
      int roads[$];
      int wildcard_road;
      event_knobs knobs = new();
      longint open;
      int dead = -1;
      bit errors = error_percent > 0;
      start(errors ? 12 : 16, 2, 0);
      random_tracks(env.banks > 2 ? 150 : 200, tracks);
      env.load_patterns(tracks, roads, 15);
      load_flood(env.banks > 2 ? 300 : 40);
      load_wildcard(wildcard_road);
      env.axil_write(REG_CHI2_CUT, 32'(60000 + $urandom % 202144));
      env.axil_write(REG_DUP_THRESHOLD, 32'($urandom % 5));
      if ($urandom % 2) next_id = 16'hFFF0 + 16'($urandom % 8);
      env.set_run(1);
      env.check_counters_at_end = errors;
      knobs.error_percent = error_percent;
      open = env.now + LEAD_IN;
      for (int i = 0; i < events; i++) begin
        tb_event ev;
        logic [15:0] jump;
        if (!knobs.randomize()) env.fail("knobs did not randomize");
        if (errors) knobs.noise = knobs.noise > 12 ? 12 : knobs.noise;
        if (knobs.error == ERR_ID_JUMP) next_id += 16'(2 + $urandom % 1000);
        ev = tracks_event(tracks, knobs.tracks, knobs.noise, knobs.skew, knobs.drop_percent);
        if (knobs.flood || (env.banks > 2 && i % 3 == 2)) add_flood(ev, 4 + $urandom % 4);
        if (knobs.gaps && !errors) begin
          for (int layer = 0; layer < LAYERS; layer++) begin
            if (ev.layer[layer].stubs.size() < 60) begin
              ev.layer[layer].gap_percent = 10;
              ev.layer[layer].max_gap = 3;
            end
          end
        end
        if (knobs.error == ERR_ID_JUMP) begin
          for (int layer = 0; layer < LAYERS; layer++) ev.error[layer] = ERR_ID_JUMP;
        end else if (knobs.error != ERR_NONE && knobs.error != ERR_RESEND) begin
          inject(ev, knobs.error, knobs.error_layer);
          if (knobs.second_error) begin
            error_e other = error_e'(ERR_BAD_CRC + $urandom % (ERR_SECTOR - ERR_BAD_CRC + 1));
            if (other != ERR_ID_JUMP) inject(ev, other, (knobs.error_layer + 1) % LAYERS);
          end
        end
        // A duplicated header directly followed by the count beat
        if (errors && i == 1) begin
          ev.layer[5].stubs.delete();
          ev.layer[5].dup_header = 1;
          ev.error[5] = ERR_DUP_HEADER;
        end
        if (dead >= 0) begin
          ev.error[dead] = ERR_DEAD;
          if ($urandom % 2) ev.layer[dead] = null;
        end
        env.send(ev, open + i * PERIOD);
        if (knobs.error == ERR_RESEND && ev.layer[knobs.error_layer] != null) begin
          link_beat_t beats[$];
          int layer = knobs.error_layer;
          longint finish = env.stub_queue[layer][$].cycle;
          void'(ev.layer[layer].build(finish + 1 + $urandom % 4, beats));
          foreach (beats[b]) env.stub_queue[layer].push_back(beats[b]);
          env.coverage.sample_error(ERR_RESEND, layer);
        end

        // Register changes between events
        if (errors && i == events / 2) begin
          dead = $urandom % LAYERS;
          write_midway(open + i * PERIOD, REG_DEAD_LAYERS, 32'd1 << dead);
        end else if (errors && i == events / 2 + 5) begin
          dead = -1;
          write_midway(open + i * PERIOD, REG_DEAD_LAYERS, 32'd0);
        end else if (($urandom % 100) < 15 && i < events - 1) begin
          case ($urandom % 3)
            0: write_midway(open + i * PERIOD, REG_MAJORITY, 32'(4 + $urandom % 3));
            1: write_midway(open + i * PERIOD, REG_DUP_THRESHOLD, 32'($urandom % 5));
            default: write_midway(open + i * PERIOD, REG_CHI2_CUT, 32'(20000 + $urandom % 242144));
          endcase
        end
        env.wait_until(open + i * PERIOD + MIDWAY);

        // Second half under backpressure, with the late bit checked against the port
        if (backpressure_phase && i == events * 2 / 3) begin
          env.drain(10);
          env.timing_checks = 0;
          env.backpressure_percent = 25;
          open = env.now + LEAD_IN - (i + 1) * PERIOD;
        end
      end
      env.drain();
      if (env.check_counters_at_end) env.check_counters();
    endtask
  endclass

endpackage
