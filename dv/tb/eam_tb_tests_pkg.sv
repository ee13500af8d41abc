// Directed and constrained-random top-level tests, selected by name.
package eam_tb_tests_pkg;
  import eam_tb_pkg::*;
  import eam_tb_model_pkg::*;
  import eam_tb_env_pkg::*;
  import eam_tb_probe_pkg::*;

  localparam int PERIOD = EVENT_PERIOD;
  localparam int MIDWAY = 72;
  localparam int LEAD_IN = 20;

  // Lowered deadlines that fall while a flood event is in the stage (roads leave from about
  // 70 to 200 cycles after the opening, combinations from 100 to 230)
  localparam int ENC_LOW = 80;
  localparam int COMB_LOW = 165;
  localparam int DUP_LOW = 115;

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
        "top_caps_stream": caps_stream(10);
        "top_caps_large": caps_stream(4);
        "top_comb_heavy_light": comb_heavy_light(8);
        "top_full_over_left_out": full_over_left_out(8);
        "top_latency_change": latency_change();
        "top_latency_short": latency_short();
        "top_reset": reset_in_traffic();
        "top_soft_flush": soft_flush();
        "top_deadlines": deadlines();
        "top_backpressure": backpressure();
        "top_fifo_overflow": fifo_overflow();
        "top_dead_silent": dead_and_silent();
        "top_physics": physics();
        "top_error_sweep": error_sweep();
        "top_fast_frames_no_trailer": fast_frames_no_trailer(24);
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

    // A module ID of the layer that the geometry does not use
    function int free_module(int layer);
      int id;
      bit used;
      do begin
        id   = $urandom % MODULES;
        used = 0;
        foreach (env.geometry.module_id[layer][i])
        if (env.geometry.module_id[layer][i] == id) used = 1;
      end while (used);
      return id;
    endfunction

    // One free module per layer whose superstrip is its strip, at a random place in the sector
    function void free_modules(output int ids[LAYERS], ref logic [127:0] beats[$]);
      for (int layer = 0; layer < LAYERS; layer++) begin
        ids[layer] = free_module(layer);
        beats.push_back(
            map_beat(layer, ids[layer], map_entry(1, 0, 1023, 0, 0, 5, $urandom % 64, $urandom % 32)
            ));
      end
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

    task readback_check(int target, int address, logic [95:0] care = '1);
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
      if (({data[2], data[1], data[0]} & care) !== (expected & care)) begin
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

      // Same rows as a five-parameter set: row 4 leaves the chi-square for parameter 4, and
      // only the five-parameter cut applies
      env.tables.five_param[2] = 1;
      env.tables.offset[2][6] = 4096 * 3;
      snap.chi2_cut = 0;
      snap.chi2_cut_5p = 40009;
      env.model.fit(item, snap);
      check_value("five-parameter kind", item.five_param, 1);
      check_value("parameter 4", item.param4, 100);
      check_value("five-parameter chi-square", item.chi2, 40009);
      check_value("pass at the five-parameter cut", item.pass, 1);
      snap.chi2_cut_5p = 40008;
      env.model.fit(item, snap);
      check_value("pass below the five-parameter cut", item.pass, 0);
      env.tables.five_param[2] = 0;

      // Both record formats of one track: road 0x2C5A, index 15, set 3
      begin
        stream_item kept[$];
        logic [63:0] records[$];
        item = new();
        item.road = 'h2C5A;
        item.index = 15;
        item.set = 3;
        item.param = '{1, -1, 131071, -131072};
        item.chi2 = CHI2_MAX;
        item.param4 = -2;
        kept.push_back(item);
        item.five_param = 1;
        env.model.make_records(kept, records);
        check_value("five-parameter record, first beat", records[0], 64'hFEDF_FFFF_FFFC_0001);
        check_value("five-parameter record, second beat", records[1], 64'h16BF_FFEF_FFFE_0000);
        item.five_param = 0;
        env.model.make_records(kept, records);
        check_value("four-parameter record, first beat", records[0], 64'h001F_FFFF_FFFC_0001);
        check_value("four-parameter record, second beat", records[1], 64'h00FE_C5AF_FFFE_0000);
      end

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
      env.expect_read(REG_ENC_DEADLINE, 32'd384, "reset");
      env.expect_read(REG_COMB_DEADLINE, 32'd416, "reset");
      env.expect_read(REG_DUP_DEADLINE, 32'd432, "reset");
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
        if (errors && i == 1 && ev.layer[5] != null) begin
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
    // ------------------------------------------------------------------------
    // CAPS AND COMB LOAD
    // ------------------------------------------------------------------------
    // Every event at every cap: 128 stubs per layer, a road flood, a crowded superstrip
    // MAX_STUBS stubs a layer (and layer_0_extra more on layer 0), with ten distinct words in
    // the flood superstrip, so the ninth and tenth are capped
    function tb_event capped_event(tb_track tracks[$], int layer_0_extra);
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
        while (ev.layer[layer].stubs.size() < MAX_STUBS + (layer == 0 ? layer_0_extra : 0)) begin
          int ss;
          ev.layer[layer].stubs.push_back(env.geometry.random_stub(layer, ss));
        end
      end
      ev.shuffle_stubs();
      return ev;
    endfunction

    task caps_stream(int events);
      tb_track tracks[$];
      int roads[$];
      longint open;
      int first;
      int capped = 0;
      start(16, 0, 0);
      random_tracks(60, tracks);
      env.load_patterns(tracks, roads, 10);
      load_flood(300);
      env.axil_write(REG_DUP_THRESHOLD, 32'd0);
      env.set_run(1);
      first = env.model.serial;
      open  = env.now + LEAD_IN;
      for (int i = 0; i < events; i++) begin
        env.send(capped_event(tracks, 0), open + i * PERIOD);
        env.wait_until(open + i * PERIOD + MIDWAY);
      end
      env.drain();

      // Stimulus check: the model must see every cap in every event
      foreach (env.model.all_events[k]) begin
        ref_event ev = env.model.all_events[k];
        if (ev.serial < first) continue;
        if (ev.flags_set > ROAD_CAP && ev.status[ST_SS_CAP] && ev.status[ST_ROAD_COMB_CAP]
            && ev.status[ST_COMB_CAP] && ev.status[ST_TRACK_CAP]) begin
          capped++;
        end else begin
          env.fail(
              $sformatf(
              "%s: stimulus missed a cap (flags %0d status %b)", ev.name(), ev.flags_set, ev.status
              ));
        end
      end
      check_value("events at every cap", capped, events);
    endtask

    // Heavy and light roads at 6/6, both cases of the comb review, in one stream
    task comb_heavy_light(int events);
      localparam int HEAVY_A_SS = 100;
      localparam int OTHER_A_SS = 110;
      localparam int LIGHT_A_SS = 120;
      localparam int LIGHT_A_KINDS = 6;
      localparam int SINGLE_B_SS = 200;
      localparam int SINGLE_B_KINDS = 8;
      localparam int HEAVY_B_SS = 210;
      localparam int OTHER_B_SS = 220;
      localparam int HEAVY_A_LAYER = 0;
      localparam int HEAVY_B_LAYER = 3;
      int groups = env.comb_cap / (ROAD_COMB_CAP + LIGHT_A_KINDS);
      int heavy_b = env.comb_cap / (2 * ROAD_COMB_CAP) + 1;
      int single_b = env.comb_cap - 1 - ROAD_COMB_CAP * heavy_b;
      int base_b = env.patterns_per_bank - 100;
      int module_id[LAYERS];
      logic [127:0] beats[$];
      logic [71:0] heavy_a;
      logic [71:0] heavy_b_words;
      logic [71:0] light_a[LIGHT_A_KINDS];
      logic [71:0] single_b_words[SINGLE_B_KINDS];
      longint open;
      int first;
      start(8, 0, 0);

      free_modules(module_id, beats);

      // Patterns
      for (int layer = 0; layer < LAYERS; layer++) begin
        heavy_a[12*layer+:12] = layer == HEAVY_A_LAYER ? {2'd1, 10'(HEAVY_A_SS)} :
            {2'd0, 10'(OTHER_A_SS)};
        heavy_b_words[12*layer+:12] = layer == HEAVY_B_LAYER ? {2'd1, 10'(HEAVY_B_SS)} :
            {2'd0, 10'(OTHER_B_SS)};
        for (int j = 0; j < LIGHT_A_KINDS; j++)
        light_a[j][12*layer+:12] = {2'd0, 10'(LIGHT_A_SS + j)};
        for (int j = 0; j < SINGLE_B_KINDS; j++) begin
          single_b_words[j][12*layer+:12] = {2'd0, 10'(SINGLE_B_SS + j)};
        end
      end
      for (int g = 0; g < groups; g++) begin
        beats.push_back(pattern_beat(7 * g, heavy_a, 1'b1));
        for (int j = 0; j < LIGHT_A_KINDS; j++) begin
          beats.push_back(pattern_beat(7 * g + 1 + j, light_a[j], 1'b1));
        end
      end
      for (int i = 0; i < single_b; i++) begin
        beats.push_back(pattern_beat(base_b + i, single_b_words[i%SINGLE_B_KINDS], 1'b1));
      end
      for (int h = 0; h < heavy_b; h++) begin
        beats.push_back(pattern_beat(base_b + single_b + h, heavy_b_words, 1'b1));
      end
      env.load(beats);
      env.axil_write(REG_MAJORITY, 32'd6);
      env.set_run(1);

      first = env.model.serial;
      open  = env.now + LEAD_IN;
      for (int i = 0; i < events; i++) begin
        tb_event ev = new(next_id++);
        bit case_b = i % 2 == 1;
        int heavy_layer = case_b ? HEAVY_B_LAYER : HEAVY_A_LAYER;
        int heavy_ss = case_b ? HEAVY_B_SS : HEAVY_A_SS;
        for (int layer = 0; layer < LAYERS; layer++) begin
          logic [31:0] stubs[$];
          if (layer == heavy_layer) begin
            for (int pair = 0; pair < 2; pair++) begin
              for (int z = 0; z < SS_CAP; z++) begin
                stubs.push_back(stub_word(module_id[layer], heavy_ss + pair, z, $urandom % 32));
              end
            end
          end else begin
            stubs.push_back(
                stub_word(
                module_id[layer], case_b ? OTHER_B_SS : OTHER_A_SS, $urandom % 32, $urandom % 32));
          end
          for (int j = 0; j < (case_b ? SINGLE_B_KINDS : LIGHT_A_KINDS); j++) begin
            stubs.push_back(stub_word(
                            module_id[layer],
                            (case_b ? SINGLE_B_SS : LIGHT_A_SS) + j,
                            $urandom % 32,
                            $urandom % 32
                            ));
          end
          ev.layer[layer].stubs = stubs;
          ev.skew[layer] = $urandom % 4;
        end
        ev.shuffle_stubs();
        env.send(ev, open + i * PERIOD);
        env.wait_until(open + i * PERIOD + MIDWAY);
      end
      env.drain();

      // Stimulus check: the roads and combinations of the review cases
      foreach (env.model.all_events[k]) begin
        ref_event ev = env.model.all_events[k];
        bit case_b = (ev.serial - first) % 2 == 1;
        if (ev.serial < first) continue;
        check_value($sformatf("roads of %s", ev.name()), ev.roads.size(),
                    case_b ? single_b + heavy_b : 7 * groups);
        check_value($sformatf("combinations of %s", ev.name()), ev.granted,
                    case_b ? env.comb_cap - 1 : (ROAD_COMB_CAP + LIGHT_A_KINDS) * groups);
      end
    endtask

    // ------------------------------------------------------------------------
    // LEFT-OUT RULE
    // ------------------------------------------------------------------------
    // Chi-square rows of a few hundred units, so a cut can split the tracks
    function void mild_constants(ref logic [127:0] beats[$]);
      for (int set = 0; set < FIT_SETS; set++) begin
        for (int row = 0; row < FIT_ROWS; row++) begin
          for (int group = 0; group < FIT_GROUPS; group++) begin
            logic [95:0] data = '0;
            if (group == FIT_GROUPS - 1) begin
              longint offset = row < FIT_PARAMS ? longint'($signed(
                  $urandom
              )) <<< 3 : longint'($urandom % 400_001) - 200_000;
              data[35:0] = 36'(offset);
            end else begin
              for (int i = 0; i < GROUP_COEFS; i++) begin
                longint coef = row < FIT_PARAMS ? longint'($urandom % 8193) - 4096 :
                    longint'($urandom % 3) - 1;
                data[18*i+:18] = 18'(coef);
              end
            end
            beats.push_back(const_beat(set, row, group, data));
          end
        end
      end
    endfunction

    function longint full_chi2(tb_track track);
      stream_item item = new();
      item.set = 0;
      item.present = '1;
      for (int layer = 0; layer < LAYERS; layer++) begin
        int ss;
        int phi;
        int z;
        logic [31:0] word = track.stub(layer);
        void'(map_stub(
            env.tables.module_map[layer*MODULES+track.module_id[layer]], word, ss, phi, z
        ));
        item.phi[layer] = phi;
        item.z[layer]   = z;
      end
      env.model.fit(item, env.model.regs);
      return item.chi2;
    endfunction

    task full_over_left_out(int events);
      tb_track tracks[$];
      int roads[$];
      logic [127:0] beats[$];
      longint chi2[$];
      longint cut;
      longint open;
      int first;
      int full_kept = 0;
      int left_out_kept = 0;
      start(8, 0, 0);

      // Tracks apart on every layer, so each has one stub per layer in its road
      while (tracks.size() < 24) begin
        tb_track track = env.geometry.random_track();
        bit clash = 0;
        foreach (tracks[i]) begin
          for (int layer = 0; layer < LAYERS; layer++) begin
            if (tracks[i].ss[layer] == track.ss[layer]) clash = 1;
          end
        end
        if (!clash) tracks.push_back(track);
      end
      env.load_patterns(tracks, roads, 0);
      mild_constants(beats);
      env.load(beats);

      // Cut at the median full-track chi-square
      foreach (tracks[i]) chi2.push_back(full_chi2(tracks[i]));
      chi2.sort();
      cut = chi2[chi2.size()/2];
      env.axil_write(REG_CHI2_CUT, 32'(cut));
      env.axil_write(REG_DUP_THRESHOLD, 32'd5);
      env.set_run(1);

      first = env.model.serial;
      open  = env.now + LEAD_IN;
      for (int i = 0; i < events; i++) begin
        tb_track pool  [$] = tracks;
        tb_track chosen[$];
        pool.shuffle();
        for (int t = 0; t < 6; t++) chosen.push_back(pool[t]);
        env.send(env.make_event(next_id++, chosen, 0, 4), open + i * PERIOD);
        if (i == events / 2 - 1) write_midway(open + i * PERIOD, REG_DUP_THRESHOLD, 32'd3);
        else env.wait_until(open + i * PERIOD + MIDWAY);
      end
      env.drain();

      // A left-out record of a road whose full track passed breaks the rule
      foreach (env.model.all_events[k]) begin
        ref_event ev = env.model.all_events[k];
        bit full_passed[int];
        if (ev.serial < first) continue;
        foreach (ev.combs[c])
        if (!ev.combs[c].left_out && ev.combs[c].pass) full_passed[ev.combs[c].road] = 1;
        for (int r = 1; r < ev.seen_records.size(); r += 2) begin
          int road = int'(ev.seen_records[r][49:36]);
          int set = int'(ev.seen_records[r][56:54]);
          if (set == 0) full_kept++;
          else left_out_kept++;
          if (set != 0 && full_passed.exists(road)) begin
            env.fail($sformatf(
                     "%s: road %0d sent its left-out fit with set %0d, its full fit passed",
                     ev.name(),
                     road,
                     set
                     ));
          end
        end
      end
      $display("full tracks kept %0d, left-out tracks kept %0d, cut %0d", full_kept, left_out_kept,
               cut);
      if (full_kept == 0 || left_out_kept == 0)
        env.fail("stimulus did not keep both kinds of track");
    endtask

    // ------------------------------------------------------------------------
    // OUTPUT LATENCY
    // ------------------------------------------------------------------------
    // Only the first event after the lower latency falls due before its predecessor
    task latency_change();
      localparam int EVENTS = 10;
      localparam int LOWER_AFTER = 3;
      localparam int RAISE_AFTER = 7;
      tb_track tracks[$];
      int roads[$];
      longint open;
      int first;
      start(8, 0, 0);
      random_tracks(30, tracks);
      env.load_patterns(tracks, roads, 10);
      env.set_run(1);
      env.timing_checks = 0;
      first = env.model.serial;
      open = env.now + LEAD_IN;
      for (int i = 0; i < EVENTS; i++) begin
        env.send(tracks_event(tracks, 3, 4, 4), open + i * PERIOD);
        if (i == LOWER_AFTER) write_midway(open + i * PERIOD, REG_OUT_LATENCY, 32'd400);
        else if (i == RAISE_AFTER) write_midway(open + i * PERIOD, REG_OUT_LATENCY, 32'd576);
        else env.wait_until(open + i * PERIOD + MIDWAY);
      end
      env.drain();

      foreach (env.model.all_events[k]) begin
        ref_event ev = env.model.all_events[k];
        int index = ev.serial - first;
        if (index < 0) continue;
        check_value($sformatf("latency of %s", ev.name()), ev.snap.out_latency,
                    index > LOWER_AFTER && index <= RAISE_AFTER ? 400 : 576);
        if (index == LOWER_AFTER + 1) begin
          check_value($sformatf("late bit of %s", ev.name()), ev.late_seen, 1);
          if (ev.presented <= env.model.all_events[k-1].presented) begin
            env.fail($sformatf(
                     "%s: trailer at %0d, not after its predecessor", ev.name(), ev.presented));
          end
        end else begin
          check_value($sformatf("late bit of %s", ev.name()), ev.late_seen, 0);
          check_value($sformatf("trailer cycle of %s", ev.name()), ev.presented, ev.due());
        end
      end
    endtask

    // An output latency far below the time through the block brings every due cycle ahead of
    // dup's end, so each event drops its records and its trailer waits for that end
    task latency_short();
      localparam int EVENTS = 6;
      localparam logic [31:0] SHORT_LATENCY = 32'd32;
      tb_track tracks[$];
      int roads[$];
      longint open;
      int waited;
      start(8, 0, 0);
      random_tracks(30, tracks);
      env.load_patterns(tracks, roads, 10);
      env.axil_write(REG_OUT_LATENCY, SHORT_LATENCY);
      env.set_run(1);
      env.timing_checks = 0;
      waited = env.trailers_after_dup;
      open = env.now + LEAD_IN;
      for (int i = 0; i < EVENTS; i++) env.send(tracks_event(tracks, 3, 4, 4), open + i * PERIOD);
      env.drain();
      if (env.trailers_after_dup - waited != EVENTS) begin
        env.fail($sformatf(
                 "stimulus: %0d of %0d trailers waited for dup's end",
                 env.trailers_after_dup - waited,
                 EVENTS
                 ));
      end
      if (env.out_cuts == 0) env.fail("stimulus: no record was dropped");
    endtask

    // ------------------------------------------------------------------------
    // RESET AND FLUSH
    // ------------------------------------------------------------------------
    // AXI4-Lite write and read presented together in the current cycle
    task write_and_read(logic [11:0] write_address, logic [31:0] write_data,
                        logic [11:0] read_address, output logic [31:0] read_data);
      bit aw_done;
      bit w_done;
      bit ar_done;
      bit b_done = 0;
      bit r_done = 0;
      int cycles = 0;
      env.axil_busy = 1;
      @(negedge env.vif.clk);
      env.open_write(write_address, write_data);
      env.vif.axil_awaddr  = write_address;
      env.vif.axil_wdata   = write_data;
      env.vif.axil_wstrb   = 4'hF;
      env.vif.axil_araddr  = read_address;
      env.vif.axil_awvalid = 1'b1;
      env.vif.axil_wvalid  = 1'b1;
      env.vif.axil_arvalid = 1'b1;
      env.vif.axil_bready  = 1'b1;
      env.vif.axil_rready  = 1'b1;
      @(posedge env.vif.clk);

      // First cycle after reset: every port must take its transfer
      aw_done = env.vif.axil_awready === 1'b1;
      w_done  = env.vif.axil_wready === 1'b1;
      ar_done = env.vif.axil_arready === 1'b1;
      check_value("AWREADY in the first cycle", aw_done, 1);
      check_value("WREADY in the first cycle", w_done, 1);
      check_value("ARREADY in the first cycle", ar_done, 1);
      check_value("loader beat in the first cycle", env.vif.ld_tvalid && env.vif.ld_tready === 1'b1,
                  1);
      check_value("stub TREADY in the first cycle", env.vif.stub_tready === {LAYERS{1'b1}}, 1);
      while (!(b_done && r_done)) begin
        @(negedge env.vif.clk);
        if (aw_done) env.vif.axil_awvalid = 1'b0;
        if (w_done) env.vif.axil_wvalid = 1'b0;
        if (ar_done) env.vif.axil_arvalid = 1'b0;
        @(posedge env.vif.clk);
        if (env.vif.axil_awvalid && env.vif.axil_awready) aw_done = 1;
        if (env.vif.axil_wvalid && env.vif.axil_wready) w_done = 1;
        if (env.vif.axil_arvalid && env.vif.axil_arready) ar_done = 1;
        if (env.vif.axil_bvalid === 1'b1) b_done = 1;
        if (env.vif.axil_rvalid === 1'b1 && !r_done) begin
          read_data = env.vif.axil_rdata;
          r_done = 1;
        end
        if (++cycles > HANDSHAKE_LIMIT) begin
          env.fail("write and read after reset not answered");
          break;
        end
      end
      @(negedge env.vif.clk);
      env.close_write();
      env.vif.axil_bready = 1'b0;
      env.vif.axil_rready = 1'b0;
      env.axil_busy = 0;
    endtask

    task reset_in_traffic();
      localparam int RESET_LENGTH = 16;
      localparam int LATE_HEADER = 12;
      localparam logic [31:0] NEW_CUT = 32'd150000;
      tb_track tracks[$];
      tb_track chosen[$];
      int roads[$];
      logic [127:0] beats[$];
      logic [31:0] value;
      tb_event ev;
      longint open;
      int first;
      int keep;
      start(8, 2, 0);
      random_tracks(30, tracks);
      env.load_patterns(tracks, roads, 10);
      env.axil_write(REG_DUP_THRESHOLD, 32'd2);
      env.axil_write(REG_CHI2_CUT, 32'd200000);
      env.set_run(1);

      // The road loaded in the first cycle after reset has no hot layer
      keep = 0;
      foreach (tracks[i]) begin
        bit clear = 1;
        for (int layer = 0; layer < LAYERS; layer++)
        if (env.hot(layer, tracks[i].ss[layer])) clear = 0;
        if (clear) begin
          keep = i;
          break;
        end
      end

      // Four events in flight, stubs of the fourth on four links and its header held on two
      open = env.now + LEAD_IN;
      for (int i = 0; i < 3; i++) env.send(tracks_event(tracks, 5, 10, 4), open + i * PERIOD);
      ev = tracks_event(tracks, 5, 30, 0);
      ev.skew[4] = LATE_HEADER;
      ev.skew[5] = LATE_HEADER;
      env.send(ev, open + 3 * PERIOD);
      env.wait_until(open + 3 * PERIOD + 3);
      if (env.model.busy.size() < 3) begin
        env.fail($sformatf("stimulus: %0d events busy as reset starts", env.model.busy.size()));
      end
      env.reset_in_traffic(RESET_LENGTH);

      // First cycle: a held header, a loader beat with run clear, a write and a read
      env.loader_queue.push_back(pattern_beat(
                                 roads[keep], env.tables.pattern[roads[keep]][71:0], 1'b1));
      write_and_read(REG_CHI2_CUT, NEW_CUT, REG_DUP_THRESHOLD, value);
      check_value("DUP_THRESHOLD after reset", value, 3);
      env.wait_inputs();
      repeat (4) @(posedge env.vif.clk);
      check_value("refused events after reset", env.model.event_counter[EC_REFUSED], 1);

      // Tables kept: one loaded pattern on old maps, masks and constants
      env.set_run(1);
      chosen = '{tracks[keep], tracks[(keep+1)%tracks.size()], tracks[(keep+2)%tracks.size()]};
      first  = env.model.serial;
      open   = env.now + LEAD_IN;
      env.send(env.make_event(next_id++, chosen, 8, 4), open);
      env.drain();
      foreach (env.model.all_events[k]) begin
        if (env.model.all_events[k].serial == first) begin
          check_value("roads of the event after reset", env.model.all_events[k].roads.size(), 1);
        end
      end

      // Pattern words kept with their loaded bits cleared, other tables whole
      env.set_run(0);
      for (int i = 0; i < 4; i++) begin
        if (i != keep) readback_check(TARGET_PATTERN, roads[i], {24'd0, {72{1'b1}}});
      end
      for (int layer = 0; layer < LAYERS; layer++) begin
        readback_check(TARGET_MAP, (layer << 12) | env.geometry.module_id[layer][0]);
        readback_check(TARGET_HOT, (layer << 12) | ($urandom % HOT_WORDS));
      end
      readback_check(TARGET_CONST, (($urandom % FIT_SETS) << 6) | (($urandom % FIT_ROWS) << 2));
      readback_check(TARGET_CONST, (($urandom % FIT_SETS) << 6) | (($urandom % FIT_ROWS) << 2) | 3);

      // Loaded bits again, then a stream
      beats.delete();
      for (int i = 0; i < roads.size(); i++) begin
        if (i != keep)
          beats.push_back(pattern_beat(roads[i], env.tables.pattern[roads[i]][71:0], 1'b1));
      end
      env.load(beats);
      env.set_run(1);
      open = env.now + LEAD_IN;
      for (int i = 0; i < 5; i++) env.send(tracks_event(tracks, 5, 10, 4), open + i * PERIOD);
      env.drain();
      env.check_counters();
    endtask

    task soft_flush();
      localparam int EVENTS = 14;
      localparam int FIRST_FLUSH = 5;
      localparam int SECOND_FLUSH = 9;
      tb_track tracks[$];
      int roads[$];
      longint open;
      int first;
      int flushed = 0;
      int after = 0;
      start(16, 0, 0);
      random_tracks(60, tracks);
      env.load_patterns(tracks, roads, 10);
      env.axil_write(REG_CHI2_CUT, 32'd200000);
      env.axil_write(REG_DUP_THRESHOLD, 32'd2);
      env.set_run(1);
      first = env.model.serial;
      open  = env.now + LEAD_IN;
      for (int i = 0; i < EVENTS; i++) begin
        tb_event ev = tracks_event(tracks, 4, 10, 4);
        int fill = i == FIRST_FLUSH ? MAX_STUBS : i == SECOND_FLUSH ? 40 : 0;
        for (int layer = 0; layer < LAYERS; layer++) begin
          while (ev.layer[layer].stubs.size() < fill) begin
            int ss;
            ev.layer[layer].stubs.push_back(env.geometry.random_stub(layer, ss));
          end
        end

        // A late layer whose header comes after the second flush
        if (i == SECOND_FLUSH) ev.skew[5] = 50;
        env.send(ev, open + i * PERIOD);

        // Flushes with layers inside events, away from openings and output starts
        if (i == FIRST_FLUSH) begin
          env.wait_until(open + i * PERIOD + 100);
          env.axil_write(REG_CTRL, (32'd1 << CTRL_RUN) | (32'd1 << CTRL_FLUSH));
        end else if (i == SECOND_FLUSH) begin
          env.wait_until(open + i * PERIOD + 30);
          env.axil_write(REG_CTRL, (32'd1 << CTRL_RUN) | (32'd1 << CTRL_FLUSH));
        end else begin
          env.wait_until(open + i * PERIOD + MIDWAY);
        end
      end
      env.drain();

      foreach (env.model.all_events[k]) begin
        ref_event ev = env.model.all_events[k];
        if (ev.serial < first) continue;
        if (ev.flushed) flushed++;
        else if (ev.serial - first > SECOND_FLUSH) after++;
      end
      $display("%0d events flushed, %0d compared after the second flush", flushed, after);
      if (flushed < 6) env.fail($sformatf("only %0d events flushed", flushed));
      check_value("events after the second flush", after, EVENTS - 1 - SECOND_FLUSH);

      // Registers and tables kept
      env.expect_read(REG_CHI2_CUT, 32'd200000, "after flush");
      env.expect_read(REG_DUP_THRESHOLD, 32'd2, "after flush");
      env.expect_read(REG_CTRL, 32'd1, "after flush");
      env.set_run(0);
      for (int i = 0; i < 4; i++) readback_check(TARGET_PATTERN, roads[$urandom%roads.size()]);
      env.check_counters();
    endtask
    // ------------------------------------------------------------------------
    // DEADLINES, BACKPRESSURE AND BROADCAST OVERFLOW
    // ------------------------------------------------------------------------
    // Tracks, noise and a road flood, so that every stage works for a while
    // Stage whose deadline is lowered for each event of a deadline stream, -1 for none. The
    // first event and the event after each stage's group run at the default deadlines.
    function void plan_lowered(int stages, int per_stage, int events, output int lowered_stage[]);
      lowered_stage = new[events];
      foreach (lowered_stage[i]) lowered_stage[i] = -1;
      for (int stage = 0; stage < stages; stage++) begin
        for (int k = 0; k < per_stage; k++) lowered_stage[1+stage*(per_stage+1)+k] = stage;
      end
    endfunction

    // Each event of the stream from serial first on has the deadline bit of its lowered stage
    // and no other of the stages from first_bit on
    function void check_lowered(int first, int lowered_stage[], int first_bit, int stages);
      foreach (env.model.all_events[k]) begin
        ref_event ev = env.model.all_events[k];
        int index = ev.serial - first;
        if (index < 0) continue;
        for (int stage = 0; stage < stages; stage++) begin
          check_value($sformatf("deadline bit %0d of %s", first_bit + stage, ev.name()),
                      ev.seen_trailer[48+first_bit+stage], lowered_stage[index] == stage);
        end
      end
    endfunction

    // Sends a busy event every period, with its noise clear of the flood when clear is set. A
    // stage deadline is lowered halfway through the event before the first event marked with
    // that stage and restored halfway through the last one.
    task send_lowered(tb_track tracks[$], int lowered_stage[], logic [11:0] address[], int low[],
                      int standard[], bit clear = 0);
      int events = lowered_stage.size();
      longint open = env.now + LEAD_IN;
      for (int i = 0; i < events; i++) begin
        env.send(clear ? clear_busy_event(tracks) : busy_event(tracks), open + i * PERIOD);
        if (i + 1 < events && lowered_stage[i+1] >= 0 && lowered_stage[i] < 0) begin
          write_midway(open + i * PERIOD, address[lowered_stage[i+1]],
                       32'(low[lowered_stage[i+1]]));
        end else if (lowered_stage[i] >= 0 && (i + 1 == events || lowered_stage[i+1] < 0)) begin
          write_midway(open + i * PERIOD, address[lowered_stage[i]],
                       32'(standard[lowered_stage[i]]));
        end else begin
          env.wait_until(open + i * PERIOD + MIDWAY);
        end
      end
      env.drain();
    endtask

    function tb_event busy_event(tb_track tracks[$]);
      tb_event ev = tracks_event(tracks, 8, 20, 4);
      add_flood(ev, 3);
      return ev;
    endfunction

    // Stubs and busy events kept out of the flood track's groups of four superstrips, so that every
    // flood combination has the flood track's coordinates and its planned verdict
    function logic [31:0] clear_stub(int layer);
      int ss;
      logic [31:0] word;
      do word = env.geometry.random_stub(layer, ss); while (ss / 4 == flood_track.ss[layer] / 4);
      return word;
    endfunction

    // As busy_event, with the noise kept clear of the flood
    function tb_event clear_busy_event(tb_track tracks[$]);
      tb_event ev = tracks_event(tracks, 8, 0, 4);
      for (int layer = 0; layer < LAYERS; layer++) begin
        for (int i = 0; i < 20; i++) ev.layer[layer].stubs.push_back(clear_stub(layer));
      end
      add_flood(ev, 3);
      return ev;
    endfunction

    // Each stage deadline is lowered for two events and then restored, one stage at a time.
    // The scoreboard checks a cut event against the rules of settle_stages, and every other
    // event exactly.
    task deadlines();
      localparam int STAGES = 3;
      localparam int PER_STAGE = 2;
      localparam int EVENTS = 1 + STAGES * (PER_STAGE + 1) + 1;
      logic [11:0] address[STAGES] = '{REG_ENC_DEADLINE, REG_COMB_DEADLINE, REG_DUP_DEADLINE};
      regs_t defaults = reset_regs(env.banks);
      int standard[STAGES] = '{
          defaults.enc_deadline,
          defaults.comb_deadline,
          defaults.dup_deadline
      };
      int low[STAGES];
      int lowered_stage[];
      tb_track tracks[$];
      int roads[$];
      int first;
      if (!$value$plusargs("ENC_LOW=%d", low[0])) low[0] = ENC_LOW;
      if (!$value$plusargs("COMB_LOW=%d", low[1])) low[1] = COMB_LOW;
      if (!$value$plusargs("DUP_LOW=%d", low[2])) low[2] = DUP_LOW;
      start(16, 0, 0);
      random_tracks(60, tracks);
      env.load_patterns(tracks, roads, 10);
      load_flood(300);

      // Only identical stub sets are duplicates, so that many tracks are kept
      env.axil_write(REG_DUP_THRESHOLD, 32'd6);
      env.set_run(1);
      env.loose_stages = 1;

      // Event 0 and the event after each stage run at the default deadlines
      plan_lowered(STAGES, PER_STAGE, EVENTS, lowered_stage);

      first = env.model.serial;
      send_lowered(tracks, lowered_stage, address, low, standard);

      // Every lowered event was cut by its own stage, and only by it
      check_lowered(first, lowered_stage, ST_ENC_DEADLINE, STAGES);
      env.check_counters();
    endtask

    // The track stream is held until the eight slots are busy and six more events are refused,
    // each opened on another layer, and then released
    task backpressure();
      localparam int HELD_EVENTS = SLOTS + LAYERS;
      localparam int AFTER_EVENTS = 4;
      localparam int HWM_BUSY = 16;
      tb_track tracks[$];
      int roads[$];
      logic [31:0] status;
      longint open;
      int first;
      start(8, 0, 0);
      random_tracks(30, tracks);
      env.load_patterns(tracks, roads, 10);
      env.set_run(1);
      env.timing_checks = 0;
      env.backpressure_percent = 100;

      first = env.model.serial;
      open = env.now + LEAD_IN;
      for (int i = 0; i < HELD_EVENTS; i++) begin
        tb_event ev = tracks_event(tracks, 4, 6, 0);
        if (i >= SLOTS) begin
          for (int layer = 0; layer < LAYERS; layer++) begin
            ev.skew[layer] = layer == i - SLOTS ? 0 : 3 + layer;
          end
        end
        env.send(ev, open + i * PERIOD);
        env.wait_until(open + i * PERIOD + MIDWAY);
      end
      env.wait_inputs();
      env.axil_read(REG_STATUS, status);
      check_value("busy slots while held", status[3:0], SLOTS);
      check_value("events accepted while held", env.model.serial - first, SLOTS);
      check_value("events refused while held", env.model.event_counter[EC_REFUSED], LAYERS);
      for (int layer = 0; layer < LAYERS; layer++) begin
        if (env.model.layer_counter[layer][LC_REFUSED] == 0) begin
          env.fail($sformatf("stimulus: no header refused on layer %0d", layer));
        end
      end

      // Release, then events at the normal rate
      env.backpressure_percent = 0;
      env.drain(10);
      check_value("late trailers after the release", env.trailers_late > 0, 1);
      env.timing_checks = 1;
      open = env.now + LEAD_IN;
      for (int i = 0; i < AFTER_EVENTS; i++) begin
        env.send(tracks_event(tracks, 4, 6, 4), open + i * PERIOD);
      end
      env.drain();
      env.check_counters();
      env.expect_read(REG_EVENT_COUNTERS + 12'(4 * EC_LATE), 32'(env.trailers_late),
                      "late trailers");
      env.expect_read(REG_EVENT_COUNTERS + 12'(4 * HWM_BUSY), SLOTS, "busy-slot high-water mark");
    endtask

    // Layer 5 stays silent and the input deadline is at its maximum, so every event keeps its
    // input open and the banks cannot finish one. The full events behind the first ones queue
    // their stubs for the banks until the queue overflows. An overflowed layer is taken from the
    // trailer's mask and the event is checked with that layer invalid.
    task fifo_overflow();
      localparam int HELD_EVENTS = SLOTS - 1;
      localparam int AFTER_EVENTS = 3;
      localparam int SILENT_LAYER = LAYERS - 1;
      localparam int HWM_FIFO = 17;
      localparam logic [31:0] DEADLINE_MAX = 32'd1023;
      localparam logic [31:0] INPUT_CLOSE = 32'd900;
      logic [11:0] address[5] = '{
          REG_INPUT_DEADLINE,
          REG_ENC_DEADLINE,
          REG_COMB_DEADLINE,
          REG_DUP_DEADLINE,
          REG_OUT_LATENCY
      };
      regs_t defaults = reset_regs(env.banks);
      logic [31:0] standard[5] = '{
          defaults.input_deadline,
          defaults.enc_deadline,
          defaults.comb_deadline,
          defaults.dup_deadline,
          defaults.out_latency
      };
      tb_track tracks[$];
      int roads[$];
      logic [31:0] value;
      longint open;
      int overflows = 0;
      start(16, 0, 0);
      random_tracks(60, tracks);
      env.load_patterns(tracks, roads, 10);
      foreach (address[i]) env.axil_write(address[i], DEADLINE_MAX);

      // Inputs close early enough for the stages to finish the events before their deadlines
      env.axil_write(REG_INPUT_DEADLINE, INPUT_CLOSE);
      env.set_run(1);
      env.timing_checks = 0;
      env.loose_stages = 1;

      open = env.now + LEAD_IN;
      for (int i = 0; i < HELD_EVENTS; i++) begin
        tb_event ev = tracks_event(tracks, 8, 0, 0);
        for (int layer = 0; layer < LAYERS; layer++) begin
          while (ev.layer[layer].stubs.size() < MAX_STUBS) begin
            int ss;
            ev.layer[layer].stubs.push_back(env.geometry.random_stub(layer, ss));
          end
        end
        ev.shuffle_stubs();
        ev.layer[SILENT_LAYER] = null;
        ev.error[SILENT_LAYER] = ERR_SILENT;
        env.send(ev, open + i * PERIOD);
      end
      env.wait_inputs();
      foreach (address[i]) env.axil_write(address[i], standard[i]);
      env.drain(10);
      env.axil_read(REG_EVENT_COUNTERS + 12'(4 * HWM_FIFO), value);
      $display("broadcast queue high-water mark %0d", value);

      // Exact and on time again
      env.timing_checks = 1;
      open = env.now + LEAD_IN;
      for (int i = 0; i < AFTER_EVENTS; i++) begin
        env.send(tracks_event(tracks, 4, 6, 4), open + i * PERIOD);
      end
      env.drain();
      for (int layer = 0; layer < LAYERS; layer++) begin
        overflows += env.overflow_events[layer];
        env.expect_read(REG_LAYER_COUNTERS + 12'(layer) * REG_LAYER_STRIDE + 12'(4 * LC_OVERFLOW),
                        32'(env.overflow_events[layer]), $sformatf("overflows on layer %0d", layer
                        ));
      end
      if (overflows == 0) env.fail("stimulus: no broadcast overflow");
      env.check_counters();
    endtask

    // On every layer in turn: a dead layer that still sends, a dead layer that is silent, and
    // a live layer that is silent
    task dead_and_silent();
      tb_track tracks[$];
      int roads[$];
      longint open;
      int index = 0;
      start(8, 0, 0);
      random_tracks(30, tracks);
      env.load_patterns(tracks, roads, 10);
      env.axil_write(REG_MAJORITY, 32'd4);
      env.axil_write(REG_DEAD_LAYERS, 32'd1);
      env.set_run(1);
      open = env.now + LEAD_IN;
      for (int layer = 0; layer < LAYERS; layer++) begin
        for (int kind = 0; kind < 3; kind++) begin
          tb_event ev = tracks_event(tracks, 4, 6, 4);
          ev.error[layer] = kind < 2 ? ERR_DEAD : ERR_SILENT;
          if (kind > 0) ev.layer[layer] = null;
          env.send(ev, open + index * PERIOD);
          if (kind == 1) write_midway(open + index * PERIOD, REG_DEAD_LAYERS, 32'd0);
          else if (kind == 2 && layer + 1 < LAYERS)
            write_midway(open + index * PERIOD, REG_DEAD_LAYERS, 32'd1 << (layer + 1));
          else env.wait_until(open + index * PERIOD + MIDWAY);
          index++;
        end
      end
      env.drain();
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // PHYSICS
    // ------------------------------------------------------------------------
    // Lines of a text file without comments (//) and empty lines
    function bit read_lines(string path, ref string lines[$]);
      int file = $fopen(path, "r");
      string line;
      lines.delete();
      if (file == 0) begin
        env.fail({"cannot open ", path});
        return 0;
      end
      while ($fgets(
          line, file
      ) > 0) begin
        if (line.len() < 2 || line.substr(0, 1) == "//") continue;
        lines.push_back(line);
      end
      $fclose(file);
      return 1;
    endfunction

    // The toy tracker's tables, registers and events from the folder given by +PHYSICS=, one
    // event per period. The taken track beats go to track_beats.txt in the run folder and are
    // compared with the beats that the tracker's model expects. The filter's veto counter goes
    // to event_counters.txt for the measurement.
    task physics();
      localparam int VETO_COUNTER = 22;
      string folder;
      string lines[$];
      logic [127:0] beats[$];
      logic [65:0] expected[$];
      logic [31:0] vetoed;
      int last_event[LAYERS];
      int position[LAYERS];
      int events = 0;
      int file;
      longint open;
      if (!$value$plusargs("PHYSICS=%s", folder)) begin
        env.fail("no +PHYSICS=folder given");
        return;
      end

      // Tables and registers
      env.reset();
      repeat (4) @(posedge env.vif.clk);
      if (!read_lines({folder, "/loader.hex"}, lines)) return;
      foreach (lines[i]) begin
        logic [127:0] beat;
        if ($sscanf(lines[i], "%h", beat) != 1) begin
          env.fail({"cannot read loader beat ", lines[i]});
          return;
        end
        beats.push_back(beat);
      end
      env.watchdog_limit = env.now + 4 * beats.size() + 20_000;
      env.load(beats);
      if (!read_lines({folder, "/registers.txt"}, lines)) return;
      foreach (lines[i]) begin
        logic [11:0] address;
        logic [31:0] value;
        if ($sscanf(lines[i], "%h %h", address, value) != 2) begin
          env.fail({"cannot read register write ", lines[i]});
          return;
        end
        env.axil_write(address, value);
      end
      env.keep_taken = 1;
      env.set_run(1);

      // Layer beats, each layer's beats of an event back to back from the event's start
      if (!read_lines({folder, "/events.txt"}, lines)) return;
      open = env.now + LEAD_IN;
      foreach (last_event[layer]) begin
        last_event[layer] = -1;
        position[layer]   = 0;
      end
      foreach (lines[i]) begin
        int number;
        int layer;
        int kind;
        int last;
        logic [31:0] data;
        link_beat_t beat;
        if ($sscanf(
                lines[i], "%d %d %d %d %h", number, layer, kind, last, data
            ) != 5 || layer < 0 || layer >= LAYERS || number < events - 1) begin
          env.fail({"cannot read layer beat ", lines[i]});
          return;
        end
        if (number != last_event[layer]) begin
          last_event[layer] = number;
          position[layer]   = 0;
        end
        beat.kind  = 2'(kind);
        beat.data  = data;
        beat.last  = 1'(last);
        beat.cycle = open + longint'(number) * PERIOD + position[layer];
        position[layer]++;
        env.stub_queue[layer].push_back(beat);
        events = number + 1;
      end
      env.watchdog_limit = open + longint'(events) * PERIOD + 20_000;
      env.drain();

      // Veto counter
      env.axil_read(REG_EVENT_COUNTERS + 12'(4 * VETO_COUNTER), vetoed);
      file = $fopen("event_counters.txt", "w");
      if (file == 0) begin
        env.fail("cannot write event_counters.txt");
        return;
      end
      $fdisplay(file, "// event counter value");
      $fdisplay(file, "%0d %0d", VETO_COUNTER, vetoed);
      $fclose(file);

      // Track beats
      file = $fopen("track_beats.txt", "w");
      if (file == 0) begin
        env.fail("cannot write track_beats.txt");
        return;
      end
      foreach (env.taken_beats[i]) begin
        $fdisplay(file, "%0d %016h", env.taken_beats[i][65:64], env.taken_beats[i][63:0]);
      end
      $fclose(file);
      if (!read_lines({folder, "/expected.txt"}, lines)) return;
      foreach (lines[i]) begin
        int kind;
        logic [63:0] data;
        if ($sscanf(lines[i], "%d %h", kind, data) != 2) begin
          env.fail({"cannot read expected track beat ", lines[i]});
          return;
        end
        expected.push_back({2'(kind), data});
      end
      env.compared++;
      if (env.taken_beats.size() != expected.size()) begin
        env.fail($sformatf(
                 "%0d track beats taken, the tracker expects %0d",
                 env.taken_beats.size(),
                 expected.size()
                 ));
      end
      foreach (expected[i]) begin
        if (i >= env.taken_beats.size()) break;
        if (env.taken_beats[i] !== expected[i]) begin
          env.fail($sformatf(
                   "track beat %0d is type %0d 0x%016h, the tracker expects type %0d 0x%016h",
                   i,
                   env.taken_beats[i][65:64],
                   env.taken_beats[i][63:0],
                   expected[i][65:64],
                   expected[i][63:0]
                   ));
        end
      end
      $display("physics: %0d events, %0d loader beats, %0d track beats taken, %0d vetoed", events,
               beats.size(), env.taken_beats.size(), vetoed);
    endtask

    // ------------------------------------------------------------------------
    // ERROR SWEEP
    // ------------------------------------------------------------------------
    // Every link error that inject() plants, once on every layer, after an opening header
    // corrupted into an ID jump that each middle layer restores in turn
    task error_sweep();
      tb_track tracks[$];
      int roads[$];
      longint open;
      int index = 0;
      start(12, 2, 0);
      random_tracks(200, tracks);
      env.load_patterns(tracks, roads, 15);
      env.set_run(1);
      env.check_counters_at_end = 1;
      open = env.now + LEAD_IN;

      // Restored jumps: the opener sends a corrupted ID and the restoring layer comes next
      for (int layer = 1; layer < LAYERS - 1; layer++) begin
        tb_event ev;
        int opener = layer == 1 ? 0 : LAYERS - 1;
        env.send(tracks_event(tracks, 3, 4, 4), open + index * PERIOD);
        index++;
        ev = tracks_event(tracks, 3, 4, 0);
        ev.layer[opener].id ^= 16'h0400;
        for (int other = 0; other < LAYERS; other++) ev.skew[other] = 5;
        ev.skew[opener] = 0;
        ev.skew[layer]  = 2;
        env.send(ev, open + index * PERIOD);
        env.wait_until(open + index * PERIOD + MIDWAY);
        index++;
      end

      // Link errors
      for (int layer = 0; layer < LAYERS; layer++) begin
        for (int kind = ERR_BAD_CRC; kind <= ERR_SECTOR; kind++) begin
          tb_event ev;
          if (kind inside {ERR_ID_JUMP, ERR_SILENT, ERR_DEAD}) continue;
          ev = tracks_event(tracks, 2, 4, 4);
          inject(ev, error_e'(kind), layer);
          env.send(ev, open + index * PERIOD);
          env.wait_until(open + index * PERIOD + MIDWAY);
          index++;
        end
      end
      env.drain();
      if (env.check_counters_at_end) env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // BACK-TO-BACK FRAMES WITHOUT TRAILER
    // ------------------------------------------------------------------------
    // Layer 0 alone sends a header and 71 stubs per frame with no count or CRC beat, so every
    // header closes the previous event on a missing trailer in the cycle after its last stub.
    localparam int FRAME_STUBS = 71;

    task fast_frames_no_trailer(int frames);
      tb_track tracks[$];
      tb_track none[$];
      int roads[$];
      int trailers_before;
      longint open;
      start(8, 0, 0);
      random_tracks(20, tracks);
      env.load_patterns(tracks, roads, 10);
      env.axil_write(REG_DEAD_LAYERS, 32'b111110);
      env.set_run(1);
      open = env.now + LEAD_IN;

      // Frames of layer 0
      trailers_before = env.trailer_ids.size();
      for (int i = 0; i < frames; i++) begin
        tb_event ev = env.make_event(next_id, none, FRAME_STUBS, 0);
        next_id++;
        for (int layer = 1; layer < LAYERS; layer++) ev.layer[layer] = null;
        ev.layer[0].trailer_loss = 2;
        ev.error[0] = ERR_MISSING_TRAILER;
        env.send(ev, open + i * (FRAME_STUBS + 1));
      end
      env.drain();
      $display("%0d: %0d frames gave %0d trailers", env.now, frames,
               env.trailer_ids.size() - trailers_before);

      // Good event on every layer after the gap
      env.axil_write(REG_DEAD_LAYERS, 32'd0);
      env.send(tracks_event(tracks, 4, 5, 3), env.now + PERIOD);
      env.drain();
      env.check_counters();
    endtask
  endclass

  // ==========================================================================
  // ROAD FLOOD AT THE TRACK CAP, ROAD STREAM STALL, FULL READBACK, LARGE ERROR MIX
  // ==========================================================================
  class tb_extra_tests extends tb_tests;

    function new(tb_env env);
      super.new(env);
    endfunction

    task run(string name);
      case (name)
        "top_dup_flood": dup_flood(env.banks > 2 ? 3 : 6);
        "top_road_stall": road_stall_at_end();
        "top_readback_full": readback_full();
        "top_errors_large": random_stream(24, 45, 0);
        default: begin
          super.run(name);
          return;
        end
      endcase
      env.finish();
    endtask

    // ------------------------------------------------------------------------
    // ROAD FLOOD AT THE TRACK CAP
    // ------------------------------------------------------------------------
    // Fill roads 0 to 63 give one track each, apart on layers 0 and 1. Chain road j repeats
    // fill road j on layers 0 to 4 and has 16 stubs on layer 5, so its 16 combinations share
    // five stubs with fill track j and with each other. The chi-square falls along them, so
    // once 64 tracks are kept every later track replaces one.
    localparam int CHAIN_TOP = 40;  // chi-square row 4 of the fill tracks
    localparam int CHAIN_STEP = 8;  // row 4 step from one layer-5 superstrip to the next

    int flood_module[LAYERS];
    int fill_ss[2][TRACK_CAP];  // layers 0 and 1
    int shared_ss[LAYERS];  // layers 2 to 5
    int chain_base;  // first of the four layer-5 superstrips of the chain roads
    int chain_roads;

    function bit near_flood(int layer, int ss);
      return (ss >> 2) == (flood_track.ss[layer] >> 2);
    endfunction

    // Superstrips of one layer, distinct and clear of the road flood's
    function void pick_superstrips(int layer, int count, ref int picked[$], input bit used[int]);
      while (picked.size() < count) begin
        int ss = 8 + $urandom % (SUPERSTRIPS - 16);
        if (used.exists(ss) || near_flood(layer, ss)) continue;
        used[ss] = 1;
        picked.push_back(ss);
      end
    endfunction

    // Set 0: row 4 falls with the layer-5 strip and z strip, rows 5 to 11 add a term fixed by
    // layers 0 to 4; other sets as loaded before
    function void chain_constants(ref logic [127:0] beats[$]);
      for (int row = 0; row < FIT_ROWS; row++) begin
        longint coef[FIT_COORDS];
        longint offset;
        for (int j = 0; j < FIT_COORDS; j++) begin
          if (row < FIT_PARAMS) coef[j] = longint'($urandom % 8193) - 4096;
          else if (row == FIT_PARAMS || j >= 2 * (LAYERS - 1)) coef[j] = 0;
          else coef[j] = longint'($urandom % 3) - 1;
        end
        if (row < FIT_PARAMS) begin
          offset = longint'($signed($urandom)) <<< 3;
        end else if (row == FIT_PARAMS) begin
          coef[2*(LAYERS-1)] = -CHAIN_STEP * 4096;
          coef[2*(LAYERS-1)+1] = -4096;
          offset = longint'(CHAIN_TOP + CHAIN_STEP * (chain_base - 1)) * 4096;
        end else begin
          offset = longint'($urandom % 400_001) - 200_000;
        end
        for (int group = 0; group < FIT_GROUPS; group++) begin
          logic [95:0] data = '0;
          if (group == FIT_GROUPS - 1) data[35:0] = 36'(offset);
          else
            for (int i = 0; i < GROUP_COEFS; i++) data[18*i+:18] = 18'(coef[GROUP_COEFS*group+i]);
          beats.push_back(const_beat(0, row, group, data));
        end
      end
    endfunction

    task load_chain();
      logic [127:0] beats [$];
      logic [ 71:0] words;
      chain_roads = (env.comb_cap - TRACK_CAP) / ROAD_COMB_CAP;

      // One module per layer whose superstrip is its strip
      for (int layer = 0; layer < LAYERS; layer++) begin
        flood_module[layer] = free_module(layer);
        beats.push_back(map_beat(layer, flood_module[layer], map_entry(1, 0, 1023, 0, 0, 5, 0, 0)));
      end

      // Superstrips
      for (int layer = 0; layer < 2; layer++) begin
        int picked[$];
        bit used  [int];
        pick_superstrips(layer, TRACK_CAP, picked, used);
        foreach (picked[j]) fill_ss[layer][j] = picked[j];
      end
      for (int layer = 2; layer < LAYERS - 1; layer++) begin
        int picked[$];
        bit used  [int];
        pick_superstrips(layer, 1, picked, used);
        shared_ss[layer] = picked[0];
      end
      do
        chain_base = 4 * (2 + $urandom % (SUPERSTRIPS / 4 - 4));
      while (near_flood(
          LAYERS - 1, chain_base
      ) || near_flood(
          LAYERS - 1, chain_base - 1
      ));
      shared_ss[LAYERS-1] = chain_base - 1;

      // Fill roads, then chain roads
      for (int j = 0; j < TRACK_CAP + chain_roads; j++) begin
        int fill = j < TRACK_CAP ? j : j - TRACK_CAP;
        words[11:0]  = {2'd0, 10'(fill_ss[0][fill])};
        words[23:12] = {2'd0, 10'(fill_ss[1][fill])};
        for (int layer = 2; layer < LAYERS; layer++)
        words[12*layer+:12] = {2'd0, 10'(shared_ss[layer])};
        if (j >= TRACK_CAP) words[12*(LAYERS-1)+:12] = {2'd2, 10'(chain_base)};
        beats.push_back(pattern_beat(j, words, 1'b1));
      end
      chain_constants(beats);
      env.load(beats);
    endtask

    function tb_event chain_event();
      tb_event ev = new(next_id++);
      for (int layer = 0; layer < LAYERS; layer++) begin
        logic [31:0] stubs[$];
        if (layer < 2) begin
          for (int j = 0; j < TRACK_CAP; j++) begin
            stubs.push_back(stub_word(
                            flood_module[layer], fill_ss[layer][j], $urandom % 32, $urandom % 32));
          end
          stubs.push_back(flood_track.stub(layer));
          stubs.shuffle();
        end else if (layer < LAYERS - 1) begin
          stubs = '{
              flood_track.stub(layer),
              stub_word(flood_module[layer], shared_ss[layer], $urandom % 32, $urandom % 32)
          };
          stubs.shuffle();
        end else begin
          // Newest first within a superstrip, so the z strips go down as they are sent
          stubs.push_back(stub_word(
                          flood_module[layer], chain_base - 1, $urandom % SS_CAP, $urandom % 32));
          for (int ss = chain_base; ss < chain_base + 2; ss++) begin
            for (int z = SS_CAP - 1; z >= 0; z--) begin
              stubs.push_back(stub_word(flood_module[layer], ss, z, $urandom % 32));
            end
          end
          stubs.push_back(flood_track.stub(layer));
        end
        ev.layer[layer].stubs = stubs;
        ev.skew[layer] = $urandom % 4;
      end
      return ev;
    endfunction

    task dup_flood(int pairs);
      tb_track tracks[$];
      int roads[$];
      longint open;
      int first;
      int flood_cycles[$];
      int good_cycles[$];
      start(16, 0, 0);
      for (int j = 0; j < 2 * TRACK_CAP; j++) env.road_taken[j] = 1;
      random_tracks(60, tracks);
      env.load_patterns(tracks, roads, 10);
      load_flood(300);
      load_chain();
      env.axil_write(REG_MAJORITY, 32'd6);
      env.axil_write(REG_DUP_THRESHOLD, 32'd5);
      env.set_run(1);
      dup_timing::passes.delete();
      comb_timing::clear();

      first = env.model.serial;
      open  = env.now + LEAD_IN;
      for (int i = 0; i < 2 * pairs; i++) begin
        env.send(i % 2 == 0 ? chain_event() : capped_event(tracks, 2), open + i * PERIOD);
        env.wait_until(open + i * PERIOD + MIDWAY);
      end
      env.drain();

      // Stimulus: chain events keep 64 tracks, the last of every chain road among them
      foreach (env.model.all_events[k]) begin
        ref_event ev = env.model.all_events[k];
        int index = ev.serial - first;
        dup_pass_t pass;
        comb_pass_t roads;
        comb_pass_t combs;
        bit timed;
        if (index < 0) continue;
        timed = dup_timing::take(ev.slot, pass);
        if (comb_timing::take(0, ev.slot, roads) && comb_timing::take(1, ev.slot, combs)) begin
          $display(
              "%s: last road into comb at %0d, comb end marker at %0d, records at %0d to %0d, trailer at %0d",
              ev.name(), roads.last - ev.t_open, combs.last - ev.t_open,
              ev.records_first - ev.t_open, ev.records_last - ev.t_open, ev.presented - ev.t_open);
        end
        if (!timed) env.fail($sformatf("%s: no pass through duplicate removal seen", ev.name()));
        if (index % 2 == 0) begin
          int chain_last = 0;
          foreach (ev.kept[t]) begin
            if (ev.kept[t].road >= TRACK_CAP && ev.kept[t].index == ROAD_COMB_CAP - 1) chain_last++;
          end
          check_value($sformatf("combinations of %s", ev.name()), ev.granted, env.comb_cap);
          check_value($sformatf("tracks kept by the model in %s", ev.name()), ev.kept.size(),
                      TRACK_CAP);
          check_value($sformatf("chain roads ending the kept list of %s", ev.name()), chain_last,
                      chain_roads);
          check_value($sformatf("road cap of %s", ev.name()), ev.status[ST_ROAD_CAP], 1);
        end else if (!(ev.flags_set > ROAD_CAP && ev.status[ST_SS_CAP] && ev.status[ST_OVERLONG]
            && ev.status[ST_ROAD_COMB_CAP] && ev.status[ST_COMB_CAP])) begin
          env.fail(
              $sformatf(
              "%s: stimulus missed a cap (flags %0d status %b)", ev.name(), ev.flags_set, ev.status
              ));
        end
        if (timed) begin
          int cycles = int'(pass.end_out - pass.first_in + 1);
          if (index % 2 == 0) flood_cycles.push_back(cycles);
          else good_cycles.push_back(cycles);
          $display(
              "dup %0s event %0d: %0d tracks in over cycles %0d to %0d, %0d out, end at %0d, %0d cycles in the unit, ready low %0d",
              index % 2 == 0 ? "flood" : "capped", ev.serial, pass.tracks_in,
              pass.first_in - ev.t_open, pass.last_in - ev.t_open, pass.tracks_out,
              pass.end_out - ev.t_open, cycles, pass.ready_low);
        end
      end
      if (flood_cycles.size() > 0 && good_cycles.size() > 0) begin
        flood_cycles.sort();
        good_cycles.sort();
        $display("dup cycles per flood event: %0d to %0d, per capped event: %0d to %0d",
                 flood_cycles[0], flood_cycles[$], good_cycles[0], good_cycles[$]);
      end
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // ROAD STREAM STALL
    // ------------------------------------------------------------------------
    // Every third event is held, with a lower encoder deadline that falls in the hold. The
    // held events take three forms in turn: the hold starts at the beat that ends the event, or
    // three roads before the end, or in the middle of a road flood while the encoder is still
    // finding roads.
    localparam int STALL_DEADLINE = 300;
    localparam int FLOOD_STALL_DEADLINE = 160;
    localparam int FLOOD_STALL_ROAD = 64;
    localparam int HOLD_PAST = 8;
    localparam int STALL_FORMS = 3;
    localparam int STALL_EVERY = 3;
    localparam int STALL_HELD = 2 * STALL_FORMS;
    localparam int STALL_EVENTS = STALL_EVERY * STALL_HELD + 1;

    function ref_event find_event(int serial);
      foreach (env.model.all_events[k]) begin
        if (env.model.all_events[k].serial == serial) return env.model.all_events[k];
      end
      return null;
    endfunction

    function bit same_list(int a[$], int b[$]);
      if (a.size() != b.size()) return 0;
      foreach (a[i]) if (a[i] != b[i]) return 0;
      return 1;
    endfunction

    task road_stall_at_end();
      regs_t defaults = reset_regs(env.banks);
      tb_track tracks[$];
      int roads[$];
      longint open;
      int first;
      int held_serial[$];
      stall_mode_e held_mode[$];
      int held_form[$];
      int full[$][$];
      int sent[$][$];
      int taken[$][$];
      longint held_from[$];
      longint held_to[$];
      int counts[$][6];
      int form[STALL_EVENTS];
      int deadline[STALL_EVENTS];
      start(8, 0, 0);
      random_tracks(30, tracks);
      env.load_patterns(tracks, roads, 10);
      load_flood(300);

      // One combination a flood road, so that comb finishes the held flood before its deadline
      env.axil_write(REG_MAJORITY, 32'd6);
      env.set_run(1);
      env.loose_stages = 1;
      $display("the forced ready %0s comb's own port",
               road_stall::force_reaches_comb ? "reaches" : "does not reach");

      first = env.model.serial;
      open  = env.now + LEAD_IN;
      for (int i = 0; i < STALL_EVENTS; i++) begin
        tb_event ev = tracks_event(tracks, 8, 6, 3);
        form[i] = i % STALL_EVERY == 1 ? (i / STALL_EVERY) % STALL_FORMS : -1;
        deadline[i] = form[i] == 2 ? FLOOD_STALL_DEADLINE : STALL_DEADLINE;
        if (form[i] == 2) add_flood(ev, 1);
        env.send(ev, open + i * PERIOD);
      end
      for (int i = 0; i < STALL_EVENTS; i++) begin
        bit held = form[i] >= 0;
        if (i + 1 < STALL_EVENTS && form[i+1] >= 0) begin
          write_midway(open + i * PERIOD, REG_ENC_DEADLINE, 32'(deadline[i+1]));
        end else if (!held) begin
          env.wait_until(open + i * PERIOD + MIDWAY);
        end
        if (held) begin
          ref_event ev;
          int road_ids[$];
          stall_mode_e mode = form[i] == 0 ? STALL_AT_LAST : STALL_AT_ROAD;
          int idle = 0;
          while (env.model.serial <= first + i && idle++ < PERIOD) @(posedge env.vif.clk);
          ev = env.model.all_events[$];
          while (!ev.computed && idle++ < PERIOD) @(posedge env.vif.clk);
          if (ev.serial != first + i || !ev.computed) begin
            env.fail($sformatf("stimulus: held event %0d not open and closed in time", i));
            continue;
          end
          foreach (ev.roads[r]) road_ids.push_back(ev.roads[r].road);
          if (road_ids.size() < 2) env.fail({"stimulus: fewer than two roads in ", ev.name()});
          if (form[i] == 2 && road_ids.size() < 2 * FLOOD_STALL_ROAD) begin
            env.fail({"stimulus: too few roads in the flood of ", ev.name()});
          end
          road_stall::arm(
              ev.slot, mode,
              form[i] == 2 ? FLOOD_STALL_ROAD : road_ids.size() >= 4 ? road_ids.size() - 3 : 0,
              ev.t_open + deadline[i] + HOLD_PAST);
          write_midway(open + i * PERIOD, REG_ENC_DEADLINE, 32'(defaults.enc_deadline));

          // Both ends of the stream done with the event
          while ((road_stall::armed || !road_stall::taken_last)
                 && env.now < ev.t_open + deadline[i] + 2 * PERIOD) begin
            @(posedge env.vif.clk);
          end
          held_serial.push_back(ev.serial);
          held_form.push_back(form[i]);
          held_mode.push_back(mode);
          full.push_back(road_ids);
          sent.push_back(road_stall::sent);
          taken.push_back(road_stall::taken);
          held_from.push_back(road_stall::started);
          held_to.push_back(road_stall::ended);
          counts.push_back('{road_stall::sent_last_count, road_stall::taken_last_count,
                           road_stall::enc_ready_high, road_stall::comb_took,
                           road_stall::enc_valid_low, road_stall::roads_before});
          road_stall::recording = 0;
          road_stall::armed = 0;
        end
      end
      env.drain();

      foreach (held_serial[h]) begin
        ref_event ev = find_event(held_serial[h]);
        longint due = ev.t_open + (held_form[h] == 2 ? FLOOD_STALL_DEADLINE : STALL_DEADLINE);
        bit cut = ev.seen_trailer[48+ST_ENC_DEADLINE];
        int reported = int'(ev.seen_trailer[31:23]);
        int next = 0;
        string name = ev.name();
        $display(
            "%s held %s from %0d to %0d after the opening: %0d of %0d roads crossed, %0d before the hold, encoder deadline bit %0d",
            name, held_mode[h].name(), held_from[h] - ev.t_open, held_to[h] - ev.t_open,
            taken[h].size(), full[h].size(), counts[h][5], cut);

        // The hold covered the deadline and both ends saw it
        if (held_from[h] < 0 || held_from[h] > due || held_to[h] < due) begin
          env.fail($sformatf(
                   "stimulus: %s held from %0d to %0d, deadline at %0d",
                   name,
                   held_from[h],
                   held_to[h],
                   due
                   ));
        end
        check_value({"encoder ready high in the hold of ", name}, counts[h][2], 0);
        check_value({"beats taken by comb in the hold of ", name}, counts[h][3], 0);
        check_value({"encoder beat withdrawn in the hold of ", name}, counts[h][4], 0);

        // Every road that left the encoder reached comb once, in order, and the trailer counts it
        check_value({"event ends sent by the encoder for ", name}, counts[h][0], 1);
        check_value({"event ends taken by comb for ", name}, counts[h][1], 1);
        check_value({"roads taken by comb against roads sent in ", name}, same_list(
                    taken[h], sent[h]), 1);
        check_value({"roads at the top against roads taken by comb in ", name},
                    ev.seen_roads.size(), taken[h].size());
        foreach (ev.seen_roads[r]) begin
          if (r < taken[h].size() && ev.seen_roads[r].road != taken[h][r]) begin
            env.fail($sformatf(
                     "%s: road %0d at the top is %0d, comb took %0d",
                     name,
                     r,
                     ev.seen_roads[r].road,
                     taken[h][r]
                     ));
            break;
          end
        end
        foreach (taken[h][r]) begin
          while (next < full[h].size() && full[h][next] != taken[h][r]) next++;
          if (next == full[h].size()) begin
            env.fail($sformatf(
                     "%s: road %0d taken by comb (number %0d) is lost, repeated or out of order",
                     name,
                     taken[h][r],
                     r
                     ));
            break;
          end
          next++;
        end
        check_value({"roads in the trailer of ", name}, reported, taken[h].size());
        if (taken[h].size() < full[h].size() && !cut) begin
          env.fail($sformatf(
                   "%s: %0d of %0d roads reported without the encoder deadline bit",
                   name,
                   taken[h].size(),
                   full[h].size()
                   ));
        end
        if (held_mode[h] == STALL_AT_LAST) begin
          check_value({"roads crossed with only the end held in ", name}, taken[h].size(),
                      full[h].size());
          check_value({"encoder deadline bit with only the end held in ", name}, cut, 0);
        end
      end
      check_value("events held", held_serial.size(), STALL_HELD);
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // FULL READBACK
    // ------------------------------------------------------------------------
    localparam int READBACK_CYCLES = 40;  // watchdog allowance per entry

    int entries_read = 0;

    function logic [95:0] random_data();
      return {$urandom, $urandom, $urandom};
    endfunction

    // AXI4-Lite accesses with every valid and ready high at once, for the bulk readback
    task quick_write(logic [11:0] address, logic [31:0] data);
      bit aw_done = 0;
      bit w_done = 0;
      int cycles = 0;
      while (env.axil_busy) @(posedge env.vif.clk);
      env.axil_busy = 1;
      @(negedge env.vif.clk);
      env.open_write(address, data);
      env.vif.axil_awaddr  = address;
      env.vif.axil_wdata   = data;
      env.vif.axil_wstrb   = 4'hF;
      env.vif.axil_awvalid = 1'b1;
      env.vif.axil_wvalid  = 1'b1;
      env.vif.axil_bready  = 1'b1;
      forever begin
        @(posedge env.vif.clk);
        if (env.vif.axil_awvalid && env.vif.axil_awready) aw_done = 1;
        if (env.vif.axil_wvalid && env.vif.axil_wready) w_done = 1;
        if (env.vif.axil_bvalid && aw_done && w_done) break;
        @(negedge env.vif.clk);
        if (aw_done) env.vif.axil_awvalid = 1'b0;
        if (w_done) env.vif.axil_wvalid = 1'b0;
        if (++cycles > HANDSHAKE_LIMIT) begin
          env.fail($sformatf("AXI write to 0x%03h not answered", address));
          break;
        end
      end
      if (env.vif.axil_bresp != 2'b00)
        env.fail($sformatf("write response %0d", env.vif.axil_bresp));
      @(negedge env.vif.clk);
      env.close_write();
      env.vif.axil_awvalid = 1'b0;
      env.vif.axil_wvalid = 1'b0;
      env.vif.axil_bready = 1'b0;
      env.axil_busy = 0;
    endtask

    task quick_read(logic [11:0] address, output logic [31:0] data);
      bit ar_done = 0;
      int cycles = 0;
      while (env.axil_busy) @(posedge env.vif.clk);
      env.axil_busy = 1;
      data = '0;
      @(negedge env.vif.clk);
      env.vif.axil_araddr  = address;
      env.vif.axil_arvalid = 1'b1;
      env.vif.axil_rready  = 1'b1;
      forever begin
        @(posedge env.vif.clk);
        if (env.vif.axil_arvalid && env.vif.axil_arready) ar_done = 1;
        if (env.vif.axil_rvalid && ar_done) break;
        @(negedge env.vif.clk);
        if (ar_done) env.vif.axil_arvalid = 1'b0;
        if (++cycles > HANDSHAKE_LIMIT) begin
          env.fail($sformatf("AXI read of 0x%03h not answered", address));
          break;
        end
      end
      data = env.vif.axil_rdata;
      if (env.vif.axil_rresp != 2'b00) env.fail($sformatf("read response %0d", env.vif.axil_rresp));
      @(negedge env.vif.clk);
      env.vif.axil_arvalid = 1'b0;
      env.vif.axil_rready = 1'b0;
      env.axil_busy = 0;
    endtask

    // Reads one entry and compares it with the model's table, or with zero when the model
    // never wrote the entry
    task readback_entry(int target, int address);
      logic [95:0] expected;
      logic [31:0] status;
      logic [31:0] data[3];
      int polls = 0;
      void'(env.tables.readback(target, address, expected));
      entries_read++;
      quick_write(REG_READBACK_ADDR, {4'd0, 4'(target), 24'(address)});
      do begin
        quick_read(REG_READBACK_STATUS, status);
        polls++;
      end while (!status[0] && polls < READBACK_LIMIT);
      env.compared++;
      if (!status[0]) begin
        env.fail($sformatf("readback of target %0d address 0x%06h never valid", target, address));
        return;
      end
      for (int i = 0; i < 3; i++) quick_read(REG_READBACK_DATA0 + 12'(4 * i), data[i]);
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

    // Every entry of every table loaded with random words, ignored data and address bits
    // random too, then read back in random order
    task readback_full();
      logic [127:0] beats[$];
      int target[$];
      int address[$];
      int order[$];
      int patterns = env.banks * env.patterns_per_bank;
      longint started;
      env.reset();
      repeat (4) @(posedge env.vif.clk);

      for (int road = 0; road < patterns; road++) begin
        beats.push_back(loader_beat(TARGET_PATTERN, road, random_data()));
        target.push_back(TARGET_PATTERN);
        address.push_back(road);
      end
      for (int layer = 0; layer < LAYERS; layer++) begin
        for (int module_id = 0; module_id < MODULES; module_id++) begin
          int entry = (layer << 12) | module_id;
          beats.push_back(loader_beat(TARGET_MAP, (($urandom % 512) << 15) | entry, random_data()));
          target.push_back(TARGET_MAP);
          address.push_back(entry);
        end
        for (int word = 0; word < HOT_WORDS; word++) begin
          int entry = (layer << 12) | word;
          beats.push_back(
              loader_beat(
              TARGET_HOT, (($urandom % 512) << 15) | (($urandom % 256) << 4) | entry, random_data()
              ));
          target.push_back(TARGET_HOT);
          address.push_back(entry);
        end
      end
      for (int set = 0; set < FIT_SETS; set++) begin
        for (int row = 0; row < FIT_ROWS; row++) begin
          for (int group = 0; group < FIT_GROUPS; group++) begin
            int entry = (set << 6) | (row << 2) | group;
            beats.push_back(loader_beat(
                            TARGET_CONST, (($urandom % 32768) << 9) | entry, random_data()));
            target.push_back(TARGET_CONST);
            address.push_back(entry);
          end
        end
      end
      beats.shuffle();
      env.watchdog_limit = env.now + 2 * beats.size() + READBACK_CYCLES * (beats.size() + 16)
          + 100_000;
      started = env.now;
      env.load(beats);
      $display("%0d entries loaded in %0d cycles", beats.size(), env.now - started);
      check_value("loader beats written", env.tables.beats_written, beats.size());
      env.expect_read(REG_LOADER_STATUS, {16'(beats.size()), 16'd0}, "after the full load");
      env.expect_read(REG_EVENT_COUNTERS + 12'(4 * EC_LOADER_DISCARD), 32'd0,
                      "after the full load");

      // Outside the build: a road past the last, layers 6 and 7, set 7, rows 12 to 15
      target.push_back(TARGET_PATTERN);
      address.push_back(patterns);
      target.push_back(TARGET_PATTERN);
      address.push_back(patterns + $urandom % 1024);
      target.push_back(TARGET_MAP);
      address.push_back((6 << 12) | ($urandom % MODULES));
      target.push_back(TARGET_HOT);
      address.push_back((7 << 12) | ($urandom % HOT_WORDS));
      target.push_back(TARGET_CONST);
      address.push_back((7 << 6) | (($urandom % FIT_ROWS) << 2) | ($urandom % FIT_GROUPS));
      target.push_back(TARGET_CONST);
      address.push_back(((($urandom % FIT_SETS) << 6) | ((FIT_ROWS + $urandom % 4) << 2)));

      foreach (target[i]) order.push_back(i);
      order.shuffle();
      started = env.now;
      foreach (order[n]) begin
        readback_entry(target[order[n]], address[order[n]]);
        if (n % 4096 == 4095) $display("%0d: %0d entries read back", env.now, n + 1);
      end
      $display("%0d entries read back in %0d cycles", order.size(), env.now - started);
      check_value("entries read back", entries_read, order.size());
    endtask

  endclass

  // ==========================================================================
  // COMB LOAD, ORDER AND RECOVERY
  // ==========================================================================
  // A set of roads and the stubs that each of its events sends: pattern words in road order,
  // the combinations that each road yields, and the stubs of every superstrip
  class road_plan;
    int ids[$];
    logic [71:0] words[$];
    int combs[$];
    int stubs[LAYERS][SUPERSTRIPS];

    function new();
      foreach (stubs[layer, ss]) stubs[layer][ss] = 0;
    endfunction

    function void add_road(int id, logic [71:0] road_words, int road_combs);
      ids.push_back(id);
      words.push_back(road_words);
      combs.push_back(road_combs);
    endfunction

    function int total();
      int sum = 0;
      foreach (combs[r]) sum += combs[r];
      return sum;
    endfunction
  endclass

  class tb_comb_tests extends tb_extra_tests;
    localparam int COMB_EVENTS = 8;  // events of a measured stream
    localparam int SETTLE = 1;  // events from idle before the rate is taken
    localparam int DRIFT = 16;  // cycles by which comb's latency may vary over a stream
    localparam int REGION_SS = 128;  // superstrips of one plan
    localparam int REGION_ROADS = 256;  // road IDs of one plan
    localparam int SINGLE_KINDS = 8;
    localparam int GROUP_SINGLES = 14;
    localparam int UNFITTABLE_ROADS = 24;
    localparam int MIX_BASE = 512;
    localparam int MIX_SS = 16;  // superstrips per layer of the random mix
    localparam int MIX_MAJORITY = 5;
    localparam int MIX_TRIES = 400;
    localparam int RESET_LENGTH = 16;

    int plan_module[LAYERS];

    // Comb's timing of a lone event, in cycles after its opening
    int arrival_first;
    int arrival_last;
    int comb_end;

    function new(tb_env env);
      super.new(env);
    endfunction

    task run(string name);
      case (name)
        "top_comb_rows": rows();
        "top_comb_light_heavy": light_heavy();
        "top_comb_lists": lists();
        "top_comb_mix": mix();
        "top_comb_gaps": gaps();
        "top_comb_deadline": comb_deadline();
        "top_comb_flush": comb_flush();
        "top_comb_reset": comb_reset();
        default: begin
          super.run(name);
          return;
        end
      endcase
      env.finish();
    endtask

    // ------------------------------------------------------------------------
    // PLANS
    // ------------------------------------------------------------------------
    function logic [11:0] layer_word(int code, int ss);
      return {2'(code), 10'(ss)};
    endfunction

    // One module per layer, apart from the sector's, whose superstrip is its strip
    task load_plan_modules();
      logic [127:0] beats[$];
      free_modules(plan_module, beats);
      env.load(beats);
    endtask

    task load_plan(road_plan plan);
      logic [127:0] beats[$];
      foreach (plan.ids[r]) begin
        env.road_taken[plan.ids[r]] = 1;
        beats.push_back(pattern_beat(plan.ids[r], plan.words[r], 1'b1));
      end
      env.load(beats);
    endtask

    // Distinct z strips keep the words of a superstrip apart
    function tb_event plan_event(road_plan plan);
      tb_event ev = new(next_id++);
      for (int layer = 0; layer < LAYERS; layer++) begin
        for (int ss = 0; ss < SUPERSTRIPS; ss++) begin
          for (int z = 0; z < plan.stubs[layer][ss]; z++) begin
            ev.layer[layer].stubs.push_back(stub_word(plan_module[layer], ss, z, $urandom % 32));
          end
        end
        ev.skew[layer] = $urandom % 4;
      end
      ev.shuffle_stubs();
      return ev;
    endfunction

    // Roads of per_road combinations, as many as the cap takes. Each has a list of its own on
    // one layer, the layers in turn, and one shared stub on the others.
    function road_plan rows_plan(int per_road, int region);
      road_plan plan = new();
      int common = region * REGION_SS;
      int roads = env.comb_cap / per_road;
      for (int j = 0; j < roads; j++) begin
        int heavy = j % LAYERS;
        int list = common + 1 + j / LAYERS;
        logic [71:0] words;
        for (int layer = 0; layer < LAYERS; layer++) begin
          words[12*layer+:12] = layer_word(0, layer == heavy ? list : common);
          if (layer != heavy) plan.stubs[layer][common] = 1;
        end
        plan.stubs[heavy][list] = per_road;
        plan.add_road(region * REGION_ROADS + j, words, per_road);
      end
      return plan;
    endfunction

    // Single roads (S) and roads of 16 (H) in the order given. A road of 16 has two full
    // superstrips on one layer, the layers in turn.
    function road_plan light_heavy_plan(string order, int region);
      road_plan plan = new();
      int common = region * REGION_SS;
      int single = common + 2;
      int pair = common + 2 + 2 * SINGLE_KINDS;
      int heavies = 0;
      int singles = 0;
      for (int j = 0; j < order.len(); j++) begin
        logic [71:0] words;
        if (order[j] == "H") begin
          int heavy = heavies % LAYERS;
          int base = pair + 2 * heavy;
          for (int layer = 0; layer < LAYERS; layer++) begin
            words[12*layer+:12] = layer == heavy ? layer_word(1, base) : layer_word(0, common);
            if (layer != heavy) plan.stubs[layer][common] = 1;
          end
          plan.stubs[heavy][base]   = SS_CAP;
          plan.stubs[heavy][base+1] = SS_CAP;
          plan.add_road(region * REGION_ROADS + j, words, 2 * SS_CAP);
          heavies++;
        end else begin
          int ss = single + singles % SINGLE_KINDS;
          for (int layer = 0; layer < LAYERS; layer++) begin
            words[12*layer+:12]   = layer_word(0, ss);
            plan.stubs[layer][ss] = 1;
          end
          plan.add_road(region * REGION_ROADS + j, words, 1);
          singles++;
        end
      end
      return plan;
    endfunction

    // Roads whose layer-0 stubs sit in one list of up to eight, or in a pair of lists for more,
    // spread over the given number of lists
    function road_plan lists_plan(int per_road, int lists, int region);
      road_plan plan = new();
      int common = region * REGION_SS;
      int first = common + 2;
      int roads = env.comb_cap / per_road;
      for (int j = 0; j < roads; j++) begin
        int list = j % lists;
        logic [71:0] words;
        if (per_road > SS_CAP) begin
          words[11:0] = layer_word(1, first + 2 * list);
          plan.stubs[0][first+2*list] = SS_CAP;
          plan.stubs[0][first+2*list+1] = per_road - SS_CAP;
        end else begin
          words[11:0] = layer_word(0, first + list);
          plan.stubs[0][first+list] = per_road;
        end
        for (int layer = 1; layer < LAYERS; layer++) begin
          words[12*layer+:12] = layer_word(0, common);
          plan.stubs[layer][common] = 1;
        end
        plan.add_road(region * REGION_ROADS + j, words, per_road);
      end
      return plan;
    endfunction

    // Roads wild on layers 2 to 5, so they match every event that has their layer-0 and layer-1
    // stubs and have no combination
    function road_plan unfittable_plan(int region);
      road_plan plan = new();
      int common = region * REGION_SS;
      for (int j = 0; j < UNFITTABLE_ROADS; j++) begin
        int ss = common + 1 + j % SINGLE_KINDS;
        logic [71:0] words;
        for (int layer = 0; layer < LAYERS; layer++) begin
          words[12*layer+:12] = layer < 2 ? layer_word(0, ss) :
              layer_word(3, $urandom % SUPERSTRIPS);
          if (layer < 2) plan.stubs[layer][ss] = 1;
        end
        plan.add_road(region * REGION_ROADS + j, words, 0);
      end
      return plan;
    endfunction

    // ------------------------------------------------------------------------
    // MEASUREMENT
    // ------------------------------------------------------------------------
    function bit take_passes(ref_event ev, output comb_pass_t roads, output comb_pass_t combs);
      bit road_seen = comb_timing::take(0, ev.slot, roads);
      bit comb_seen = comb_timing::take(1, ev.slot, combs);
      if (!road_seen) env.fail({ev.name(), ": no roads seen entering comb"});
      if (!comb_seen) env.fail({ev.name(), ": no end marker seen leaving comb"});
      return road_seen && comb_seen;
    endfunction

    function string pass_text(ref_event ev, comb_pass_t roads, comb_pass_t combs);
      return $sformatf(
          "%s: %0d roads in at %0d to %0d, %0d combinations out at %0d to %0d",
          ev.name(),
          roads.items,
          roads.first - ev.t_open,
          roads.last - ev.t_open,
          combs.items,
          combs.first - ev.t_open,
          combs.last - ev.t_open
      );
    endfunction

    // Prints comb's timing of each event and fails on a stage deadline bit. In a stream of like
    // events (steady), comb's end marker must keep its distance from the opening, which holds
    // comb to one event per period.
    function void measure(string label, int first, int events, bit steady);
      longint latency[$];
      longint ends[$];
      longint previous_end = -1;
      for (int k = 0; k < events; k++) begin
        ref_event   ev = find_event(first + k);
        comb_pass_t roads;
        comb_pass_t combs;
        if (ev == null) begin
          env.fail($sformatf("%s: event %0d of the stream not accepted", label, k));
          continue;
        end
        for (int stage = 0; stage < 3; stage++) begin
          check_value($sformatf("deadline bit %0d of %s", ST_ENC_DEADLINE + stage, ev.name()),
                      ev.seen_trailer[48+ST_ENC_DEADLINE+stage], 0);
        end
        if (!take_passes(ev, roads, combs)) continue;
        if (previous_end < 0) $display("%s: %s", label, pass_text(ev, roads, combs));
        else
          $display(
              "%s: %s, %0d after the previous end marker",
              label,
              pass_text(
                  ev, roads, combs
              ),
              combs.last - previous_end
          );
        latency.push_back(combs.last - ev.t_open);
        ends.push_back(combs.last);
        previous_end = combs.last;
      end
      if (steady && ends.size() == events && events > SETTLE + 1) begin
        longint worst = latency[SETTLE];
        foreach (latency[k]) if (k >= SETTLE && latency[k] > worst) worst = latency[k];
        $display(
            "%s: %.1f comb cycles per event over events %0d to %0d, end marker %0d to %0d cycles after the opening",
            label, real'(ends[events-1] - ends[SETTLE]) / real'(events - 1 - SETTLE), SETTLE,
            events - 1, latency[SETTLE], worst);
        env.compared++;
        if (worst > latency[SETTLE] + DRIFT) begin
          env.fail($sformatf(
                   "%s: comb falls behind the stream, its end marker moves from %0d to %0d cycles after the opening",
                   label,
                   latency[SETTLE],
                   worst
                   ));
        end
      end
    endfunction

    // Stimulus check: the model's roads and combinations are the plan's
    function void check_plan(string label, road_plan plan, int first, int events);
      int roads = plan.ids.size() > ROAD_CAP ? ROAD_CAP : plan.ids.size();
      int granted = plan.total() > env.comb_cap ? env.comb_cap : plan.total();
      for (int k = 0; k < events; k++) begin
        ref_event ev = find_event(first + k);
        if (ev == null) continue;
        check_value({label, ": roads of ", ev.name()}, ev.roads.size(), roads);
        check_value({label, ": combinations of ", ev.name()}, ev.granted, granted);
        for (int r = 0; r < ev.roads.size() && r < roads; r++) begin
          if (ev.roads[r].road != plan.ids[r] || ev.wanted_count[r] != plan.combs[r]) begin
            env.fail($sformatf(
                     "%s: stimulus: road %0d of %s is %0d with %0d combinations, planned %0d with %0d",
                     label,
                     r,
                     ev.name(),
                     ev.roads[r].road,
                     ev.wanted_count[r],
                     plan.ids[r],
                     plan.combs[r]
                     ));
            break;
          end
        end
      end
    endfunction

    // Events of one plan at one event per period, checked against the plan and measured
    task plan_stream(string label, road_plan plan, int events);
      longint open;
      int first;
      comb_timing::clear();
      first = env.model.serial;
      open  = env.now + LEAD_IN;
      for (int i = 0; i < events; i++) begin
        env.send(plan_event(plan), open + i * PERIOD);
        env.wait_until(open + i * PERIOD + MIDWAY);
      end
      env.drain();
      check_plan(label, plan, first, events);
      measure(label, first, events, 1);
    endtask

    // Two events of the plan from idle, and comb's timing of the second
    task calibrate(road_plan plan);
      longint open;
      int first;
      ref_event ev;
      comb_pass_t roads;
      comb_pass_t combs;
      comb_timing::clear();
      first = env.model.serial;
      open  = env.now + LEAD_IN;
      for (int i = 0; i < 2; i++) env.send(plan_event(plan), open + i * PERIOD);
      env.drain();
      check_plan("calibration", plan, first, 2);
      ev = find_event(first);
      if (ev == null || !take_passes(ev, roads, combs)) return;
      ev = find_event(first + 1);
      if (ev == null || !take_passes(ev, roads, combs)) return;
      $display("calibration: %s", pass_text(ev, roads, combs));
      arrival_first = int'(roads.first - ev.t_open);
      arrival_last = int'(roads.last - ev.t_open);
      comb_end = int'(combs.last - ev.t_open);
    endtask

    function void check_one_trailer_each(int first);
      check_value("trailers against events accepted", env.model.event_counter[EC_TRAILERS],
                  env.model.event_counter[EC_ACCEPTED]);
      for (int serial = first; serial < env.model.serial; serial++) begin
        ref_event ev = find_event(serial);
        if (ev != null && ev.presented == 0) env.fail({ev.name(), ": no trailer taken"});
      end
    endfunction

    // ------------------------------------------------------------------------
    // RATE
    // ------------------------------------------------------------------------
    // Roads of 5 and of 3 combinations up to the cap, at 6/6
    task rows();
      road_plan fives;
      road_plan threes;
      start(8, 0, 0);
      load_plan_modules();
      fives  = rows_plan(5, 0);
      threes = rows_plan(3, 1);
      load_plan(fives);
      load_plan(threes);
      env.axil_write(REG_MAJORITY, 32'd6);
      env.axil_write(REG_DUP_THRESHOLD, 32'd0);
      env.set_run(1);
      plan_stream("roads of 5", fives, COMB_EVENTS);
      plan_stream("roads of 3", threes, COMB_EVENTS);
      env.check_counters();
    endtask

    // Single roads then roads of 16, the reverse, and a road of 16 ahead of 14 single roads
    // over and over, each up to the cap
    task light_heavy();
      int heavies = env.comb_cap / (2 * ROAD_COMB_CAP) + 1;
      int singles = env.comb_cap - 1 - ROAD_COMB_CAP * heavies;
      int groups = env.comb_cap / (ROAD_COMB_CAP + GROUP_SINGLES);
      string light_first = "";
      string heavy_first = "";
      string grouped = "";
      road_plan plans[3];
      for (int i = 0; i < singles; i++) light_first = {light_first, "S"};
      for (int i = 0; i < heavies; i++) begin
        light_first = {light_first, "H"};
        heavy_first = {heavy_first, "H"};
      end
      for (int i = 0; i < singles; i++) heavy_first = {heavy_first, "S"};
      for (int g = 0; g < groups; g++) begin
        grouped = {grouped, "H"};
        for (int i = 0; i < GROUP_SINGLES; i++) grouped = {grouped, "S"};
      end
      start(8, 0, 0);
      load_plan_modules();
      plans[0] = light_heavy_plan(light_first, 0);
      plans[1] = light_heavy_plan(heavy_first, 1);
      plans[2] = light_heavy_plan(grouped, 2);
      foreach (plans[p]) load_plan(plans[p]);
      env.axil_write(REG_MAJORITY, 32'd6);
      env.axil_write(REG_DUP_THRESHOLD, 32'd0);
      env.set_run(1);
      plan_stream($sformatf("%0d single roads then %0d of 16", singles, heavies), plans[0],
                  COMB_EVENTS);
      plan_stream($sformatf("%0d roads of 16 then %0d single", heavies, singles), plans[1],
                  COMB_EVENTS);
      plan_stream($sformatf("%0d groups of a road of 16 and %0d single", groups, GROUP_SINGLES),
                  plans[2], COMB_EVENTS);
      env.check_counters();
    endtask

    // Long lists on one layer: roads of 8 over 16 lists and over one list, roads of 16 over
    // pairs of lists
    task lists();
      road_plan plans[3];
      start(8, 0, 0);
      load_plan_modules();
      plans[0] = lists_plan(SS_CAP, 16, 0);
      plans[1] = lists_plan(SS_CAP, 1, 1);
      plans[2] = lists_plan(2 * SS_CAP, 8, 2);
      foreach (plans[p]) load_plan(plans[p]);
      env.axil_write(REG_MAJORITY, 32'd6);
      env.axil_write(REG_DUP_THRESHOLD, 32'd0);
      env.set_run(1);
      plan_stream("roads of 8 over 16 lists", plans[0], COMB_EVENTS);
      plan_stream("roads of 8 in one list", plans[1], COMB_EVENTS);
      plan_stream("roads of 16 over 8 pairs of lists", plans[2], COMB_EVENTS);
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // RANDOM MIX AT THE CAPS
    // ------------------------------------------------------------------------
    // Combinations that the stubs give the patterns at the mix's majority, as the
    // specification counts them. It only steers the stimulus, and the model decides.
    function int mix_combinations(road_plan patterns, int counts[LAYERS][MIX_SS]);
      int total = 0;
      int roads = 0;
      foreach (patterns.ids[r]) begin
        longint counted[LAYERS];
        int matched = 0;
        int missing = 0;
        longint combs;
        for (int layer = 0; layer < LAYERS; layer++) begin
          logic [11:0] word = patterns.words[r][12*layer+:12];
          int ss = int'(word[9:0]) - MIX_BASE;
          int found = 0;
          case (word[11:10])
            2'd0: found = counts[layer][ss];
            2'd1: found = counts[layer][ss&~1] + counts[layer][ss|1];
            2'd2: for (int i = 0; i < 4; i++) found += counts[layer][(ss&~3)+i];
            default: found = -1;
          endcase
          counted[layer] = found > COUNTED_STUBS ? COUNTED_STUBS : found > 0 ? found : 0;
          if (found != 0) matched++;
          if (found <= 0) missing++;
        end
        if (matched < MIX_MAJORITY) continue;
        roads++;
        if (roads > ROAD_CAP) break;
        if (missing >= 2) continue;
        combs = 1;
        for (int layer = 0; layer < LAYERS; layer++)
        if (counted[layer] > 0) combs *= counted[layer];
        if (missing == 0) begin
          for (int out = 0; out < LAYERS; out++) begin
            longint left = 1;
            for (int layer = 0; layer < LAYERS; layer++) if (layer != out) left *= counted[layer];
            combs += left;
          end
        end
        total += combs > ROAD_COMB_CAP ? ROAD_COMB_CAP : int'(combs);
      end
      return total;
    endfunction

    // Random patterns over a few superstrips per layer, at every don't-care code, and events
    // whose stubs give more combinations than the cap
    task mix();
      int patterns_total = env.banks * env.patterns_per_bank;
      int count = env.banks > 2 ? 600 : 400;
      int events = env.banks > 2 ? COMB_EVENTS : 12;
      int step = 2 * patterns_total / count - 1;
      road_plan patterns = new();
      road_plan stubs[$];
      longint open;
      int first;
      int id = 0;
      int road_capped = 0;
      int road_comb_capped = 0;
      start(8, 0, 0);
      load_plan_modules();

      // Patterns in ascending road ID over every bank
      while (patterns.ids.size() < count) begin
        logic [71:0] words;
        id += 1 + $urandom % step;
        if (id >= patterns_total) break;
        for (int layer = 0; layer < LAYERS; layer++) begin
          int pick = $urandom % 100;
          int code = pick < 70 ? 0 : pick < 88 ? 1 : pick < 97 ? 2 : 3;
          words[12*layer+:12] = layer_word(code, MIX_BASE + $urandom % MIX_SS);
        end
        patterns.add_road(id, words, 0);
      end
      load_plan(patterns);

      // Stubs of each event, denser until the cap is passed
      for (int i = 0; i < events; i++) begin
        road_plan plan = new();
        int counts[LAYERS][MIX_SS];
        int heavy = 10 + $urandom % 40;
        int fill = 20 + $urandom % 30;
        int total = 0;
        for (int tries = 0; tries < MIX_TRIES && total <= env.comb_cap; tries++) begin
          for (int layer = 0; layer < LAYERS; layer++) begin
            for (int k = 0; k < MIX_SS; k++) begin
              counts[layer][k] = ($urandom % 100) >= fill ? 0 :
                  ($urandom % 100) < heavy ? 2 + $urandom % (SS_CAP - 1) : 1;
            end
          end
          total = mix_combinations(patterns, counts);
          if (fill < 100) fill++;
        end
        if (total <= env.comb_cap) env.fail("stimulus: no mix of stubs passes the cap");
        for (int layer = 0; layer < LAYERS; layer++) begin
          for (int k = 0; k < MIX_SS; k++) plan.stubs[layer][MIX_BASE+k] = counts[layer][k];
        end
        stubs.push_back(plan);
      end
      env.set_run(1);

      comb_timing::clear();
      first = env.model.serial;
      open  = env.now + LEAD_IN;
      foreach (stubs[i]) begin
        env.send(plan_event(stubs[i]), open + i * PERIOD);
        env.wait_until(open + i * PERIOD + MIDWAY);
      end
      env.drain();
      for (int k = 0; k < events; k++) begin
        ref_event ev = find_event(first + k);
        if (ev == null) continue;
        check_value({"combination cap of ", ev.name()}, ev.status[ST_COMB_CAP], 1);
        road_capped += ev.status[ST_ROAD_CAP];
        road_comb_capped += ev.status[ST_ROAD_COMB_CAP];
      end
      $display(
          "mix: %0d events at the combination cap, %0d at the road cap, %0d with a road past 16",
          events, road_capped, road_comb_capped);
      measure("mix", first, events, 0);
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // EVENTS WITHOUT COMBINATIONS
    // ------------------------------------------------------------------------
    // Empty events and events of unfittable roads between events at the cap. Bank 1 holds a
    // road wild on every layer and is enabled for the second part, where an empty event has
    // that road alone.
    task gaps();
      string kinds = "FEFUFEEFFEFUFEF";
      localparam int FIRST_PART = 8;
      int wildcard_road = env.patterns_per_bank + 3;
      logic [71:0] wildcard_words;
      road_plan full;
      road_plan unfittable;
      road_plan empty = new();
      longint open;
      int first;
      start(8, 0, 0);
      load_plan_modules();
      full = rows_plan(4, 0);
      unfittable = unfittable_plan(1);
      load_plan(full);
      load_plan(unfittable);
      for (int layer = 0; layer < LAYERS; layer++) begin
        wildcard_words[12*layer+:12] = layer_word(3, $urandom % SUPERSTRIPS);
      end
      env.road_taken[wildcard_road] = 1;
      env.load('{pattern_beat(wildcard_road, wildcard_words, 1'b1)});
      env.axil_write(REG_MAJORITY, 32'd6);
      env.axil_write(REG_BANK_ENABLE, 32'd1);
      env.set_run(1);

      comb_timing::clear();
      first = env.model.serial;
      open  = env.now + LEAD_IN;
      for (int i = 0; i < kinds.len(); i++) begin
        road_plan plan = kinds[i] == "F" ? full : kinds[i] == "U" ? unfittable : empty;
        env.send(plan_event(plan), open + i * PERIOD);
        if (i == FIRST_PART - 1) begin
          write_midway(open + i * PERIOD, REG_BANK_ENABLE, (32'd1 << env.banks) - 1);
        end else begin
          env.wait_until(open + i * PERIOD + MIDWAY);
        end
      end
      env.drain();

      // Stimulus: roads and combinations of each kind
      for (int k = 0; k < kinds.len(); k++) begin
        ref_event ev = find_event(first + k);
        int wild_road = k >= FIRST_PART;
        int roads = wild_road + (kinds[k] == "F" ? full.ids.size() :
            kinds[k] == "U" ? unfittable.ids.size() : 0);
        if (ev == null) begin
          env.fail($sformatf("event %0d of the gaps not accepted", k));
          continue;
        end
        check_value({"roads of ", ev.name()}, ev.roads.size(), roads);
        check_value({"combinations of ", ev.name()}, ev.granted,
                    kinds[k] == "F" ? env.comb_cap : 0);
        check_value({"unfittable roads of ", ev.name()}, ev.unfittable,
                    roads - (kinds[k] == "F" ? full.ids.size() : 0));
      end
      check_value("events accepted", env.model.serial - first, kinds.len());
      check_one_trailer_each(first);
      measure("gaps", first, kinds.len(), 0);
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // DEADLINE, FLUSH AND RESET IN COMB
    // ------------------------------------------------------------------------
    // The comb deadline lowered for one event at a time, and restored for the next: below the
    // first road's arrival, among the roads, and after the last road while comb still sends.
    // Cut events are checked against the cut rules, and every other event exactly.
    task comb_deadline();
      localparam int EVENTS = 8;
      localparam int MARGIN = 16;
      regs_t defaults = reset_regs(env.banks);
      road_plan full;
      int low[EVENTS];
      longint open;
      int first;
      start(8, 0, 0);
      load_plan_modules();
      full = rows_plan(4, 0);
      load_plan(full);
      env.axil_write(REG_MAJORITY, 32'd6);
      env.set_run(1);
      calibrate(full);

      foreach (low[i]) low[i] = 0;
      low[1] = arrival_first - MARGIN;
      low[3] = (arrival_first + arrival_last) / 2;
      low[5] = (arrival_last + comb_end) / 2;
      $display("comb deadlines %0d, %0d and %0d; roads arrive at %0d to %0d, end marker at %0d",
               low[1], low[3], low[5], arrival_first, arrival_last, comb_end);
      if (low[1] < 1 || low[3] <= arrival_first || low[5] <= arrival_last + 1
          || low[5] >= comb_end - 1) begin
        env.fail("stimulus: comb's timing leaves no room for the lowered deadlines");
      end

      env.loose_stages = 1;
      comb_timing::clear();
      first = env.model.serial;
      open  = env.now + LEAD_IN;
      for (int i = 0; i < EVENTS; i++) env.send(plan_event(full), open + i * PERIOD);
      for (int i = 0; i < EVENTS; i++) begin
        if (i + 1 < EVENTS && low[i+1] > 0) begin
          write_midway(open + i * PERIOD, REG_COMB_DEADLINE, 32'(low[i+1]));
        end else if (low[i] > 0) begin
          write_midway(open + i * PERIOD, REG_COMB_DEADLINE, 32'(defaults.comb_deadline));
        end
      end
      env.drain();

      for (int k = 0; k < EVENTS; k++) begin
        ref_event   ev = find_event(first + k);
        comb_pass_t roads;
        comb_pass_t combs;
        if (ev == null) begin
          env.fail($sformatf("event %0d of the deadline stream not accepted", k));
          continue;
        end
        check_value({"comb deadline of ", ev.name()}, ev.snap.comb_deadline,
                    low[k] > 0 ? low[k] : defaults.comb_deadline);
        check_value({"comb deadline bit of ", ev.name()}, ev.seen_trailer[48+ST_COMB_DEADLINE],
                    low[k] > 0);
        check_value({"encoder deadline bit of ", ev.name()}, ev.seen_trailer[48+ST_ENC_DEADLINE],
                    0);
        check_value({"dup deadline bit of ", ev.name()}, ev.seen_trailer[48+ST_DUP_DEADLINE], 0);
        if (!take_passes(ev, roads, combs)) continue;
        $display("deadline: %s", pass_text(ev, roads, combs));
        if (k == 1) begin
          if (roads.first - ev.t_open <= low[k]) begin
            env.fail({"stimulus: the first road of ", ev.name(), " came before its comb deadline"});
          end
          check_value({"combinations sent for ", ev.name(), ", cut before its roads came"},
                      combs.items, 0);
        end else if (k == 3) begin
          if (roads.first - ev.t_open >= low[k] || roads.last - ev.t_open <= low[k]) begin
            env.fail({"stimulus: the comb deadline of ", ev.name(), " is not among its roads"});
          end
        end else if (k == 5 && roads.last - ev.t_open >= low[k]) begin
          env.fail({"stimulus: the comb deadline of ", ev.name(), " is not after its last road"});
        end
      end
      check_one_trailer_each(first);
      env.check_counters();
    endtask

    // Offsets from an opening that keep a register write clear of the output starts, which fall
    // in the first cycles of the 144-cycle grid
    function int clear_of_output(int offset);
      localparam int GUARD = 12;
      while (offset % PERIOD < GUARD || offset % PERIOD > PERIOD - GUARD) offset += GUARD;
      return offset;
    endfunction

    // Soft flushes while comb takes the roads of an event, while it sends combinations after
    // them, and just before the roads come. The flushes are six events apart, so the events
    // opened after one are past their output start at the next, and are compared exactly.
    task comb_flush();
      localparam int EVENTS = 19;
      localparam int FLUSHES = 3;
      int flush_event[FLUSHES] = '{3, 9, 15};
      int flush_at[FLUSHES];
      longint flushed_at[FLUSHES];
      road_plan full;
      longint open;
      int first;
      int flushed = 0;
      start(8, 0, 0);
      load_plan_modules();
      full = rows_plan(4, 0);
      load_plan(full);
      env.axil_write(REG_MAJORITY, 32'd6);
      env.set_run(1);
      calibrate(full);
      flush_at[0] = clear_of_output((arrival_first + arrival_last) / 2);
      flush_at[1] = clear_of_output((arrival_last + comb_end) / 2);
      flush_at[2] = clear_of_output(arrival_first - 8);

      first = env.model.serial;
      open = env.now + LEAD_IN;
      for (int i = 0; i < EVENTS; i++) env.send(plan_event(full), open + i * PERIOD);
      for (int f = 0; f < FLUSHES; f++) begin
        env.wait_until(open + flush_event[f] * PERIOD + flush_at[f]);
        env.axil_write(REG_CTRL, (32'd1 << CTRL_RUN) | (32'd1 << CTRL_FLUSH));
        flushed_at[f] = env.now;
        $display("%0d: flush %0d cycles after the opening of event %0d", env.now,
                 env.now - open - flush_event[f] * PERIOD, flush_event[f]);
      end
      env.drain();

      // Each flush hit the event in comb, and the next event opened is exact
      for (int f = 0; f < FLUSHES; f++) begin
        ref_event hit = find_event(first + flush_event[f]);
        ref_event next = null;
        for (int k = 0; k < EVENTS && next == null; k++) begin
          ref_event ev = find_event(first + k);
          if (ev != null && ev.t_open > flushed_at[f]) next = ev;
        end
        if (hit == null || !hit.flushed)
          env.fail($sformatf("flush %0d missed event %0d", f, flush_event[f]));
        if (next == null) begin
          env.fail($sformatf("no event opened after flush %0d", f));
        end else begin
          check_value({"flushed bit of ", next.name()}, next.flushed, 0);
          check_value({"combinations compared for ", next.name()}, next.combs_checked, 1);
          check_value({"fitted tracks compared for ", next.name()}, next.tracks_checked, 1);
        end
      end
      for (int k = 0; k < EVENTS; k++) begin
        ref_event ev = find_event(first + k);
        if (ev != null && ev.flushed) flushed++;
      end
      $display("%0d of %0d events flushed", flushed, EVENTS);
      check_value("events accepted", env.model.serial - first, EVENTS);
      check_one_trailer_each(first);
      env.check_counters();
    endtask

    // Reset while comb sends the combinations of the last of four events. In the first cycle
    // after reset a header waits on every link, a loader beat restores a loaded bit, and a
    // register write and read are presented. The stream after reset is exact and on rate.
    task comb_reset();
      road_plan full;
      logic [127:0] beats[$];
      logic [31:0] value;
      tb_event late;
      longint open;
      longint reset_at;
      int first;
      start(8, 0, 0);
      load_plan_modules();
      full = rows_plan(4, 0);
      load_plan(full);
      env.axil_write(REG_MAJORITY, 32'd6);
      env.set_run(1);
      calibrate(full);

      open = env.now + LEAD_IN;
      for (int i = 0; i < 4; i++) env.send(plan_event(full), open + i * PERIOD);
      reset_at = open + 3 * PERIOD + (arrival_last + comb_end) / 2;
      late = plan_event(full);
      foreach (late.skew[layer]) late.skew[layer] = 0;
      env.send(late, reset_at + RESET_LENGTH - 4);
      env.wait_until(reset_at);
      if (env.model.busy.size() < 3) begin
        env.fail($sformatf("stimulus: %0d events busy as reset starts", env.model.busy.size()));
      end
      env.reset_in_traffic(RESET_LENGTH);
      for (int layer = 0; layer < LAYERS; layer++) begin
        if (env.stub_queue[layer].size() == 0 || env.stub_queue[layer][0].kind != BEAT_HEADER
            || env.stub_queue[layer][0].cycle > env.now) begin
          env.fail($sformatf("stimulus: no header waits on layer %0d as reset ends", layer));
        end
      end

      // First cycle: a header on every link, a loader beat, a write and a read
      env.loader_queue.push_back(pattern_beat(full.ids[0], full.words[0], 1'b1));
      write_and_read(REG_MAJORITY, 32'd6, REG_DUP_THRESHOLD, value);
      check_value("DUP_THRESHOLD after reset", value, 3);
      env.wait_inputs();
      repeat (4) @(posedge env.vif.clk);
      check_value("refused events after reset", env.model.event_counter[EC_REFUSED], 1);

      // Loaded bits again, then a measured stream
      for (int r = 1; r < full.ids.size(); r++) begin
        beats.push_back(pattern_beat(full.ids[r], full.words[r], 1'b1));
      end
      env.load(beats);
      env.set_run(1);
      first = env.model.serial;
      plan_stream("after reset", full, COMB_EVENTS);
      check_value("events accepted after reset", env.model.serial - first, COMB_EVENTS);
      check_one_trailer_each(first);
      env.check_counters();
    endtask
  endclass

  // ==========================================================================
  // COMB ROAD SHAPES, DEAL AND LATE CLOSE
  // ==========================================================================
  class tb_comb_shape_tests extends tb_comb_tests;
    localparam int SHAPE_KINDS = 8;
    localparam int BEFORE_CLOSE = 3;  // events of the stream ahead of the late-closed one
    localparam int AFTER_CLOSE = 3;

    function new(tb_env env);
      super.new(env);
    endfunction

    task run(string name);
      case (name)
        "top_comb_pairs": pairs();
        "top_comb_shapes": shapes();
        "top_comb_grant_cut": grant_cut();
        "top_comb_deal": deal();
        "top_comb_late_close": late_close();
        default: begin
          super.run(name);
          return;
        end
      endcase
      env.finish();
    endtask

    // ------------------------------------------------------------------------
    // PLANS
    // ------------------------------------------------------------------------
    // The k-th layer in turn, passing over the wild layer
    function int rotate(int k, int wild);
      int layer = k % (wild < 0 ? LAYERS : LAYERS - 1);
      return wild >= 0 && layer >= wild ? layer + 1 : layer;
    endfunction

    // Roads in the order given, one letter each:
    //   S  single road
    //   H  16 over two lists of eight on one layer
    //   Q  16 as 4 x 4 over two layers of one list each
    //   E  8 in one list on one layer
    //   U  no combination (wild on layers 2 to 5)
    //   A  six single layers, 7 with the left-out combinations
    //   B  two stubs on one layer, 13 with the left-out combinations
    //   C  four stubs on one layer, 25 with the left-out combinations, 16 granted
    // A, B and C count the left-out combinations, so they need a majority below 6. The wild
    // layer, if any, is a wildcard in every road and sends no stubs.
    function road_plan shape_plan(string order, int region, int wild = -1);
      road_plan plan = new();
      int base = region * REGION_SS;
      int common = base;
      int single = base + 2;
      int pair = base + 10;
      int square = base + 22;
      int eight = base + 24;
      int unfit = base + 28;
      int leave = base + 36;
      int two = base + 44;
      int four = base + 46;
      int count[byte];
      for (int j = 0; j < order.len(); j++) begin
        byte kind = order[j];
        int k = count.exists(kind) ? count[kind] : 0;
        int heavy = rotate(k, wild);
        int second = rotate(k + 1, wild);
        int combs;
        logic [71:0] words;
        for (int layer = 0; layer < LAYERS; layer++) begin
          int ss = common;
          int code = 0;
          int stubs = 1;
          case (kind)
            "S": ss = single + k % SHAPE_KINDS;
            "H":
            if (layer == heavy) begin
              ss = pair + 2 * heavy;
              code = 1;
              stubs = SS_CAP;
            end
            "Q":
            if (layer == heavy || layer == second) begin
              ss = square;
              stubs = 4;
            end
            "E":
            if (layer == heavy) begin
              ss = eight + (k / LAYERS) % 4;
              stubs = SS_CAP;
            end
            "U":
            if (layer < 2) ss = unfit + k % SHAPE_KINDS;
            else code = 3;
            "A": ss = leave + k % SHAPE_KINDS;
            "B":
            if (layer == heavy) begin
              ss = two;
              stubs = 2;
            end
            "C":
            if (layer == heavy) begin
              ss = four;
              stubs = 4;
            end
            default: env.fail($sformatf("stimulus: no road shape %c", kind));
          endcase
          if (layer == wild) code = 3;
          words[12*layer+:12] = layer_word(code, code == 3 ? 0 : ss);
          if (code == 1) begin
            plan.stubs[layer][ss]   = stubs;
            plan.stubs[layer][ss+1] = stubs;
          end else if (code != 3) begin
            plan.stubs[layer][ss] = stubs;
          end
        end
        case (kind)
          "S": combs = 1;
          "H", "Q", "C": combs = ROAD_COMB_CAP;
          "E": combs = SS_CAP;
          "A": combs = 1 + LAYERS;
          "B": combs = 2 + 1 + 2 * (LAYERS - 1);
          default: combs = 0;
        endcase
        plan.add_road(region * REGION_ROADS + j, words, combs);
        count[kind] = k + 1;
      end
      return plan;
    endfunction

    // The lead roads, then copies of a unit of roads as many as the combination cap and the road
    // cap take. With spill set, one more unit passes the combination cap.
    function string repeated(string lead, int lead_combs, string unit, int unit_combs,
                             bit spill = 0);
      string order = lead;
      int total = lead_combs;
      while (order.len() + unit.len() <= ROAD_CAP
             && (total + unit_combs <= env.comb_cap || (spill && total < env.comb_cap))) begin
        order = {order, unit};
        total += unit_combs;
      end
      return order;
    endfunction

    function string letters(string letter, int count);
      string text = "";
      for (int i = 0; i < count; i++) text = {text, letter};
      return text;
    endfunction

    task setup_stream(int majority);
      env.axil_write(REG_MAJORITY, 32'(majority));
      env.axil_write(REG_DUP_THRESHOLD, 32'd0);
    endtask

    // ------------------------------------------------------------------------
    // RATE
    // ------------------------------------------------------------------------
    // Roads of 16 over two lists of eight among single roads, and such a road first and last
    task pairs();
      road_plan plans[2];
      start(8, 0, 0);
      load_plan_modules();
      plans[0] = shape_plan(repeated("", 0, {"H", letters("S", 7)}, ROAD_COMB_CAP + 7), 0);
      plans[1] = shape_plan(
          repeated(
              "H", ROAD_COMB_CAP, {letters("S", GROUP_SINGLES), "H"}, GROUP_SINGLES + ROAD_COMB_CAP
          ),
          1
      );
      foreach (plans[p]) load_plan(plans[p]);
      setup_stream(6);
      env.set_run(1);
      plan_stream("a road of 16 on two lists among 7 single roads", plans[0], COMB_EVENTS);
      plan_stream("a road of 16 on two lists first, last and after 14 single roads", plans[1],
                  COMB_EVENTS);
      env.check_counters();
    endtask

    // Roads of 16 as 4 x 4, roads of 8 on one list between single roads, and roads with their
    // left-out combinations at majority 5, the last of them cut at the grant
    task shapes();
      road_plan plans[3];
      start(8, 0, 0);
      load_plan_modules();
      plans[0] = shape_plan(repeated("", 0, "Q", ROAD_COMB_CAP), 0);
      plans[1] = shape_plan(repeated("", 0, "ES", SS_CAP + 1), 1);
      plans[2] = shape_plan(repeated("", 0, "ABC", 7 + 13 + ROAD_COMB_CAP, 1), 2);
      foreach (plans[p]) load_plan(plans[p]);
      setup_stream(6);
      env.set_run(1);
      plan_stream("roads of 16 as 4 x 4", plans[0], COMB_EVENTS);
      plan_stream("roads of 8 on one list between single roads", plans[1], COMB_EVENTS);
      setup_stream(5);
      plan_stream("roads of 7, 13 and 16 with left-out combinations", plans[2], COMB_EVENTS);
      env.check_counters();
    endtask

    // The combination cap reached inside a road of 16, over two lists and as 4 x 4, with roads
    // after it that are granted nothing
    task grant_cut();
      road_plan plans[2];
      start(8, 0, 0);
      load_plan_modules();
      plans[0] = shape_plan({repeated(letters("S", 7), 7, "H", ROAD_COMB_CAP, 1), "HH"}, 0);
      plans[1] = shape_plan({repeated(letters("S", 5), 5, "Q", ROAD_COMB_CAP, 1), "QQ"}, 1);
      foreach (plans[p]) load_plan(plans[p]);
      setup_stream(6);
      env.set_run(1);
      plan_stream("cap inside a road of 16 on two lists", plans[0], COMB_EVENTS);
      plan_stream("cap inside a road of 16 as 4 x 4", plans[1], COMB_EVENTS);
      env.check_counters();
    endtask

    // The two mixes that put every heavy road on one lane when the deal gives the first road of a
    // cycle the lightest lane
    task deal();
      road_plan plans[2];
      start(8, 0, 0);
      load_plan_modules();
      plans[0] = shape_plan(repeated("", 0, {"SH", letters("S", 12)}, ROAD_COMB_CAP + 13), 0);
      plans[1] = shape_plan(repeated("", 0, "SHUUUU", ROAD_COMB_CAP + 1), 1);
      foreach (plans[p]) load_plan(plans[p]);
      setup_stream(6);
      env.set_run(1);
      plan_stream("a single road, a road of 16 and 12 single roads", plans[0], COMB_EVENTS);
      plan_stream("a single road, a road of 16 and 4 roads without combinations", plans[1],
                  COMB_EVENTS);
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // LATE CLOSE
    // ------------------------------------------------------------------------
    // Single roads then roads of 16, with 64 tracks kept, in a stream. One event loses the
    // trailer of a live layer and is closed by the input deadline. Its trailer must still leave
    // on time, any cut must carry the bit of its stage, and the events after it must be exact
    // and uncut. The lost layer is wild in every road, so the roads are the same whether it is
    // valid or not, and the next event opens after the input deadline so that no header closes
    // the layer first.
    task late_close();
      int heavies = env.comb_cap / (2 * ROAD_COMB_CAP) + 1;
      int singles = env.comb_cap - 1 - ROAD_COMB_CAP * heavies;
      int lost = LAYERS - 1;
      int late = BEFORE_CLOSE;
      regs_t defaults = reset_regs(env.banks);
      road_plan plan;
      ref_event ev;
      comb_pass_t roads;
      comb_pass_t combs;
      dup_pass_t pass;
      longint open;
      int first;
      start(8, 0, 0);
      load_plan_modules();
      plan = shape_plan({letters("S", singles), letters("H", heavies)}, 0, lost);
      load_plan(plan);
      setup_stream(5);
      env.set_run(1);
      env.loose_stages = 1;

      comb_timing::clear();
      dup_timing::passes.delete();
      first = env.model.serial;
      open = env.now + LEAD_IN;
      env.cut_at_defaults[first+late] = 1;
      for (int i = 0; i <= BEFORE_CLOSE + AFTER_CLOSE; i++) begin
        tb_event sent = plan_event(plan);
        longint  at = open + i * PERIOD + (i > late ? PERIOD : 0);
        if (i == late) sent.layer[lost].trailer_loss = 2;
        env.send(sent, at);
        env.wait_until(at + MIDWAY);
        // The late-closed event's roads are checked against the plan once its input has closed
        // and before its trailer, where a cut replaces them by those that were sent
        if (i == late + 1) check_plan("late close", plan, first + late, 1);
      end
      env.drain();

      check_plan("late close", plan, first, late);
      check_plan("late close", plan, first + late + 1, AFTER_CLOSE);
      ev = find_event(first);
      if (ev != null)
        check_value({"tracks kept by the model in ", ev.name()}, ev.kept.size(), TRACK_CAP);
      measure("before the late close", first, BEFORE_CLOSE, 1);

      // The late-closed event
      ev = find_event(first + late);
      if (ev == null) begin
        env.fail("late-closed event not accepted");
      end else begin
        bit timed = dup_timing::take(ev.slot, pass);
        check_value({"input deadline bit of ", ev.name()}, ev.seen_trailer[48+ST_INPUT_DEADLINE],
                    1);
        check_value({"late bit of ", ev.name()}, ev.seen_trailer[48+ST_LATE], 0);
        check_value({"trailer time of ", ev.name()}, ev.presented - ev.t_open,
                    defaults.out_latency);
        if (!timed) env.fail({ev.name(), ": no pass through duplicate removal seen"});
        if (take_passes(ev, roads, combs) && timed) begin
          $display(
              "late close: %s, comb end marker at %0d, dup end at %0d, records at %0d to %0d, trailer at %0d, deadline bits %b, %0d of %0d records",
              pass_text(ev, roads, combs), combs.last - ev.t_open, pass.end_out - ev.t_open,
              ev.records_first - ev.t_open, ev.records_last - ev.t_open, ev.presented - ev.t_open,
              ev.seen_trailer[48+ST_DUP_DEADLINE-:3], ev.seen_records.size() / 2, TRACK_CAP);
        end
      end

      measure("after the late close", first + late + 1, AFTER_CLOSE, 1);
      check_one_trailer_each(first);
      env.check_counters();
    endtask
  endclass

  // ==========================================================================
  // PATTERN USAGE COUNTS
  // ==========================================================================
  class tb_count_tests extends tb_comb_shape_tests;
    localparam int UNLOADED_SAMPLE = 48;  // never-loaded patterns read at the end of a test
    localparam int POLL_LIMIT = 400;
    // Cycles after an opening in which the banks scan the event in a stream, by the
    // microarchitecture's timing, for placing flushes and reset
    localparam int SCAN_FIRST = 140;
    localparam int SCAN_LAST = 265;
    localparam int COUNT_RESET_LENGTH = 16;
    localparam int LONG_WAIT = 64;  // read cycles that show a wait for a scan
    // Offsets from the send of an event at which timed reads write their address
    localparam int READ_FIRST = 70;
    localparam int READ_STEP = 40;
    localparam int READ_STEPS = 6;

    int wildcards[$];  // one all-wildcard pattern per bank
    int reads;
    int read_cycles_max;
    int long_waits;
    bit read_all;

    function new(tb_env env);
      super.new(env);
      reads = 0;
      read_cycles_max = 0;
      long_waits = 0;
      read_all = 0;
    endfunction

    task run(string name);
      case (name)
        "top_count_stream": count_stream(40, 0);
        "top_count_errors": count_stream(40, 45);
        "top_count_stream_large": count_stream(8, 0);
        "top_count_full": begin
          read_all = 1;
          count_stream(16, 0);
        end
        "top_count_rate": count_rate(env.banks > 2 ? 4 : 10);
        "top_count_wildcard": wildcard_counts();
        "top_count_settings": settings();
        "top_count_flush": flush_and_deadlines();
        "top_count_reset": reset_in_scan();
        "top_count_masked": masked_banks();
        "top_count_busy_read": busy_reads();
        "top_count_kinds": count_kinds();
        "top_snapshot_edge": snapshot_edge();
        default: begin
          super.run(name);
          return;
        end
      endcase
      foreach (env.model.scanned[i])
        env.coverage.sample_usage_scan(env.model.scanned[i], env.banks);
      $display("%0d usage reads, the longest done at most %0d cycles after its address write",
               reads, read_cycles_max);
      $display("%0d usage reads done %0d or more cycles after their address write", long_waits,
               LONG_WAIT);
      env.finish();
    endtask

    // ------------------------------------------------------------------------
    // REGISTER ACCESS
    // ------------------------------------------------------------------------
    // Returns the cycle in which the write took effect
    task setting_write(logic [11:0] address, logic [31:0] data, output longint effect);
      bit aw_done = 0;
      bit w_done = 0;
      int cycles = 0;
      effect = -1;
      while (env.axil_busy) @(posedge env.vif.clk);
      env.axil_busy = 1;
      @(negedge env.vif.clk);
      env.open_write(address, data);
      env.vif.axil_awaddr  = address;
      env.vif.axil_awprot  = 3'($urandom);
      env.vif.axil_wdata   = data;
      env.vif.axil_wstrb   = 4'hF;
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
      if (env.vif.axil_bresp != 2'b00)
        env.fail($sformatf("write response %0d", env.vif.axil_bresp));
      @(negedge env.vif.clk);
      env.close_write();
      effect = env.write_effect;
      env.vif.axil_awvalid = 1'b0;
      env.vif.axil_wvalid = 1'b0;
      env.vif.axil_bready = 1'b0;
      env.axil_busy = 0;
    endtask

    task soft_flush_write();
      longint effect;
      setting_write(REG_CTRL, (32'd1 << CTRL_RUN) | (32'd1 << CTRL_FLUSH), effect);
      $display("%0d: soft flush", effect);
    endtask

    task usage_settings(bit freeze, bit clear);
      longint effect;
      setting_write(REG_USAGE_CTRL, (32'(clear) << USAGE_CLEAR) | (32'(freeze) << USAGE_FREEZE),
                    effect);
      $display("%0d: USAGE_CTRL freeze %0d clear %0d", effect, freeze, clear);
    endtask

    // A read with every valid and ready high; taken is the cycle in which its address moved
    task poll_read(logic [11:0] address, output logic [31:0] data, output longint taken);
      bit ar_done = 0;
      int cycles = 0;
      while (env.axil_busy) @(posedge env.vif.clk);
      env.axil_busy = 1;
      data = '0;
      taken = -1;
      @(negedge env.vif.clk);
      env.vif.axil_araddr  = address;
      env.vif.axil_arprot  = 3'($urandom);
      env.vif.axil_arvalid = 1'b1;
      env.vif.axil_rready  = 1'b1;
      forever begin
        bit moved;
        bit r_done = 0;
        @(posedge env.vif.clk);
        moved = !ar_done && env.vif.axil_arvalid && env.vif.axil_arready;
        if (moved) ar_done = 1;
        if (env.vif.axil_rvalid === 1'b1 && ar_done) begin
          data   = env.vif.axil_rdata;
          r_done = 1;
          if (env.vif.axil_rresp != 2'b00) begin
            env.fail($sformatf("read response %0d", env.vif.axil_rresp));
          end
        end
        @(negedge env.vif.clk);
        if (moved) taken = env.now;
        if (ar_done) env.vif.axil_arvalid = 1'b0;
        if (r_done) break;
        if (++cycles > HANDSHAKE_LIMIT) begin
          env.fail($sformatf("AXI read of 0x%03h not answered", address));
          break;
        end
      end
      env.vif.axil_arvalid = 1'b0;
      env.vif.axil_rready = 1'b0;
      env.axil_busy = 0;
    endtask

    // Polls USAGE_DATA until its done bit. A poll whose address moved more than the bound after
    // the write and still reads not done proves the read late.
    task wait_usage(int road, longint effect, output int value, output int cycles);
      logic [31:0] data;
      longint taken;
      int polls = 0;
      bit late = 0;
      do begin
        poll_read(REG_USAGE_DATA, data, taken);
        if (!data[USAGE_DONE] && taken > effect + USAGE_READ_BOUND) late = 1;
        polls++;
      end while (!data[USAGE_DONE] && polls < POLL_LIMIT);
      value  = int'(data[15:0]);
      cycles = int'(taken - effect);
      reads++;
      if (cycles > read_cycles_max) read_cycles_max = cycles;
      if (cycles >= LONG_WAIT) long_waits++;
      env.compared++;
      if (!data[USAGE_DONE]) begin
        env.fail($sformatf("usage read of pattern %0d never done", road));
      end else if (late) begin
        env.fail($sformatf(
                 "usage read of pattern %0d done %0d cycles after its address write, bound %0d",
                 road,
                 cycles,
                 USAGE_READ_BOUND
                 ));
      end
      if (data[30:16] != '0) begin
        env.fail($sformatf("USAGE_DATA of pattern %0d is 0x%08h, unused bits set", road, data));
      end
    endtask

    // Reads one count and checks it against the model's range. Events still in the block may
    // be counted or not, and every trailer taken before the read must be.
    task check_usage(int road, string what, int kind = USAGE_READ_IDLE);
      int low;
      int high;
      int low_after;
      int high_after;
      int clears;
      int value;
      int cycles;
      bit busy;
      longint effect;
      env.model.usage_busy_range(road, low, high);
      clears = env.model.usage_clears;
      busy   = env.model.busy.size() > 0;
      setting_write(REG_USAGE_ADDR, 32'(road), effect);
      wait_usage(road, effect, value, cycles);
      env.model.usage_busy_range(road, low_after, high_after);
      busy |= env.model.busy.size() > 0;
      if (env.model.usage_clears != clears) low = 0;
      if (low_after < low) low = low_after;
      if (high_after > high) high = high_after;
      if (kind == USAGE_READ_IDLE && busy) kind = USAGE_READ_BUSY;
      env.coverage.sample_usage_read(kind, value, cycles);
      if (value < low || value > high) begin
        env.fail($sformatf(
                 "%s: usage count of pattern %0d (bank %0d) is %0d, expected %s",
                 what,
                 road,
                 road / env.patterns_per_bank,
                 value,
                 low == high ? $sformatf(
                     "%0d", low
                 ) : $sformatf(
                     "%0d to %0d", low, high
                 )
                 ));
      end
    endtask

    task check_usage_list(int roads[$], string what);
      foreach (roads[i]) check_usage(roads[i], what);
    endtask

    // Every pattern ever loaded, the wildcards, and unloaded patterns at random, or every
    // pattern of the build. Addresses past the build read zero where the address field has room.
    function void usage_sample(ref int roads[$]);
      int patterns = env.banks * env.patterns_per_bank;
      roads.delete();
      if (read_all) begin
        for (int road = 0; road < patterns; road++) roads.push_back(road);
      end else begin
        foreach (env.tables.pattern[road]) roads.push_back(road);
        for (int i = 0; i < UNLOADED_SAMPLE; i++) roads.push_back(env.random_road());
      end
      if (patterns < (1 << USAGE_ADDR_W)) begin
        roads.push_back(patterns);
        roads.push_back(patterns + $urandom % ((1 << USAGE_ADDR_W) - patterns));
      end
      roads.shuffle();
    endfunction

    task check_all_usage(string what);
      int roads[$];
      longint started = env.now;
      usage_sample(roads);
      env.watchdog_limit = env.now + 200 * roads.size() + 200_000;
      check_usage_list(roads, what);
      $display("%0d: %s: %0d usage counts read in %0d cycles", env.now, what, roads.size(),
               env.now - started);
      check_not_scanned(what);
    endtask

    task check_not_scanned(string what);
      logic [31:0] value;
      env.axil_read(REG_EVENT_COUNTERS + 12'(4 * EC_NOT_SCANNED), value);
      env.compared++;
      env.check_not_scanned(value, what);
    endtask

    // A count whose value the test knows without the model. Where an event may have been
    // skipped, the value is known only to lie in the model's range.
    task expect_usage(int road, int expected, string what);
      int low;
      int high;
      env.model.usage_range(road, low, high);
      if (env.model.usage_inexact == 0) begin
        check_value({what, ": model count"}, low, expected);
        check_value({what, ": model count range"}, high, expected);
      end else if (expected < low || expected > high) begin
        env.fail($sformatf(
                 "%s: count %0d outside the model's range %0d to %0d", what, expected, low, high));
      end
      check_usage(road, what);
    endtask

    // ------------------------------------------------------------------------
    // SETUP
    // ------------------------------------------------------------------------
    task load_wildcards();
      logic [127:0] beats[$];
      wildcards.delete();
      for (int bank = 0; bank < env.banks; bank++) begin
        logic [71:0] words;
        int road;
        for (int layer = 0; layer < LAYERS; layer++) words[12*layer+:12] = {2'd3, 10'($urandom)};
        // Bank 0's sits in the last row of counts, which a sweep from row 0 reaches last
        do begin
          if (bank == 0) road = env.patterns_per_bank - 1 - $urandom % 8;
          else road = bank * env.patterns_per_bank + $urandom % env.patterns_per_bank;
        end while (env.road_taken.exists(
            road
        ));
        env.road_taken[road] = 1;
        wildcards.push_back(road);
        beats.push_back(pattern_beat(road, words, 1'b1));
      end
      env.load(beats);
    endtask

    task count_setup(ref tb_track tracks[$], ref int roads[$]);
      start(8, 0, 0);
      random_tracks(30, tracks);
      env.load_patterns(tracks, roads, 20);
      load_wildcards();
      env.set_run(1);
    endtask

    function int events_since(int first);
      return env.model.serial - first;
    endfunction

    // ------------------------------------------------------------------------
    // STREAMS
    // ------------------------------------------------------------------------
    // The random stream at one event per 144 cycles checks every trailer at its due cycle and
    // every record, and the counts are read at the end
    task count_stream(int events, int error_percent);
      random_stream(events, error_percent, 0);
      check_one_trailer_each(0);
      check_all_usage("after the stream");
    endtask

    // Every event at every cap, so road_enc holds the flag buffer longest while the scan reads it
    task count_rate(int events);
      int first = env.model.serial;
      caps_stream(events);
      check_one_trailer_each(first);
      foreach (env.model.all_events[k]) begin
        if (env.model.all_events[k].flagged.size() <= ROAD_CAP) begin
          env.fail({env.model.all_events[k].name(), ": stimulus set no more flags than the cap"});
        end
      end
      check_all_usage("after the capped stream");
    endtask

    // ------------------------------------------------------------------------
    // ALL-WILDCARD PATTERNS, CLEAR AND SWEEP
    // ------------------------------------------------------------------------
    task wildcard_counts();
      localparam int FIRST_RUN = 7;
      localparam int AFTER_CLEAR = 5;
      localparam int AFTER_SWEEP = 4;
      tb_track tracks[$];
      int roads[$];
      logic [31:0] status;
      longint effect;
      longint open;
      longint taken;
      int cycles;
      bit late = 0;
      longint loaded_at;
      longint last_set = -1;
      count_setup(tracks, roads);

      // N events, empty ones among them, read N
      open = env.now + LEAD_IN;
      for (int i = 0; i < FIRST_RUN; i++) begin
        env.send(i % 3 == 1 ? empty_event(4) : tracks_event(tracks, 4, 8, 4), open + i * PERIOD);
      end
      env.drain();
      foreach (wildcards[b]) expect_usage(wildcards[b], FIRST_RUN, "after the first events");
      check_all_usage("after the first events");

      // Clear for one event, then N events in all, read N
      usage_settings(0, 1);
      open = env.now + LEAD_IN;
      for (int i = 0; i < AFTER_CLEAR; i++) begin
        env.send(tracks_event(tracks, 4, 8, 4), open + i * PERIOD);
        if (i == 0) begin
          env.wait_until(open + MIDWAY);
          usage_settings(0, 0);
        end
      end
      env.drain();
      foreach (wildcards[b]) expect_usage(wildcards[b], AFTER_CLEAR, "after a clearing event");
      check_all_usage("after a clearing event");

      // A pattern loaded again keeps its count
      env.set_run(0);
      env.load('{pattern_beat(roads[0], env.tables.pattern[roads[0]][71:0], 1'b1)});
      env.load('{pattern_beat(wildcards[0], env.tables.pattern[wildcards[0]][71:0], 1'b1)});
      expect_usage(wildcards[0], AFTER_CLEAR, "wildcard loaded again");
      check_usage(roads[0], "pattern loaded again");

      // Clear while stopped: the sweep shows in STATUS, a read meanwhile returns zero, and the
      // run bit written during the sweep opens nothing before it ends
      repeat (SWEEP_BOUND + 10) @(posedge env.vif.clk);
      setting_write(REG_USAGE_CTRL, 32'd1 << USAGE_CLEAR, effect);
      poll_read(REG_STATUS, status, taken);
      check_value("STATUS sweep bit after the clear", status[STATUS_SWEEP], 1);
      check_usage(wildcards[0], "read during the sweep", USAGE_READ_SWEEP);

      // A second clear starts no second sweep, and the loader follows the run bit alone
      usage_settings(0, 1);
      env.load('{pattern_beat(roads[1], env.tables.pattern[roads[1]][71:0], 1'b1)});
      loaded_at = env.now - 4;
      usage_settings(0, 0);
      env.set_run(1);
      do begin
        poll_read(REG_STATUS, status, taken);
        if (status[STATUS_SWEEP]) last_set = taken;
        if (status[STATUS_SWEEP] && taken > effect + SWEEP_BOUND) late = 1;
      end while (status[STATUS_SWEEP] && taken < effect + 4 * SWEEP_BOUND);
      if (loaded_at > last_set) begin
        env.fail($sformatf(
                 "loader beat of the sweep taken by cycle %0d, the sweep bit last seen set at %0d",
                 loaded_at,
                 last_set
                 ));
      end
      cycles = int'(taken - effect);
      $display("%0d: sweep bit low at most %0d cycles after the clear", env.now, cycles);
      if (late) begin
        env.fail(
            $sformatf(
            "sweep bit set more than %0d cycles after the clear, low after %0d", SWEEP_BOUND, cycles
            ));
      end
      check_value("run bit after the sweep", status[4], 1);
      foreach (wildcards[b]) expect_usage(wildcards[b], 0, "after the sweep");
      check_all_usage("after the sweep");

      open = env.now + LEAD_IN;
      for (int i = 0; i < AFTER_SWEEP; i++)
        env.send(tracks_event(tracks, 4, 8, 4), open + i * PERIOD);
      env.drain();
      foreach (wildcards[b]) expect_usage(wildcards[b], AFTER_SWEEP, "after the sweep and events");
      check_all_usage("after the sweep and events");
    endtask

    // ------------------------------------------------------------------------
    // FREEZE AND CLEAR AT RANDOM POINTS
    // ------------------------------------------------------------------------
    // Settings are written near openings, mid-event and between events. The snapshot at the
    // opening decides, and the model follows the cycle in which each write took effect.
    task settings();
      localparam int EVENTS = 24;
      localparam int CLEARED = 17;
      tb_track tracks[$];
      int roads[$];
      longint open;
      longint at[$];
      int first;
      count_setup(tracks, roads);
      first = env.model.serial;
      open  = env.now + LEAD_IN;
      for (int i = 0; i < EVENTS; i++) begin
        env.send(i % 5 == 2 ? empty_event(6) : tracks_event(tracks, 5, 8, 6), open + i * PERIOD);
      end

      // One to three writes per event, a third of them within three cycles of the first header.
      // Event CLEARED is cleared by a write in mid-event before it, and no other write comes
      // near its opening.
      for (int i = 0; i < EVENTS; i++) begin
        int writes = 1 + $urandom % 3;
        if (i == CLEARED - 1 || i == CLEARED) continue;
        for (int w = 0; w < writes; w++) begin
          if ($urandom % 3 == 0) at.push_back(open + i * PERIOD + int'($urandom % 7) - 3);
          else at.push_back(open + i * PERIOD + int'($urandom % PERIOD));
        end
      end
      at.push_back(open + (CLEARED - 1) * PERIOD + MIDWAY);
      at.push_back(open + CLEARED * PERIOD + MIDWAY);
      at.sort();
      foreach (at[w]) begin
        bit freeze = ($urandom % 100) < 35;
        bit clear = ($urandom % 100) < 20;
        if (at[w] == open + (CLEARED - 1) * PERIOD + MIDWAY) begin
          freeze = 0;
          clear  = 1;
        end else if (at[w] == open + CLEARED * PERIOD + MIDWAY) begin
          freeze = 0;
          clear  = 0;
        end
        if (at[w] < env.now) continue;
        env.wait_until(at[w]);
        usage_settings(freeze, clear);
      end
      usage_settings(0, 0);
      env.drain();
      check_one_trailer_each(first);
      begin
        int frozen = 0;
        int cleared = 0;
        foreach (env.model.all_events[k]) begin
          ref_event ev = env.model.all_events[k];
          if (ev.serial < first) continue;
          $display("%s: freeze %0d clear %0d, %0d flags", ev.name(), ev.snap.usage_freeze,
                   ev.snap.usage_clear, ev.flagged.size());
          frozen += ev.snap.usage_freeze;
          cleared += ev.snap.usage_clear && !ev.snap.usage_freeze;
        end
        $display("%0d of %0d events frozen, %0d cleared", frozen, EVENTS, cleared);
        if (frozen == 0 || cleared == 0) env.fail("stimulus: no frozen or no clearing event");
        check_value("events not scanned", env.model.event_counter[EC_NOT_SCANNED], frozen);
      end
      check_all_usage("after the settings");
    endtask

    // ------------------------------------------------------------------------
    // FLUSH AND DEADLINES DURING A SCAN
    // ------------------------------------------------------------------------
    // Soft flushes while the banks scan an event and once before its copy, a frozen event
    // among the flushed, and comb, dup and encoder deadlines lowered into the scan. A flushed
    // event or one with the encoder deadline bit may count each flag or not, every other
    // event exactly.
    task flush_and_deadlines();
      localparam int EVENTS = 18;
      localparam int COMB_SCAN = 170;
      localparam int DUP_SCAN = 150;
      localparam int ENC_SCAN = 150;
      regs_t defaults = reset_regs(env.banks);
      tb_track tracks[$];
      int roads[$];
      int flush_at[int];
      logic [11:0] lowered_address[int];
      logic [31:0] lowered_value[int];
      longint open;
      int first;
      int exact = 0;
      int cut = 0;
      int late_cut = 0;
      start(16, 0, 0);
      random_tracks(40, tracks);
      env.load_patterns(tracks, roads, 15);
      load_flood(env.banks > 2 ? 300 : 120);
      load_wildcards();
      env.axil_write(REG_DUP_THRESHOLD, 32'd6);
      env.set_run(1);
      env.loose_stages = 1;

      flush_at[3] = SCAN_FIRST + $urandom % (SCAN_LAST - SCAN_FIRST);
      flush_at[8] = 40 + $urandom % 60;
      flush_at[13] = SCAN_FIRST + 20 + $urandom % 80;
      lowered_address[5] = REG_COMB_DEADLINE;
      lowered_value[5] = COMB_SCAN;
      lowered_address[10] = REG_DUP_DEADLINE;
      lowered_value[10] = DUP_SCAN;
      lowered_address[16] = REG_ENC_DEADLINE;
      lowered_value[16] = ENC_SCAN;

      first = env.model.serial;
      open = env.now + LEAD_IN;
      for (int i = 0; i < EVENTS; i++) begin
        tb_event ev = busy_event(tracks);
        env.send(ev, open + i * PERIOD);

        // Settings for the next event go in mid-event, away from the openings
        env.wait_until(open + i * PERIOD + MIDWAY);
        if (lowered_address.exists(i)) begin
          case (lowered_address[i])
            REG_COMB_DEADLINE: env.axil_write(REG_COMB_DEADLINE, 32'(defaults.comb_deadline));
            REG_DUP_DEADLINE: env.axil_write(REG_DUP_DEADLINE, 32'(defaults.dup_deadline));
            default: env.axil_write(REG_ENC_DEADLINE, 32'(defaults.enc_deadline));
          endcase
        end
        if (lowered_address.exists(i + 1)) begin
          env.axil_write(lowered_address[i+1], lowered_value[i+1]);
        end
        if (i + 1 == 13) usage_settings(1, 0);
        if (i == 13) usage_settings(0, 0);
        if (flush_at.exists(i)) begin
          env.wait_until(open + i * PERIOD + flush_at[i]);
          soft_flush_write();
          $display("%0d: flush %0d cycles after the opening of event %0d", env.now,
                   env.now - open - i * PERIOD, i);
        end
      end
      env.drain();
      check_one_trailer_each(first);

      foreach (env.model.all_events[k]) begin
        ref_event ev = env.model.all_events[k];
        if (ev.serial < first) continue;
        if (env.model.usage_cut(ev)) cut++;
        else exact++;
        if (!env.model.usage_cut(
                ev
            ) &&
                (ev.seen_trailer[48+ST_COMB_DEADLINE] || ev.seen_trailer[48+ST_DUP_DEADLINE])) begin
          late_cut++;
        end
      end
      $display(
          "%0d events counted exactly, %0d of them cut by comb or dup, %0d may count each flag or not",
          exact, late_cut, cut);
      if (cut == 0) env.fail("stimulus: no flushed event");
      if (late_cut == 0) env.fail("stimulus: no event cut by the comb or dup deadline");
      check_value("frozen events", env.model.event_counter[EC_NOT_SCANNED], 1);
      check_all_usage("after flushes and deadlines");
    endtask

    // ------------------------------------------------------------------------
    // RESET DURING A SCAN
    // ------------------------------------------------------------------------
    // USAGE_ADDR written and USAGE_DATA read in the first cycle after reset, with a loader beat
    // that restores one wildcard's loaded bit
    task first_cycle_read(int road, output longint effect);
      bit aw_done;
      bit w_done;
      bit ar_done;
      bit b_done = 0;
      bit r_done = 0;
      bit b_now = 0;
      int cycles = 0;
      effect = -1;
      env.axil_busy = 1;
      @(negedge env.vif.clk);
      env.vif.axil_awaddr  = REG_USAGE_ADDR;
      env.vif.axil_wdata   = 32'(road);
      env.vif.axil_wstrb   = 4'hF;
      env.vif.axil_araddr  = REG_USAGE_DATA;
      env.vif.axil_awvalid = 1'b1;
      env.vif.axil_wvalid  = 1'b1;
      env.vif.axil_arvalid = 1'b1;
      env.vif.axil_bready  = 1'b1;
      env.vif.axil_rready  = 1'b1;
      @(posedge env.vif.clk);
      aw_done = env.vif.axil_awready === 1'b1;
      w_done  = env.vif.axil_wready === 1'b1;
      ar_done = env.vif.axil_arready === 1'b1;
      check_value("AWREADY in the first cycle after reset", aw_done, 1);
      check_value("WREADY in the first cycle after reset", w_done, 1);
      check_value("ARREADY in the first cycle after reset", ar_done, 1);
      check_value("loader beat in the first cycle after reset",
                  env.vif.ld_tvalid && env.vif.ld_tready === 1'b1, 1);
      while (!(b_done && r_done)) begin
        @(negedge env.vif.clk);
        if (b_now) effect = env.now;
        b_now = 0;
        if (aw_done) env.vif.axil_awvalid = 1'b0;
        if (w_done) env.vif.axil_wvalid = 1'b0;
        if (ar_done) env.vif.axil_arvalid = 1'b0;
        @(posedge env.vif.clk);
        if (env.vif.axil_awvalid && env.vif.axil_awready) aw_done = 1;
        if (env.vif.axil_wvalid && env.vif.axil_wready) w_done = 1;
        if (env.vif.axil_arvalid && env.vif.axil_arready) ar_done = 1;
        if (env.vif.axil_bvalid === 1'b1 && !b_done) begin
          b_done = 1;
          b_now  = 1;
        end
        if (env.vif.axil_rvalid === 1'b1 && !r_done) r_done = 1;
        if (++cycles > HANDSHAKE_LIMIT) begin
          env.fail("usage read after reset not answered");
          break;
        end
      end
      @(negedge env.vif.clk);
      if (b_now) effect = env.now;
      env.vif.axil_awvalid = 1'b0;
      env.vif.axil_wvalid = 1'b0;
      env.vif.axil_arvalid = 1'b0;
      env.vif.axil_bready = 1'b0;
      env.vif.axil_rready = 1'b0;
      env.axil_busy = 0;
    endtask

    // Reset while the banks scan the last of four events. Counts read zero after it, events
    // opened during the reset sweep count normally, and later counts are exact.
    task reset_in_scan();
      localparam int SWEEP_EVENTS = 2;
      localparam int LATER_EVENTS = 6;
      tb_track tracks[$];
      int roads[$];
      logic [127:0] beats[$];
      longint open;
      longint effect;
      int value;
      int cycles;
      int restored;
      count_setup(tracks, roads);

      open = env.now + LEAD_IN;
      for (int i = 0; i < 4; i++) env.send(tracks_event(tracks, 5, 8, 4), open + i * PERIOD);
      env.wait_until(open + 3 * PERIOD + SCAN_FIRST + $urandom % (SCAN_LAST - SCAN_FIRST - 20));
      if (env.model.busy.size() < 3) begin
        env.fail($sformatf("stimulus: %0d events busy as reset starts", env.model.busy.size()));
      end
      $display("%0d: reset %0d cycles after the opening of the fourth event", env.now,
               env.now - open - 3 * PERIOD);
      env.reset_in_traffic(COUNT_RESET_LENGTH);
      restored = wildcards[0];
      env.loader_queue.push_back(pattern_beat(restored, env.tables.pattern[restored][71:0], 1'b1));
      first_cycle_read(restored, effect);

      // Events opened while the reset sweep may still run
      env.set_run(1);
      open = env.now + 2;
      for (int i = 0; i < SWEEP_EVENTS; i++)
        env.send(tracks_event(tracks, 5, 8, 0), open + i * PERIOD);
      wait_usage(restored, effect, value, cycles);
      env.coverage.sample_usage_read(USAGE_READ_RESET, value, cycles);
      $display("%0d: read issued in the first cycle after reset done at most %0d cycles later",
               env.now, cycles);
      check_value("usage count read in the first cycle after reset", value, 0);
      check_usage_list(roads, "right after reset");
      env.drain();
      expect_usage(restored, SWEEP_EVENTS, "wildcard after the events opened in the reset sweep");
      check_all_usage("after reset");

      // Loaded bits again, then a stream
      env.set_run(0);
      foreach (env.tables.pattern[road]) begin
        if (road != restored)
          beats.push_back(pattern_beat(road, env.tables.pattern[road][71:0], 1'b1));
      end
      env.load(beats);
      env.set_run(1);
      open = env.now + LEAD_IN;
      for (int i = 0; i < LATER_EVENTS; i++)
        env.send(tracks_event(tracks, 5, 8, 4), open + i * PERIOD);
      env.drain();
      foreach (wildcards[b]) begin
        expect_usage(wildcards[b],
                     wildcards[b] == restored ? SWEEP_EVENTS + LATER_EVENTS : LATER_EVENTS,
                     "wildcard after reset and the stream");
      end
      check_all_usage("after reset and the stream");
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // MASKED BANKS
    // ------------------------------------------------------------------------
    // The bank mask changes between events and at random points, and one event clears under
    // a partial mask. Each wildcard counts the events since the last clear that enabled its bank.
    task masked_banks();
      localparam int EVENTS = 16;
      localparam int CLEAR_EVENT = 9;
      tb_track tracks[$];
      int roads[$];
      longint open;
      longint effect;
      int first;
      int all = (1 << env.banks) - 1;
      count_setup(tracks, roads);
      first = env.model.serial;
      open  = env.now + LEAD_IN;
      for (int i = 0; i < EVENTS; i++) env.send(tracks_event(tracks, 6, 8, 4), open + i * PERIOD);
      for (int i = 0; i < EVENTS; i++) begin
        int mask = $urandom % (all + 1);
        if (i == 0) mask = 0;
        if (i == CLEAR_EVENT - 1) mask = all & ~1;
        if (i == CLEAR_EVENT - 1 || i == CLEAR_EVENT) begin
          env.wait_until(open + i * PERIOD + MIDWAY);
          setting_write(REG_BANK_ENABLE, 32'(mask), effect);
          usage_settings(0, i == CLEAR_EVENT - 1);
        end else begin
          // A third of the writes fall within three cycles of the next opening
          if ($urandom % 3 == 0) env.wait_until(open + (i + 1) * PERIOD + int'($urandom % 7) - 3);
          else env.wait_until(open + i * PERIOD + int'($urandom % PERIOD));
          setting_write(REG_BANK_ENABLE, 32'(mask), effect);
        end
        $display("%0d: BANK_ENABLE %b", effect, 16'(mask));
      end
      setting_write(REG_BANK_ENABLE, 32'(all), effect);
      env.drain();
      check_one_trailer_each(first);

      // Expected counts of the wildcards from the event snapshots
      foreach (wildcards[b]) begin
        int expected = 0;
        foreach (env.model.all_events[k]) begin
          ref_event ev = env.model.all_events[k];
          if (ev.serial < first) continue;
          if (b == 0) $display("%s: bank enable %b", ev.name(), ev.snap.bank_enable);
          if (ev.snap.usage_clear) expected = 0;
          if (ev.snap.bank_enable[b] && $countones(ev.valid_mask) >= int'(ev.snap.majority)) begin
            expected++;
          end
        end
        expect_usage(wildcards[b], expected, $sformatf("wildcard of bank %0d", b));
      end
      check_all_usage("after the masked events");
    endtask

    // ------------------------------------------------------------------------
    // WRITES AT THE OPENING EDGE
    // ------------------------------------------------------------------------
    // Bank enable, output latency and USAGE_CTRL are written with effect one cycle before, in
    // and one cycle after the opening of an event, each write changing the value. Only the write
    // before the opening reaches the event. The mask switches bank 1 alone, so that the wildcard
    // of bank 0 counts every event. Each event runs alone, and its records, trailer time,
    // wildcard counts and events not scanned are checked against the model before the next.
    task snapshot_edge();
      localparam int KINDS = 3;
      localparam int ROUNDS = 2;
      localparam logic [31:0] LATENCY_LOW = 32'd560;
      localparam logic [31:0] LATENCY_HIGH = 32'd576;
      tb_track tracks[$];
      int roads[$];
      int plan[$];
      int all = (1 << env.banks) - 1;
      int usage_step = 0;
      logic [31:0] value[KINDS];
      logic [31:0] usage_values[$] = '{
          32'(1 << USAGE_FREEZE),
          32'd0,
          32'(1 << USAGE_CLEAR),
          32'd0,
          32'((1 << USAGE_FREEZE) | (1 << USAGE_CLEAR)),
          32'd0
      };
      logic [11:0] address[KINDS] = '{REG_BANK_ENABLE, REG_OUT_LATENCY, REG_USAGE_CTRL};
      longint start;
      longint effect;
      longint open_lead;
      longint write_lead;
      int first;
      ref_event ev;
      count_setup(tracks, roads);
      first = env.model.serial;
      value[0] = 32'(all);
      value[1] = LATENCY_HIGH;
      value[2] = 32'd0;

      // Lead of the opening over the send and of the effect over the write, from a first event
      start = env.now + LEAD_IN;
      env.send(tracks_event(tracks, 6, 0, 0), start);
      env.wait_until(start + MIDWAY);
      ev = env.model.all_events[$];
      open_lead = ev.t_open - start;
      setting_write(REG_USAGE_CTRL, 32'd0, effect);
      write_lead = effect - (start + MIDWAY);
      $display("opening %0d cycles after the send, write effect %0d cycles after its start",
               open_lead, write_lead);
      env.drain();

      // Every kind at every offset, in random order
      for (int round = 0; round < ROUNDS; round++) begin
        for (int kind = 0; kind < KINDS; kind++) begin
          for (int offset = -1; offset <= 1; offset++) plan.push_back(kind * 3 + offset + 1);
        end
      end
      plan.shuffle();

      foreach (plan[p]) begin
        int kind = plan[p] / 3;
        int offset = plan[p] % 3 - 1;
        logic [31:0] old_value = value[kind];
        logic [31:0] new_value;
        logic [31:0] taken;
        longint target;
        case (kind)
          0: new_value = old_value == 32'(all) ? 32'd1 : 32'(all);
          1: new_value = old_value == LATENCY_HIGH ? LATENCY_LOW : LATENCY_HIGH;
          default: begin
            new_value = usage_values[usage_step%usage_values.size()];
            usage_step++;
          end
        endcase

        start  = env.now + LEAD_IN;
        target = start + open_lead + offset;
        env.send(tracks_event(tracks, 6, 0, 0), start);
        env.wait_until(target - write_lead);
        setting_write(address[kind], new_value, effect);
        value[kind] = new_value;
        env.drain();

        ev = env.model.all_events[$];
        $display("%s: 0x%03h written with effect at %0d (%0d from the opening), 0x%0h to 0x%0h",
                 ev.name(), address[kind], effect, effect - ev.t_open, old_value, new_value);
        if (effect - ev.t_open != longint'(offset)) begin
          env.fail($sformatf(
                   "stimulus: %s: write took effect at %0d, planned %0d",
                   ev.name(),
                   effect,
                   ev.t_open + offset
                   ));
        end
        case (kind)
          0: taken = 32'(ev.snap.bank_enable);
          1: taken = 32'(ev.snap.out_latency);
          default:
          taken = 32'((int'(ev.snap.usage_freeze) << USAGE_FREEZE)
                      | (int'(ev.snap.usage_clear) << USAGE_CLEAR));
        endcase
        check_value($sformatf("%s: model snapshot of 0x%03h", ev.name(), address[kind]), taken,
                    offset < 0 ? new_value : old_value);
        if (kind == 0 && (wildcards[1] inside {ev.flagged}) != taken[1]) begin
          env.fail($sformatf(
                   "stimulus: %s: wildcard of bank 1 flagged %0d under bank enable %b",
                   ev.name(),
                   wildcards[1] inside {ev.flagged},
                   taken
                   ));
        end
        foreach (wildcards[b])
        check_usage(wildcards[b], $sformatf("%s: wildcard of bank %0d", ev.name(), b));
        check_not_scanned(ev.name());
      end
      check_one_trailer_each(first);
      check_all_usage("after the edge writes");
    endtask

    // ------------------------------------------------------------------------
    // READS DURING SCANS
    // ------------------------------------------------------------------------
    // Counts are read back to back through a stream at the event rate, each within the range
    // of the events still in the block and within the read bound
    task busy_reads();
      localparam int EVENTS = 20;
      tb_track tracks[$];
      int roads[$];
      int pool[$];
      longint open;
      int first;
      int during = 0;
      count_setup(tracks, roads);
      pool = wildcards;
      foreach (roads[i]) pool.push_back(roads[i]);
      first = env.model.serial;
      open  = env.now + LEAD_IN;
      for (int i = 0; i < EVENTS; i++) env.send(tracks_event(tracks, 6, 8, 4), open + i * PERIOD);
      while (!env.inputs_idle() || env.model.busy.size() > 0) begin
        check_usage(pool[$urandom%pool.size()], "read during the stream");
        during++;
      end
      env.drain();
      $display("%0d usage reads during the stream", during);
      check_one_trailer_each(first);
      foreach (wildcards[b]) expect_usage(wildcards[b], EVENTS, "wildcard after the stream");
      check_all_usage("after the stream");
    endtask

    // ------------------------------------------------------------------------
    // EVERY SETTING ON EVERY KIND OF EVENT
    // ------------------------------------------------------------------------
    // Each of the four USAGE_CTRL settings is taken by an event of each kind: with flags, with
    // none (two layers of bad CRC), road-capped, closed by the input deadline, under a partial
    // bank mask, flushed, and cut by the encoder deadline. Each such event runs alone and is
    // followed by a plain event. The wildcards' counts are worked out here from the event
    // records and compared with the model and the block. One count is read in each event, its
    // address written at an offset that steps through the event, so that some reads meet a
    // scan and wait for it.
    task count_kinds();
      localparam int SETTINGS = 4;
      localparam int KINDS = USAGE_EVENT_ENC_DEADLINE + 1;
      // A flush must come before the first record, which an event alone reaches early
      localparam int FLUSH_FIRST = 40;
      localparam int FLUSH_SPREAD = 120;
      regs_t defaults = reset_regs(env.banks);
      int all = (1 << env.banks) - 1;
      tb_track tracks[$];
      int roads[$];
      int pool[$];
      int plan[$];
      int low[$];
      int high[$];
      int timed = 0;
      int frozen = 0;
      int first;
      start(16, 0, 0);
      random_tracks(40, tracks);
      env.load_patterns(tracks, roads, 10);
      load_flood(300);
      load_wildcards();
      env.set_run(1);
      env.loose_stages = 1;
      pool = wildcards;
      foreach (roads[i]) pool.push_back(roads[i]);
      foreach (wildcards[b]) begin
        low.push_back(0);
        high.push_back(0);
      end

      // Every setting with every kind, in random order
      for (int i = 0; i < SETTINGS * KINDS; i++) plan.push_back(i);
      plan.shuffle();

      first = env.model.serial;
      kinds_event(tracks_event(tracks, 5, 8, 4), pool, timed, low, high);
      foreach (plan[p]) begin
        int kind = plan[p] % KINDS;
        bit freeze = (plan[p] / KINDS) % 2;
        bit clear = plan[p] / KINDS / 2;
        int mask = all;
        int seen_kind;
        longint effect;
        longint open;
        tb_event ev;
        ref_event seen;

        // Settings of the event, written with the block idle
        usage_settings(freeze, clear);
        case (kind)
          USAGE_EVENT_MASKED: begin
            mask = $urandom % all;
            setting_write(REG_BANK_ENABLE, 32'(mask), effect);
            $display("%0d: BANK_ENABLE %b", effect, 16'(mask));
          end
          USAGE_EVENT_ENC_DEADLINE: env.axil_write(REG_ENC_DEADLINE, 32'(ENC_LOW));
          default: ;
        endcase
        case (kind)
          USAGE_EVENT_ROAD_CAP: ev = capped_event(tracks, 0);
          USAGE_EVENT_FLUSHED, USAGE_EVENT_ENC_DEADLINE: ev = busy_event(tracks);
          default: ev = tracks_event(tracks, 5, 8, 4);
        endcase
        if (kind == USAGE_EVENT_NO_FLAGS) begin
          int layer = $urandom % LAYERS;
          inject(ev, ERR_BAD_CRC, layer);
          inject(ev, ERR_BAD_CRC, (layer + 1 + $urandom % (LAYERS - 1)) % LAYERS);
        end
        if (kind == USAGE_EVENT_INPUT_DEADLINE) begin
          int layer = $urandom % LAYERS;
          ev.layer[layer].trailer_loss = 1 + $urandom % 2;
          $display("layer %0d of ID 0x%04h loses its trailer", layer, ev.id);
        end

        // Settings back once the event has opened
        open = env.now + LEAD_IN;
        env.send(ev, open);
        env.wait_until(open + MIDWAY);
        usage_settings(0, 0);
        if (kind == USAGE_EVENT_MASKED) setting_write(REG_BANK_ENABLE, 32'(all), effect);
        if (kind == USAGE_EVENT_ENC_DEADLINE) begin
          env.axil_write(REG_ENC_DEADLINE, 32'(defaults.enc_deadline));
        end
        if (kind == USAGE_EVENT_FLUSHED) begin
          env.wait_until(open + FLUSH_FIRST + $urandom % FLUSH_SPREAD);
          soft_flush_write();
          $display("%0d: flush %0d cycles after the send", env.now, env.now - open);
        end else begin
          timed_usage_read(open, READ_FIRST + (timed % READ_STEPS) * READ_STEP, pool);
          timed++;
        end
        env.drain();

        // Stimulus check: the event is of its planned kind and took its settings
        seen = env.model.all_events[$];
        seen_kind = tb_coverage::usage_kind(seen, env.banks);
        $display("%s: freeze %0d clear %0d, kind %0d, %0d flags, bank enable %b", seen.name(),
                 seen.snap.usage_freeze, seen.snap.usage_clear, seen_kind, seen.flags_set,
                 seen.snap.bank_enable);
        if (seen_kind != kind || seen.snap.usage_freeze != freeze
            || seen.snap.usage_clear != clear) begin
          env.fail($sformatf(
                   "stimulus: %s planned as kind %0d with freeze %0d and clear %0d",
                   seen.name(),
                   kind,
                   freeze,
                   clear
                   ));
        end
        frozen += freeze;
        kinds_count(seen, low, high);
        kinds_event(tracks_event(tracks, 5, 8, 4), pool, timed, low, high);
        check_not_scanned(seen.name());
      end
      check_one_trailer_each(first);
      check_value("events not scanned", env.model.event_counter[EC_NOT_SCANNED], frozen);
      check_all_usage("after every setting on every kind");
      env.check_counters();
    endtask

    // A plain event alone, with a timed read, and the wildcards checked after it
    task kinds_event(tb_event ev, int pool[$], ref int timed, ref int low[$], ref int high[$]);
      longint open = env.now + LEAD_IN;
      env.send(ev, open);
      timed_usage_read(open, READ_FIRST + (timed % READ_STEPS) * READ_STEP, pool);
      timed++;
      env.drain();
      kinds_count(env.model.all_events[$], low, high);
      foreach (wildcards[b]) begin
        string what = $sformatf("wildcard of bank %0d after %s", b, env.model.all_events[$].name());
        int model_low;
        int model_high;
        env.model.usage_range(wildcards[b], model_low, model_high);
        if (env.model.usage_inexact == 0) begin
          check_value({what, ": model count, least"}, model_low, low[b]);
          check_value({what, ": model count, most"}, model_high, high[b]);
        end else if (model_low < low[b] || model_high > high[b]) begin
          env.fail($sformatf(
                   "%s: model range %0d to %0d outside %0d to %0d",
                   what,
                   model_low,
                   model_high,
                   low[b],
                   high[b]
                   ));
        end
        check_usage(wildcards[b], what);
      end
    endtask

    // The wildcards' counts after one event, by its snapshot, its valid layers and whether its
    // match may have been cut before the copy
    function void kinds_count(ref_event ev, ref int low[$], ref int high[$]);
      bit cut = ev.flushed || ev.seen_trailer[48+ST_FLUSHED] || ev.seen_trailer[48+ST_ENC_DEADLINE];
      if (ev.snap.usage_freeze) return;
      foreach (wildcards[b]) begin
        bit flag = ev.snap.bank_enable[b] && $countones(ev.valid_mask) >= int'(ev.snap.majority);
        // A skipped clear may leave the counts as they were until a later event
        if (ev.snap.usage_clear) begin
          low[b] = 0;
          if (!ev.may_skip) high[b] = 0;
        end
        if (cut) begin
          if (ev.snap.bank_enable[b]) high[b]++;
        end else if (ev.may_skip) begin
          if (flag) high[b]++;
        end else if (flag) begin
          low[b]++;
          high[b]++;
        end
      end
    endfunction

    // A read whose address is written at the given cycle of an event, checked against the model
    task timed_usage_read(longint open, int offset, int pool[$]);
      int road = pool[$urandom%pool.size()];
      env.wait_until(open + offset);
      check_usage(road, $sformatf("read %0d cycles into an event", offset));
    endtask
  endclass



  // ==========================================================================
  // LATE-CLOSED EVENTS AND STAGE DEADLINES
  // ==========================================================================
  // One event of a schedule, opened gap cycles after the one before it
  class planned_event;
    int mix;
    int loss;  // 0 whole, 1 the lost layer sends no trailer, 2 the lost layer is silent
    int gap;
    int lost_skew;  // start of the lost layer after the opening, -1 for the usual skew
    bit lost_dead;  // the lost layer is dead in the event's snapshot and sends nothing
    int kept;  // tracks that pass the chi-square cut, -1 for the default cut
    int comb_deadline;  // -1 for the default
    int dup_deadline;

    function new(int mix, int loss, int gap, int kept = -1);
      this.mix = mix;
      this.loss = loss;
      this.gap = gap;
      this.kept = kept;
      lost_skew = -1;
      lost_dead = 0;
      comb_deadline = -1;
      dup_deadline = -1;
    endfunction
  endclass

  class tb_deadline_tests extends tb_count_tests;
    localparam int MIXES = 3;
    localparam int MIX_LAST = 0;  // single roads, then roads of 16
    localparam int MIX_FIRST = 1;  // roads of 16, then single roads
    localparam int MIX_LIGHT = 2;  // single roads only
    localparam int LOST = LAYERS - 1;  // the layer closed by the input deadline, wild in every road
    localparam int LOST_SET = 1 + LOST;  // constant set of every combination
    localparam int MIX_SS = 128;  // superstrips of one mix, its modules' superstrip base
    localparam int MIX_ROADS = 256;
    localparam int LIST_STRIP = 0;  // two lists of eight at strips 0 and 1 on a heavy layer
    localparam int COMMON_STRIP = 2;  // one shared stub on layers 2 to 4
    localparam int LIST_LAYER = 2;  // heavy layers are 2 to 4 in turn
    localparam int LATE_MARGIN = 8;  // cycles past the input deadline of a delayed lost layer
    localparam int PAIR_GAP = 100;  // openings of two late-closed events in a row
    localparam int KEPT_CASES = 6;
    localparam int ALL_PASS = -1;

    // Kept tracks of the late-closed events: the lowest chi-square values pass, apart from the
    // last case, where every track passes and the list fills from the first combinations
    int kept_case[KEPT_CASES] = '{0, 1, 32, 63, 64, ALL_PASS};
    string mix_name[MIXES] = '{"heavy roads last", "heavy roads first", "light roads only"};
    int mix_module[MIXES][LAYERS];
    road_plan mix_plan[MIXES];
    int phi_pos[LAYERS];
    int z_pos[LAYERS];
    int calib_serial[MIXES];
    int flood_shift;  // set of the lowest flood road
    regs_t defaults;

    function new(tb_env env);
      super.new(env);
      defaults = reset_regs(env.banks);
    endfunction

    task run(string name);
      case (name)
        "top_late_close_tracks": late_tracks(0, 0);
        "top_late_close_stream": late_tracks(1, 0);
        "top_late_close_join": late_tracks(1, 1);
        "top_late_close_pair": late_pair_and_flush();
        "top_late_close_backpressure": late_backpressure();
        "top_deadline_cut": deadline_cut();
        "top_trailer_pairs": trailer_pairs(8);
        default: begin
          super.run(name);
          return;
        end
      endcase
      env.finish();
    endtask

    // ------------------------------------------------------------------------
    // ROAD MIXES
    // ------------------------------------------------------------------------
    function int heavy_roads();
      return env.comb_cap / (2 * ROAD_COMB_CAP) + 1;
    endfunction

    function string mix_order(int mix);
      int heavies = heavy_roads();
      int singles = env.comb_cap - 1 - ROAD_COMB_CAP * heavies;
      case (mix)
        MIX_LAST:  return {letters("S", singles), letters("H", heavies)};
        MIX_FIRST: return {letters("H", heavies), letters("S", singles)};
        default:   return letters("S", ROAD_CAP - 1);
      endcase
    endfunction

    // Single roads (S) and roads of 16 (H) in the order given. Every road has its own pair of
    // strips on layers 0 and 1, a road of 16 has its two lists of eight on one of layers 2 to 4,
    // the other layers hold one shared stub, and the lost layer is wild. Layer 1 sets chi-square
    // row 4 and the stubs of layers 0 and 2 to 4 row 5 (load_chi2_constants), so that the
    // combinations differ in chi-square and the last roads have the lowest.
    function road_plan mix_roads(string order, int mix);
      road_plan plan = new();
      int base = mix * MIX_SS;
      int heavies = 0;
      int singles = 0;
      int heavy_count = 0;
      int single_count;
      int single_strip;
      for (int j = 0; j < order.len(); j++) heavy_count += int'(order[j] == "H");
      single_count = order.len() - heavy_count;
      single_strip = heavy_count + 2;
      for (int j = 0; j < order.len(); j++) begin
        logic [71:0] words;
        bit heavy = order[j] == "H";
        int list_layer = LIST_LAYER + heavies % (LOST - LIST_LAYER);
        int strip[LAYERS];
        for (int layer = 0; layer < LAYERS; layer++) strip[layer] = COMMON_STRIP;
        if (heavy) begin
          strip[0] = 0;
          strip[1] = 1 + heavy_count - 1 - heavies;
          strip[list_layer] = LIST_STRIP;
        end else begin
          strip[0] = singles % 16;
          strip[1] = single_strip + (single_count - 1 - singles) / 16;
        end
        for (int layer = 0; layer < LAYERS; layer++) begin
          int ss = base + strip[layer];
          if (layer == LOST) begin
            words[12*layer+:12] = layer_word(3, 0);
          end else if (heavy && layer == list_layer) begin
            words[12*layer+:12] = layer_word(1, ss);
            plan.stubs[layer][ss] = SS_CAP;
            plan.stubs[layer][ss+1] = SS_CAP;
          end else begin
            words[12*layer+:12]   = layer_word(0, ss);
            plan.stubs[layer][ss] = 1;
          end
        end
        plan.add_road(mix * MIX_ROADS + j, words, heavy ? ROAD_COMB_CAP : 1);
        if (heavy) heavies++;
        else singles++;
      end
      return plan;
    endfunction

    // One module per mix and layer, whose superstrip is the mix's base plus the strip. The
    // modules of a layer share their phi and z positions, so one constant set serves all mixes.
    task load_mixes();
      logic [127:0] beats[$];
      bit used[LAYERS][int];
      for (int layer = 0; layer < LAYERS; layer++) begin
        phi_pos[layer] = $urandom % 64;
        z_pos[layer]   = $urandom % 32;
        for (int mix = 0; mix < MIXES; mix++) begin
          int id;
          do id = free_module(layer); while (used[layer].exists(id));
          used[layer][id] = 1;
          mix_module[mix][layer] = id;
          beats.push_back(
              map_beat(
              layer, id, map_entry(1, 0, 1023, mix * MIX_SS, 0, 5, phi_pos[layer], z_pos[layer])));
        end
      end
      env.load(beats);
      for (int mix = 0; mix < MIXES; mix++) begin
        mix_plan[mix] = mix_roads(mix_order(mix), mix);
        beats.delete();
        foreach (mix_plan[mix].ids[r]) begin
          env.road_taken[mix_plan[mix].ids[r]] = 1;
          beats.push_back(pattern_beat(mix_plan[mix].ids[r], mix_plan[mix].words[r], 1'b1));
        end
        env.load(beats);
      end
      load_chi2_constants();
    endtask

    // Rows 4 and 5 of the lost layer's set, the other chi-square rows zero:
    //   v4 = 16 * strip of layer 1
    //   v5 = strip of layer 0 + sum over layers 2 to 4 of (8 * (strip - COMMON_STRIP) + z strip)
    // The offsets take out the module positions. v5 lies in 0 to 15 for a single road and in
    // -16 to -1 for a road of 16, so that no two combinations of a mix share a chi-square below
    // the top of its range.
    task load_chi2_constants();
      logic [127:0] beats[$];
      for (int row = FIT_PARAMS; row < FIT_ROWS; row++) begin
        longint coef[FIT_COORDS];
        longint offset = 0;
        foreach (coef[j]) coef[j] = 0;
        if (row == FIT_PARAMS) begin
          coef[2] = 16 << FIT_SHIFT;
          offset  = -coef[2] * phi_pos[1] * 1024;
        end else if (row == FIT_PARAMS + 1) begin
          coef[0] = 1 << FIT_SHIFT;
          offset  = -coef[0] * phi_pos[0] * 1024;
          for (int layer = LIST_LAYER; layer < LOST; layer++) begin
            coef[2*layer]   = 8 << FIT_SHIFT;
            coef[2*layer+1] = 1 << FIT_SHIFT;
            offset -= coef[2*layer] * (phi_pos[layer] * 1024 + COMMON_STRIP)
                + coef[2*layer+1] * z_pos[layer] * 32;
          end
        end
        for (int group = 0; group < FIT_GROUPS; group++) begin
          logic [95:0] data = '0;
          if (group == FIT_GROUPS - 1) begin
            data[35:0] = 36'(offset);
          end else begin
            for (int i = 0; i < GROUP_COEFS; i++) begin
              data[18*i+:18] = 18'(coef[GROUP_COEFS*group+i]);
            end
          end
          beats.push_back(const_beat(LOST_SET, row, group, data));
        end
      end
      env.load(beats);
    endtask

    function tb_event mix_event(int mix);
      road_plan plan = mix_plan[mix];
      tb_event ev = new(next_id++);
      int base = mix * MIX_SS;
      for (int layer = 0; layer < LAYERS; layer++) begin
        for (int ss = base; ss < base + MIX_SS; ss++) begin
          for (int z = 0; z < plan.stubs[layer][ss]; z++) begin
            ev.layer[layer].stubs.push_back(stub_word(
                                            mix_module[mix][layer], ss - base, z, $urandom % 32));
          end
        end
        ev.skew[layer] = $urandom % 4;
      end
      ev.shuffle_stubs();
      return ev;
    endfunction

    // Chi-square cut under which exactly the given number of the event's combinations pass;
    // returns 0 when ties leave no such cut
    function bit cut_for(ref_event ev, int kept, output logic [17:0] cut);
      longint chi2[$];
      cut = defaults.chi2_cut;
      if (kept == ALL_PASS) return 1;
      foreach (ev.combs[c]) chi2.push_back(ev.combs[c].chi2);
      chi2.sort();
      if (chi2.size() <= kept) return 0;
      if (kept == 0) begin
        if (chi2[0] == 0) return 0;
        cut = 18'(chi2[0] - 1);
        return 1;
      end
      if (chi2[kept-1] == chi2[kept]) return 0;
      cut = 18'(chi2[kept-1]);
      return 1;
    endfunction

    task mix_setup();
      start(8, 0, 0);
      load_mixes();
      env.axil_write(REG_MAJORITY, 32'(defaults.majority));
      env.axil_write(REG_DUP_THRESHOLD, 32'd0);
      env.set_run(1);
      env.loose_stages = 1;
      comb_timing::clear();
      dup_timing::passes.delete();
    endtask

    // ------------------------------------------------------------------------
    // SCHEDULES
    // ------------------------------------------------------------------------
    function planned_event late_event(int mix, int loss, int gap, int kept);
      planned_event p = new(mix, loss, gap, kept);
      return p;
    endfunction

    // The event after a late-closed one. A header of the lost layer before the late event's
    // input deadline would close that layer first, so in a stream the lost layer of the event
    // after is dead in its snapshot and sends nothing, or with rejoin set it sends after that
    // deadline.
    function planned_event after_late(int mix, int gap, bit rejoin = 0);
      planned_event p = new(mix, 0, gap);
      if (gap < int'(defaults.input_deadline)) begin
        if (rejoin) p.lost_skew = int'(defaults.input_deadline) - gap + LATE_MARGIN;
        else p.lost_dead = 1;
      end
      return p;
    endfunction

    // Writes the settings an event needs midway after the opening before it, queues each event
    // ahead of its opening, and returns the serial of the first. Every event must be accepted,
    // so event k of the schedule has serial first + k.
    task run_schedule(planned_event plan[$], output int first, input bit drain = 1);
      longint at = env.now + LEAD_IN;
      logic [31:0] current[4];
      logic [11:0] address[4] = '{
          REG_CHI2_CUT,
          REG_COMB_DEADLINE,
          REG_DUP_DEADLINE,
          REG_DEAD_LAYERS
      };
      current[0] = 32'(env.model.regs.chi2_cut);
      current[1] = 32'(env.model.regs.comb_deadline);
      current[2] = 32'(env.model.regs.dup_deadline);
      current[3] = 32'(env.model.regs.dead);
      first = env.model.serial;
      foreach (plan[k]) begin
        planned_event p = plan[k];
        tb_event sent = mix_event(p.mix);
        logic [31:0] wanted[4];
        logic [17:0] cut = defaults.chi2_cut;
        if (k > 0) begin
          env.wait_until(at + MIDWAY);
          at += p.gap;
        end
        if (p.kept != ALL_PASS) begin
          ref_event calib = find_event(calib_serial[p.mix]);
          if (calib == null || !calib.computed) begin
            env.fail($sformatf("stimulus: no calibration event of the %s", mix_name[p.mix]));
          end else if (!cut_for(calib, p.kept, cut)) begin
            env.fail(
                $sformatf(
                "stimulus: no chi-square cut passes %0d tracks of the %s", p.kept, mix_name[p.mix]
                ));
          end
        end
        wanted[0] = 32'(cut);
        wanted[1] = p.comb_deadline < 0 ? 32'(defaults.comb_deadline) : 32'(p.comb_deadline);
        wanted[2] = p.dup_deadline < 0 ? 32'(defaults.dup_deadline) : 32'(p.dup_deadline);
        wanted[3] = p.lost_dead ? 32'd1 << LOST : 32'(defaults.dead);
        for (int i = 0; i < 4; i++) begin
          if (wanted[i] != current[i]) begin
            env.axil_write(address[i], wanted[i]);
            current[i] = wanted[i];
          end
        end
        if (env.now >= at) env.fail($sformatf("stimulus: event %0d of the schedule sent late", k));
        if (p.loss == 1) sent.layer[LOST].trailer_loss = 2;
        if (p.loss == 2 || p.lost_dead) sent.layer[LOST] = null;
        if (p.lost_skew >= 0) sent.skew[LOST] = p.lost_skew;
        if (p.loss > 0) env.cut_at_defaults[first+k] = 1;
        env.send(sent, at);
      end
      if (!drain) return;
      env.drain();
      check_value("events accepted of the schedule", env.model.serial - first, plan.size());
    endtask

    // The first whole event of each mix sets the chi-square cuts of the mix
    function void mark_calibration(planned_event plan[$], int first);
      bit seen[int];
      foreach (plan[k]) begin
        if (!seen.exists(plan[k].mix) && plan[k].loss == 0 && plan[k].kept == ALL_PASS) begin
          seen[plan[k].mix] = 1;
          calib_serial[plan[k].mix] = first + k;
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // CHECKS
    // ------------------------------------------------------------------------
    function string timing_text(ref_event ev);
      comb_pass_t roads;
      comb_pass_t combs;
      dup_pass_t pass;
      bit road_seen = comb_timing::take(0, ev.slot, roads);
      bit comb_seen = comb_timing::take(1, ev.slot, combs);
      bit dup_seen = dup_timing::take(ev.slot, pass);
      string text = $sformatf(
          "%s%s:", ev.name(), ev.status[ST_INPUT_DEADLINE] ? ", late-closed" : ""
      );
      if (road_seen)
        text = {
          text, $sformatf(" roads at %0d to %0d,", roads.first - ev.t_open, roads.last - ev.t_open)
        };
      if (comb_seen) text = {text, $sformatf(" comb end at %0d,", combs.last - ev.t_open)};
      if (dup_seen) text = {text, $sformatf(" dup end at %0d,", pass.end_out - ev.t_open)};
      if (ev.records_first >= 0) begin
        text = {
          text,
          $sformatf(
              " %0d records at %0d to %0d,",
              ev.seen_records.size() / 2,
              ev.records_first - ev.t_open,
              ev.records_last - ev.t_open
          )
        };
      end else begin
        text = {text, " no records,"};
      end
      return {
        text,
        $sformatf(
            " trailer at %0d, late %0d, deadline bits %b",
            ev.presented - ev.t_open,
            ev.seen_trailer[48+ST_LATE],
            ev.seen_trailer[48+ST_DUP_DEADLINE-:3]
        )
      };
    endfunction

    // Every event of a schedule: whole events carry no deadline bit and pass the model exactly
    // (the environment's trailer check), late-closed ones carry the input deadline bit. The
    // trailer times are checked by the environment when its timing checks are on.
    function void check_schedule(string label, planned_event plan[$], int first);
      foreach (plan[k]) begin
        ref_event ev = find_event(first + k);
        if (ev == null) continue;
        $display("%s: %s", label, timing_text(ev));
        if (ev.presented == 0) begin
          env.fail({ev.name(), ": no trailer taken"});
          continue;
        end
        if (ev.flushed) continue;
        check_value({"input deadline bit of ", ev.name()}, ev.seen_trailer[48+ST_INPUT_DEADLINE],
                    plan[k].loss > 0);
        check_value({"invalid lost layer of ", ev.name()}, ev.seen_trailer[42+LOST],
                    plan[k].loss > 0);
        if (plan[k].loss == 0 && plan[k].comb_deadline < 0 && plan[k].dup_deadline < 0) begin
          check_value({"deadline bits of ", ev.name()}, ev.seen_trailer[48+ST_DUP_DEADLINE-:3], 0);
        end
        if (plan[k].loss > 0 && env.timing_checks) begin
          check_value({"late bit of ", ev.name()}, ev.seen_trailer[48+ST_LATE], 0);
          check_value({"trailer time of ", ev.name()}, ev.presented - ev.t_open,
                      defaults.out_latency);
        end
        if (plan[k].kept != ALL_PASS && ev.seen_trailer[48+ST_DUP_DEADLINE-:3] == 0) begin
          check_value({"tracks of ", ev.name()}, ev.seen_trailer[22:16],
                      plan[k].kept > TRACK_CAP ? TRACK_CAP : plan[k].kept);
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // LATE-CLOSED EVENTS AT EVERY TRACK COUNT
    // ------------------------------------------------------------------------
    // For each mix, a whole event and then, for each track count, a late-closed event followed
    // by a whole one. The lost layer loses its trailer or stays silent, in turn. In a stream the
    // whole event after a late one opens 144 cycles after it, so the late event lies between
    // two whole events at the caps; otherwise it opens after the late event's input deadline.
    task late_tracks(bit stream, bit rejoin);
      planned_event plan[$];
      int first;
      string label = !stream ? "late close" : rejoin ? "late join" : "late close in a stream";
      mix_setup();
      for (int mix = 0; mix < MIXES; mix++) begin
        planned_event whole = new(mix, 0, plan.size() == 0 ? 0 : PERIOD);
        plan.push_back(whole);
        for (int n = 0; n < KEPT_CASES; n++) begin
          plan.push_back(late_event(mix, 1 + n % 2, PERIOD, kept_case[n]));
          plan.push_back(stream ? after_late(mix, PERIOD, rejoin) : after_late(
                         mix, int'(defaults.input_deadline) + 2 * LATE_MARGIN));
        end
      end
      mark_calibration(plan, env.model.serial);
      run_schedule(plan, first);
      for (int mix = 0; mix < MIXES; mix++) begin
        check_plan({label, ", ", mix_name[mix]}, mix_plan[mix], calib_serial[mix], 1);
      end
      check_schedule(label, plan, first);
      check_one_trailer_each(first);
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // TWO IN A ROW, AND A FLUSH AFTER ONE
    // ------------------------------------------------------------------------
    // Two late-closed events opened 100 cycles apart at the caps, the second's lost layer
    // joining after the first's input deadline, then a whole event 144 cycles after the second
    // and another after a gap. Then a late-closed event and a whole one 144 cycles after it,
    // flushed once the late event's output has started, and two whole events opened after the
    // flush.
    task late_pair_and_flush();
      localparam int FLUSH_LATE = 5;
      localparam int FLUSHED = 6;
      localparam int WAIT_LIMIT = 2000;
      planned_event plan[$];
      planned_event tail[$];
      planned_event second;
      planned_event whole;
      ref_event late;
      ref_event flushed;
      int first;
      int rest;
      int waited = 0;
      mix_setup();
      whole = new(MIX_LAST, 0, 0);
      plan.push_back(whole);
      plan.push_back(late_event(MIX_LAST, 1, PERIOD, ALL_PASS));
      second = late_event(MIX_LAST, 1, PAIR_GAP, ALL_PASS);
      second.lost_skew = int'(defaults.input_deadline) - PAIR_GAP + LATE_MARGIN;
      plan.push_back(second);
      plan.push_back(after_late(MIX_LAST, PERIOD));
      whole = new(MIX_LAST, 0, 2 * PERIOD);
      plan.push_back(whole);
      plan.push_back(late_event(MIX_LAST, 1, PERIOD, ALL_PASS));
      plan.push_back(after_late(MIX_LAST, PERIOD));
      mark_calibration(plan, env.model.serial);
      run_schedule(plan, first, 0);

      late = find_event(first + FLUSH_LATE);
      while ((late == null || !late.output_started) && waited < WAIT_LIMIT) begin
        @(posedge env.vif.clk);
        late = find_event(first + FLUSH_LATE);
        waited++;
      end
      if (late == null || !late.output_started) env.fail("the late event's output never started");
      soft_flush_write();
      flushed = find_event(first + FLUSHED);
      if (flushed == null) env.fail("the event after the late one was not open at the flush");
      else check_value({"flush of ", flushed.name()}, flushed.flushed, 1);
      if (late != null) check_value({"flush of ", late.name()}, late.flushed, 0);

      whole = new(MIX_LAST, 0, 0);
      tail.push_back(whole);
      whole = new(MIX_LAST, 0, PERIOD);
      tail.push_back(whole);
      run_schedule(tail, rest);
      check_schedule("late pair", plan, first);
      check_schedule("after the flush", tail, rest);
      if (flushed != null) begin
        check_value({"flushed bit of ", flushed.name()}, flushed.seen_trailer[48+ST_FLUSHED], 1);
        check_value({"tracks of ", flushed.name()}, flushed.seen_trailer[22:16], 0);
        check_value({"late bit of ", flushed.name()}, flushed.seen_trailer[48+ST_LATE], 0);
        check_value({"trailer time of ", flushed.name()}, flushed.presented - flushed.t_open,
                    defaults.out_latency);
      end
      check_one_trailer_each(first);
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // OUTPUT BACKPRESSURE
    // ------------------------------------------------------------------------
    // Three late-closed events at the caps with 64 kept tracks, each followed by a whole event
    // after its input deadline. Track ready goes low for 12 cycles from the first record of the
    // first, from the first record of the second to 16 cycles past its due cycle, and from the
    // third's due cycle to 12 past it. A trailer is presented in its due cycle once its records
    // are sent, or else as soon as they are, in the cycle after the last record moves, with the
    // late bit. The records of an event follow the previous trailer. The third must present its
    // trailer on time and hold it through the stretch.
    task late_backpressure();
      localparam int SHORT_HOLD = 12;
      localparam int PAST_DUE = 16;
      localparam int AT_DUE = 12;
      planned_event plan[$];
      planned_event whole;
      int first;
      int after = int'(defaults.input_deadline) + 2 * LATE_MARGIN;
      mix_setup();
      env.timing_checks = 0;
      whole = new(MIX_LAST, 0, 0);
      plan.push_back(whole);
      for (int n = 0; n < 3; n++) begin
        plan.push_back(late_event(MIX_LAST, 1, PERIOD, ALL_PASS));
        plan.push_back(after_late(MIX_LAST, after));
      end
      whole = new(MIX_LAST, 0, PERIOD);
      plan.push_back(whole);
      mark_calibration(plan, env.model.serial);
      first = env.model.serial;
      env.hold_for[first+1] = SHORT_HOLD;
      env.hold_past_due[first+3] = PAST_DUE;
      env.hold_at_due[first+5] = AT_DUE;
      run_schedule(plan, first);
      check_schedule("backpressure", plan, first);

      foreach (plan[k]) begin
        ref_event ev = find_event(first + k);
        ref_event previous = find_event(first + k - 1);
        longint   expected;
        if (ev == null || ev.presented == 0) continue;
        expected = ev.due();
        if (ev.records_last >= expected) expected = ev.records_last + 1;
        if (previous != null && previous.taken >= expected) expected = previous.taken + 1;
        check_value({"trailer presentation of ", ev.name()}, ev.presented, expected);
        check_value({"late bit of ", ev.name()}, ev.seen_trailer[48+ST_LATE],
                    ev.presented > ev.due());
        if (previous != null && ev.records_first >= 0 && ev.records_first <= previous.taken) begin
          env.fail({ev.name(), ": a record moved before the previous trailer"});
        end
        if (k == 3)
          check_value({"late bit of ", ev.name(), ", held past due"}, ev.seen_trailer[48+ST_LATE],
                      1);
        if (k == 5) begin
          check_value({"trailer time of ", ev.name(), ", held at due"}, ev.presented - ev.t_open,
                      defaults.out_latency);
          check_value({"trailer taken after the stretch, ", ev.name()}, ev.taken - ev.t_open,
                      defaults.out_latency + AT_DUE + 1);
        end
      end
      check_one_trailer_each(first);
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // LOWERED STAGE DEADLINES
    // ------------------------------------------------------------------------
    // Comb's and dup's timing of a whole event, in cycles after its opening: first and last
    // road into comb, comb's end marker, first track and last end marker into dup
    function bit stage_times(ref_event ev, output int times[5]);
      comb_pass_t roads;
      comb_pass_t combs;
      dup_pass_t pass;
      bit road_seen = comb_timing::take(0, ev.slot, roads);
      bit comb_seen = comb_timing::take(1, ev.slot, combs);
      bit dup_seen = dup_timing::take(ev.slot, pass);
      times[0] = int'(roads.first - ev.t_open);
      times[1] = int'(roads.last - ev.t_open);
      times[2] = int'(combs.last - ev.t_open);
      times[3] = int'(pass.first_in - ev.t_open);
      times[4] = int'(pass.last_in - ev.t_open);
      return road_seen && comb_seen && dup_seen;
    endfunction

    // Heavy events at the caps whose 64 lowest chi-square values, the last combinations, pass.
    // The comb deadline is lowered for one event among its roads and for one after its last
    // road, and the dup deadline for one while comb still sends and for one just before the
    // last end marker enters dup. Each is restored for the event after it.
    task deadline_cut();
      localparam int CALIBRATION = 3;
      planned_event plan[$];
      planned_event p;
      int first;
      int times[5];
      int low[4];
      string where[4] = '{
          "among the roads",
          "after the last road",
          "while comb sends",
          "before dup's last input"
      };
      mix_setup();
      for (int k = 0; k < CALIBRATION; k++) begin
        p = new(MIX_LAST, 0, k == 0 ? 0 : PERIOD, k == 0 ? ALL_PASS : TRACK_CAP);
        plan.push_back(p);
      end
      mark_calibration(plan, env.model.serial);
      run_schedule(plan, first);
      for (int k = 0; k < CALIBRATION; k++) begin
        ref_event ev = find_event(first + k);
        if (ev == null || !stage_times(ev, times)) env.fail("no stage timing of a whole event");
      end
      $display("whole event: roads at %0d to %0d, comb end at %0d, dup input from %0d to %0d",
               times[0], times[1], times[2], times[3], times[4]);
      low[0] = (times[0] + times[1]) / 2;
      low[1] = (times[1] + times[2]) / 2;
      low[2] = (times[3] + times[2]) / 2;
      low[3] = times[4] - 2;
      if (low[0] <= times[0] || low[1] <= times[1] + 1 || low[1] >= times[2] - 1
          || low[2] <= times[3] || low[2] >= times[2] || low[3] <= low[2]) begin
        env.fail("stimulus: the stages' timing leaves no room for the lowered deadlines");
      end

      plan.delete();
      p = new(MIX_LAST, 0, 0, TRACK_CAP);
      plan.push_back(p);
      for (int c = 0; c < 4; c++) begin
        p = new(MIX_LAST, 0, PERIOD, TRACK_CAP);
        if (c < 2) p.comb_deadline = low[c];
        else p.dup_deadline = low[c];
        plan.push_back(p);
        p = new(MIX_LAST, 0, PERIOD, TRACK_CAP);
        plan.push_back(p);
      end
      run_schedule(plan, first);
      check_schedule("lowered deadlines", plan, first);
      for (int c = 0; c < 4; c++) begin
        ref_event ev = find_event(first + 1 + 2 * c);
        int stage = c < 2 ? 1 : 2;
        if (ev == null || ev.presented == 0) continue;
        $display("%s deadline %0d %s: %0d records", c < 2 ? "comb" : "dup", low[c], where[c],
                 ev.seen_records.size() / 2);
        for (int s = 0; s < 3; s++) begin
          check_value($sformatf("deadline bit %0d of %s", ST_ENC_DEADLINE + s, ev.name()),
                      ev.seen_trailer[48+ST_ENC_DEADLINE+s], s == stage);
        end
        check_value({"input deadline bit of ", ev.name()}, ev.seen_trailer[48+ST_INPUT_DEADLINE],
                    0);
      end
      check_one_trailer_each(first);
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // TRAILERS DUE IN CONSECUTIVE CYCLES
    // ------------------------------------------------------------------------
    // Layers 0 and 1 alone are live. In each pair both layers send the header of the next ID in
    // one cycle, and layer 1 follows it at once with the header of the ID after, which takes the
    // layer out of the first event and opens the second one a cycle after the first. The second
    // event closes at the input deadline or at the next pair, so the two trailers carry no
    // record and are due a cycle apart.
    localparam int PAIR_SPACING = 200;

    task trailer_pairs(int pairs);
      tb_track none[$];
      tb_track tracks[$];
      int roads[$];
      int first;
      int on_time = 0;
      longint open;
      start(8, 0, 0);
      random_tracks(20, tracks);
      env.load_patterns(tracks, roads, 10);
      env.axil_write(REG_DEAD_LAYERS, 32'b111100);
      env.set_run(1);
      first = env.model.serial;
      open  = env.now + LEAD_IN;
      for (int i = 0; i < pairs; i++) begin
        tb_event opening = env.make_event(next_id, none, 0, 0);
        tb_event second = env.make_event(next_id + 1, none, 0, 0);
        next_id += 2;
        for (int layer = 2; layer < LAYERS; layer++) begin
          opening.layer[layer] = null;
          second.layer[layer]  = null;
        end
        opening.layer[1].trailer_loss = 2;
        opening.error[1] = ERR_MISSING_TRAILER;
        second.layer[0] = null;
        env.send(opening, open + i * PAIR_SPACING);
        env.send(second, open + i * PAIR_SPACING + 1);
      end
      env.drain();

      // Stimulus check: every pair due a cycle apart, both trailers at their due cycles
      for (int k = 1; k < env.model.all_events.size(); k++) begin
        ref_event ev = env.model.all_events[k];
        ref_event earlier = env.model.all_events[k-1];
        if (earlier.serial < first) continue;
        if (ev.due() == earlier.due() + 1 && ev.presented == ev.due()
            && earlier.presented == earlier.due()) begin
          on_time++;
        end
      end
      $display("%0d of %0d pairs due a cycle apart left on time", on_time, pairs);
      if (on_time != pairs) env.fail("stimulus: not every pair was due a cycle apart and on time");
      env.axil_write(REG_DEAD_LAYERS, 32'd0);
    endtask

    // ------------------------------------------------------------------------
    // FLOOD SETS AND SPREAD TRACKS
    // ------------------------------------------------------------------------
    function int free_road(int low = 0, int high = -1);
      int road;
      if (high < 0) high = env.banks * env.patterns_per_bank - 1;
      do road = low + $urandom % (high - low + 1); while (env.road_taken.exists(road));
      env.road_taken[road] = 1;
      return road;
    endfunction

    // Flood patterns around one track, ranked by road ID, rank r missing layer
    // (r + shift) mod 7 - 1, so that the granted roads take the sets in turn
    task load_flood_sets(int count);
      logic [127:0] beats[$];
      int flood_roads[$];
      int code[LAYERS];
      flood_shift = $urandom % FIT_SETS;
      flood_track = env.geometry.random_track();
      have_flood  = 1;
      for (int i = 0; i < count; i++) flood_roads.push_back(free_road());
      flood_roads.sort();
      foreach (flood_roads[rank]) begin
        int set = (rank + flood_shift) % FIT_SETS;
        foreach (code[layer]) code[layer] = set == 1 + layer ? 3 : 2;
        beats.push_back(pattern_beat(flood_roads[rank], flood_track.words(code), 1'b1));
      end
      env.load(beats);
    endtask

    // Tracks at one stub per layer, on superstrips apart from each other
    function void apart_tracks(int count, ref tb_track tracks[$]);
      tracks.delete();
      while (tracks.size() < count) begin
        tb_track track = env.geometry.random_track();
        bit clash = 0;
        foreach (tracks[i]) begin
          for (int layer = 0; layer < LAYERS; layer++) begin
            if (tracks[i].ss[layer] == track.ss[layer]) clash = 1;
          end
        end
        for (int layer = 0; layer < LAYERS; layer++) if (env.hot(layer, track.ss[layer])) clash = 1;
        if (!clash) tracks.push_back(track);
      end
    endfunction

    // ------------------------------------------------------------------------
    // CUTS AND A FLUSH
    // ------------------------------------------------------------------------
    // Stimulus checks of the two streams of cuts_and_flush, given by the test that runs it
    virtual function void check_cut_stream(int first, int lowered_stage[]);
    endfunction

    virtual function void check_flush_stream(int first, int flush_event);
    endfunction

    // Busy events with the comb and then the dup deadline lowered for two events each, then a
    // soft flush on a full event. With clear set, every noise stub keeps clear of the flood.
    task cuts_and_flush(tb_track tracks[$], bit clear);
      localparam int STAGES = 2;
      localparam int PER_STAGE = 2;
      localparam int EVENTS = 1 + STAGES * (PER_STAGE + 1);
      localparam int FLUSH_EVENT = 2;
      localparam int FLUSH_EVENTS = 5;
      logic [11:0] address[STAGES] = '{REG_COMB_DEADLINE, REG_DUP_DEADLINE};
      int standard[STAGES] = '{defaults.comb_deadline, defaults.dup_deadline};
      int low[STAGES] = '{COMB_LOW, DUP_LOW};
      int lowered_stage[];
      longint open;
      int first;
      int flushed = 0;
      env.loose_stages = 1;
      plan_lowered(STAGES, PER_STAGE, EVENTS, lowered_stage);
      first = env.model.serial;
      send_lowered(tracks, lowered_stage, address, low, standard, clear);
      check_lowered(first, lowered_stage, ST_COMB_DEADLINE, STAGES);
      check_cut_stream(first, lowered_stage);

      // Soft flush while a full event is in the pipeline, events after it compared whole
      env.loose_stages = 0;
      first = env.model.serial;
      open = env.now + LEAD_IN;
      for (int i = 0; i < FLUSH_EVENTS; i++) begin
        tb_event ev = clear ? clear_busy_event(tracks) : busy_event(tracks);
        if (i == FLUSH_EVENT) begin
          for (int layer = 0; layer < LAYERS; layer++) begin
            while (ev.layer[layer].stubs.size() < MAX_STUBS) begin
              int ss;
              ev.layer[layer].stubs.push_back(clear ? clear_stub(layer) : env.geometry.random_stub(
                                              layer, ss));
            end
          end
        end
        env.send(ev, open + i * PERIOD);
        if (i == FLUSH_EVENT) begin
          env.wait_until(open + i * PERIOD + 100);
          env.axil_write(REG_CTRL, (32'd1 << CTRL_RUN) | (32'd1 << CTRL_FLUSH));
        end else begin
          env.wait_until(open + i * PERIOD + MIDWAY);
        end
      end
      env.drain();
      foreach (env.model.all_events[k]) begin
        if (env.model.all_events[k].serial >= first && env.model.all_events[k].flushed) flushed++;
      end
      $display("%0d events flushed", flushed);
      if (flushed == 0) env.fail("stimulus: no event flushed");
      check_flush_stream(first, FLUSH_EVENT);
      env.check_counters();
    endtask
  endclass

  // ==========================================================================
  // FIVE-PARAMETER SETS
  // ==========================================================================
  class tb_five_param_tests extends tb_deadline_tests;
    localparam longint OFFSET_MAX = (longint'(1) << (OFFSET_W - 1)) - 1;
    localparam longint OFFSET_MIN = -(longint'(1) << (OFFSET_W - 1));
    localparam int FIELD_PHASES = 2;
    localparam int RESET_LENGTH = 16;
    localparam int HIGH_ROAD = 300;  // above one bank at 256 patterns per bank

    bit kinds[FIT_SETS];

    function new(tb_env env);
      super.new(env);
    endfunction

    task run(string name);
      case (name)
        "top_five_caps_mix": caps_mix(env.banks > 2 ? 4 : 6);
        "top_five_record_fields": record_fields();
        "top_five_cut_edge": cut_edge();
        "top_five_kind_readback": kind_readback();
        "top_five_kind_running": kind_while_running();
        "top_five_reset": reset_with_five();
        "top_five_dup_kinds": dup_across_kinds();
        "top_five_flush_cuts": flush_and_cuts();
        "top_five_bank_roads": bank_roads();
        default: begin
          super.run(name);
          return;
        end
      endcase
      env.finish();
    endtask

    // ------------------------------------------------------------------------
    // KINDS AND CONSTANTS
    // ------------------------------------------------------------------------
    function void random_kinds();
      int fives;
      do begin
        fives = 0;
        foreach (kinds[set]) begin
          kinds[set] = 1'($urandom);
          fives += kinds[set];
        end
      end while (fives == 0 || fives == FIT_SETS);
    endfunction

    function string kinds_text();
      string text = "";
      foreach (kinds[set]) text = {text, kinds[set] ? "5" : "4"};
      return text;
    endfunction

    // Offset beats of row 0, which carry the kind bits, with the offsets already loaded
    function void kind_beats(ref logic [127:0] beats[$]);
      for (int set = 0; set < FIT_SETS; set++) begin
        beats.push_back(
            const_beat(
            set, KIND_ROW, FIT_GROUPS - 1, offset_data(env.tables.offset[set][KIND_ROW], kinds[set])
            ));
      end
    endfunction

    task load_kinds();
      logic [127:0] beats[$];
      kind_beats(beats);
      env.load(beats);
      $display("%0d: kinds by set %s", env.now, kinds_text());
    endtask

    // Rows of offsets alone, so that every value of the set is known whatever the stubs
    function void offset_set(ref logic [127:0] beats[$], input int set, longint offset[FIT_ROWS]);
      for (int row = 0; row < FIT_ROWS; row++) begin
        for (int group = 0; group < FIT_GROUPS - 1; group++) begin
          beats.push_back(const_beat(set, row, group, '0));
        end
        beats.push_back(
            const_beat(
            set, row, FIT_GROUPS - 1, offset_data(offset[row], row == KIND_ROW && kinds[set])));
      end
    endfunction

    function longint value_offset(longint value);
      return value <<< FIT_SHIFT;
    endfunction

    // ------------------------------------------------------------------------
    // STIMULUS
    // ------------------------------------------------------------------------
    // A track's pattern, with a wildcard on one layer when set is above 0
    function logic [127:0] set_pattern(tb_track track, int road, int set);
      int code[LAYERS];
      foreach (code[layer]) code[layer] = set == 1 + layer ? 3 : 0;
      return pattern_beat(road, track.words(code), 1'b1);
    endfunction

    function tb_event stub_event(tb_track tracks[$], int doubled[$]);
      tb_event ev = env.make_event(next_id++, tracks, 0, 2);
      foreach (doubled[i]) begin
        tb_track track = tracks[doubled[i]];
        for (int layer = 0; layer < 4; layer++) begin
          ev.layer[layer].stubs.push_back(
              stub_word(track.module_id[layer], track.strip[layer], track.zstrip[layer], 0));
          ev.layer[layer].stubs.push_back(
              stub_word(track.module_id[layer], track.strip[layer], track.zstrip[layer], 1));
        end
      end
      ev.shuffle_stubs();
      return ev;
    endfunction

    function tb_event distinct_event(tb_track tracks[$], int count, int noise);
      tb_track pool  [$] = tracks;
      tb_track chosen[$];
      pool.shuffle();
      for (int t = 0; t < count; t++) chosen.push_back(pool[t]);
      return env.make_event(next_id++, chosen, noise, 0);
    endfunction

    function int count_five(ref_event ev, bit kept_only = 1);
      int fives = 0;
      if (kept_only) foreach (ev.kept[k]) fives += ev.kept[k].five_param;
      else foreach (ev.combs[c]) fives += ev.combs[c].five_param;
      return fives;
    endfunction

    // ------------------------------------------------------------------------
    // STREAM AT THE CAPS
    // ------------------------------------------------------------------------
    // Capped events whose first granted roads take the constant sets in turn. The kinds
    // alternate by set and are inverted halfway, so every event keeps tracks of both kinds.
    task caps_mix(int events);
      tb_track tracks[$];
      int roads[$];
      longint open;
      int first;
      int mixed = 0;
      int phase = $urandom % 2;
      start(16, 0, 0);
      foreach (kinds[set]) kinds[set] = (set + phase) % 2;
      load_kinds();
      random_tracks(60, tracks);
      env.load_patterns(tracks, roads, 10);
      load_flood_sets(300);
      env.axil_write(REG_DUP_THRESHOLD, 32'd0);
      env.set_run(1);
      first = env.model.serial;
      for (int half = 0; half < 2; half++) begin
        if (half == 1) begin
          env.set_run(0);
          foreach (kinds[set]) kinds[set] = !kinds[set];
          load_kinds();
          env.set_run(1);
        end
        open = env.now + LEAD_IN;
        for (int i = 0; i < events / 2; i++) begin
          env.send(capped_event(tracks, 0), open + i * PERIOD);
          env.wait_until(open + i * PERIOD + MIDWAY);
        end
        env.drain();
      end

      foreach (env.model.all_events[k]) begin
        ref_event ev = env.model.all_events[k];
        int fives;
        if (ev.serial < first) continue;
        fives = count_five(ev);
        $display("%s: %0d of %0d kept tracks five-parameter", ev.name(), fives, ev.kept.size());
        if (ev.status[ST_COMB_CAP] && ev.status[ST_TRACK_CAP] && fives > 0
            && fives < ev.kept.size()) begin
          mixed++;
        end else begin
          env.fail($sformatf(
                   "%s: stimulus missed a cap or a kind (status %b, %0d of %0d five-parameter)",
                   ev.name(),
                   ev.status,
                   fives,
                   ev.kept.size()
                   ));
        end
      end
      check_value("capped events of both kinds", mixed, 2 * (events / 2));
    endtask

    // ------------------------------------------------------------------------
    // RECORD FIELDS
    // ------------------------------------------------------------------------
    // One road per set on one track, and the last road of the build on a second track with
    // 16 combinations. Offsets alone put every parameter and parameter 4 at a saturation value,
    // and the chi-square saturated or not by set. The kinds alternate by set and are inverted
    // for the second phase.
    task record_fields();
      localparam int EVENTS = 2;
      tb_track tracks[$];
      int last_road = env.banks * env.patterns_per_bank - 1;
      int index_set = 5 + $urandom % 2;  // a wildcard on layer 4 or 5 keeps 16 combinations
      int set_road[FIT_SETS];
      logic [127:0] beats[$];
      longint open;
      int first;
      bit seen_high = 0;
      bit seen_low = 0;
      bit seen_last = 0;
      bit seen_index = 0;
      bit seen_missing[2] = '{0, 0};
      start(8, 0, 0);
      apart_tracks(2, tracks);

      // Roads of every set, one of them in the upper half of the build
      env.road_taken[last_road] = 1;
      foreach (set_road[set]) begin
        set_road[set] = set == 0 ? free_road(env.banks * env.patterns_per_bank / 2, last_road - 1) :
            free_road(0, last_road - 1);
        beats.push_back(set_pattern(tracks[0], set_road[set], set));
      end
      beats.push_back(set_pattern(tracks[1], last_road, index_set));
      env.load(beats);
      env.axil_write(REG_MAJORITY, 32'd6);
      env.axil_write(REG_DUP_THRESHOLD, 32'd0);

      first = env.model.serial;
      for (int phase = 0; phase < FIELD_PHASES; phase++) begin
        beats.delete();
        foreach (kinds[set]) kinds[set] = (set % 2 == 0) ^ (phase == 1);
        for (int set = 0; set < FIT_SETS; set++) begin
          longint offset[FIT_ROWS];
          longint param4[FIT_SETS] = '{
              OFFSET_MAX,
              OFFSET_MIN,
              OFFSET_MIN,
              value_offset(-1234),
              OFFSET_MAX,
              value_offset(777),
              OFFSET_MIN
          };
          foreach (offset[row]) offset[row] = 0;
          for (int k = 0; k < FIT_PARAMS; k++) offset[k] = (set + k) % 2 ? OFFSET_MAX : OFFSET_MIN;
          offset[FIT_PARAMS]  = param4[set];
          offset[FIVE_PARAMS] = set % 3 == 0 ? OFFSET_MIN : value_offset(100);
          offset[FIT_ROWS-1]  = value_offset(-3);
          offset_set(beats, set, offset);
        end
        env.set_run(0);
        env.load(beats);
        $display("%0d: kinds by set %s", env.now, kinds_text());
        env.set_run(1);
        open = env.now + LEAD_IN;
        for (int i = 0; i < EVENTS; i++) begin
          int doubled[$] = '{1};
          env.send(stub_event(tracks, doubled), open + i * PERIOD);
        end
        env.drain();
      end

      // Stimulus check: every field at its limits in some kept track
      foreach (env.model.all_events[k]) begin
        ref_event ev = env.model.all_events[k];
        if (ev.serial < first) continue;
        foreach (ev.kept[t]) begin
          stream_item track = ev.kept[t];
          if (track.road == last_road && track.index == ROAD_COMB_CAP - 1) seen_index = 1;
          if (!track.five_param) continue;
          if (track.param4 == FIT_MAX) seen_high = 1;
          if (track.param4 == FIT_MIN) seen_low = 1;
          if (track.road == last_road) seen_last = 1;
          seen_missing[track.set!=0] = 1;
        end
      end
      check_value("kept five-parameter track with parameter 4 at the top", seen_high, 1);
      check_value("kept five-parameter track with parameter 4 at the bottom", seen_low, 1);
      check_value("kept five-parameter track on the last road", seen_last, 1);
      check_value("kept track of index 15 on the last road", seen_index, 1);
      check_value("kept five-parameter track of set 0", seen_missing[0], 1);
      check_value("kept five-parameter track of a set above 0", seen_missing[1], 1);
    endtask

    // ------------------------------------------------------------------------
    // CUT REGISTER
    // ------------------------------------------------------------------------
    // CHI2_CUT_5P written one cycle before, at and one cycle after the opening, between a cut
    // that passes every track and one that passes none. Set 0 is a four-parameter set whose
    // full tracks all fail, so the left-out tracks of five-parameter sets are the records.
    task cut_edge();
      localparam int ROUNDS = 2;
      localparam logic [31:0] CUT_NONE = 32'd0;
      localparam logic [31:0] CUT_ALL = 32'h3FFFF;
      tb_track tracks[$];
      int roads[$];
      int plan[$];
      logic [31:0] value = CUT_ALL;
      longint start_cycle;
      longint effect;
      longint open_lead;
      longint write_lead;
      ref_event ev;
      env.reset();
      repeat (2) @(posedge env.vif.clk);
      env.expect_read(REG_CHI2_CUT_5P, 32'h3FFFF, "reset");
      env.axil_write(REG_CHI2_CUT_5P, 32'hFFFF_FFFF);
      env.expect_read(REG_CHI2_CUT_5P, 32'h3FFFF, "all ones written");
      env.axil_write(REG_CHI2_CUT_5P, 32'h0002_A5A5);
      env.expect_read(REG_CHI2_CUT_5P, 32'h0002_A5A5, "written");
      env.expect_read(REG_CHI2_CUT, 32'h3FFFF, "beside CHI2_CUT_5P");

      start(8, 0, 0);
      foreach (kinds[set]) kinds[set] = set != 0;
      load_kinds();
      apart_tracks(12, tracks);
      env.load_patterns(tracks, roads, 0);
      env.axil_write(REG_CHI2_CUT, 32'd0);
      env.axil_write(REG_CHI2_CUT_5P, value);
      env.set_run(1);

      // Lead of the opening over the send and of the effect over the write
      start_cycle = env.now + LEAD_IN;
      env.send(distinct_event(tracks, 4, 0), start_cycle);
      env.wait_until(start_cycle + MIDWAY);
      ev = env.model.all_events[$];
      open_lead = ev.t_open - start_cycle;
      setting_write(REG_CHI2_CUT_5P, value, effect);
      write_lead = effect - (start_cycle + MIDWAY);
      $display("opening %0d cycles after the send, write effect %0d cycles after its start",
               open_lead, write_lead);
      env.drain();

      for (int round = 0; round < ROUNDS; round++) begin
        for (int offset = -1; offset <= 1; offset++) plan.push_back(offset);
      end
      plan.shuffle();
      foreach (plan[p]) begin
        int offset = plan[p];
        logic [31:0] old_value = value;
        logic [31:0] new_value = value == CUT_ALL ? CUT_NONE : CUT_ALL;
        longint target;
        int fives = 0;
        start_cycle = env.now + LEAD_IN;
        target = start_cycle + open_lead + offset;
        env.send(distinct_event(tracks, 4, 0), start_cycle);
        env.wait_until(target - write_lead);
        setting_write(REG_CHI2_CUT_5P, new_value, effect);
        value = new_value;
        env.drain();

        ev = env.model.all_events[$];
        $display(
            "%s: CHI2_CUT_5P written with effect at %0d (%0d from the opening), 0x%0h to 0x%0h",
            ev.name(), effect, effect - ev.t_open, old_value, new_value);
        if (effect - ev.t_open != longint'(offset)) begin
          env.fail($sformatf(
                   "stimulus: %s: write took effect at %0d, planned %0d",
                   ev.name(),
                   effect,
                   ev.t_open + offset
                   ));
        end
        check_value($sformatf("%s: model snapshot of CHI2_CUT_5P", ev.name()), ev.snap.chi2_cut_5p,
                    offset < 0 ? new_value : old_value);
        foreach (ev.combs[c]) if (ev.combs[c].five_param && ev.combs[c].chi2 > 0) fives++;
        if (fives == 0)
          env.fail({"stimulus: no five-parameter track that the cut decides in ", ev.name()});
        env.expect_read(REG_CHI2_CUT_5P, new_value, "after the edge write");
      end
    endtask

    // ------------------------------------------------------------------------
    // KIND BITS
    // ------------------------------------------------------------------------
    task check_kinds(string what);
      for (int set = 0; set < FIT_SETS; set++) begin
        logic [31:0] data[3];
        logic [31:0] status;
        int polls = 0;
        env.axil_write(REG_READBACK_ADDR, {
                       4'd0, 4'(TARGET_CONST), 24'((set << 6) | (KIND_ROW << 2) | (FIT_GROUPS - 1))
                       });
        do begin
          env.axil_read(REG_READBACK_STATUS, status);
          polls++;
        end while (!status[0] && polls < READBACK_LIMIT);
        for (int i = 0; i < 3; i++) env.axil_read(REG_READBACK_DATA0 + 12'(4 * i), data[i]);
        check_value($sformatf("%s: kind of set %0d", what, set), data[1][KIND_BIT-32], kinds[set]);
        check_value($sformatf("%s: model kind of set %0d", what, set), env.tables.five_param[set],
                    kinds[set]);
      end
    endtask

    // Random kinds with bit 36 set in the offset beats of every other row, read back, then
    // every kind inverted, read back before and after reset
    task kind_readback();
      logic [127:0] beats[$];
      env.reset();
      repeat (4) @(posedge env.vif.clk);
      random_kinds();
      env.constant_beats(beats, 0);
      foreach (beats[i]) begin
        logic [23:0] address = beats[i][119:96];
        if (address[1:0] != FIT_GROUPS - 1) continue;
        if (address[5:2] == KIND_ROW) beats[i][KIND_BIT] = kinds[address[8:6]];
        else beats[i][KIND_BIT] = 1'($urandom);
      end
      beats.shuffle();
      env.load(beats);
      for (int set = 0; set < FIT_SETS; set++) begin
        for (int row = 0; row < FIT_ROWS; row++) begin
          readback_check(TARGET_CONST, (set << 6) | (row << 2) | (FIT_GROUPS - 1));
        end
      end
      check_kinds("loaded");

      foreach (kinds[set]) kinds[set] = !kinds[set];
      load_kinds();
      check_kinds("inverted");
      for (int set = 0; set < FIT_SETS; set++) readback_check(TARGET_CONST, (set << 6) | 3);
      env.reset();
      repeat (4) @(posedge env.vif.clk);
      check_kinds("after reset");
      env.expect_read(REG_LOADER_STATUS, 32'd0, "after reset");
    endtask

    // Kind beats of every set, inverted, sent while run is set: taken, discarded and counted,
    // and the events before, among and after them fit with the loaded kinds
    task kind_while_running();
      localparam int EVENTS = 6;
      tb_track tracks[$];
      int roads[$];
      logic [127:0] beats[$];
      longint open;
      int first;
      int fives = 0;
      int discards;
      start(8, 0, 0);
      random_kinds();
      kinds[0] = 1;
      load_kinds();
      random_tracks(30, tracks);
      env.load_patterns(tracks, roads, 10);
      env.expect_read(REG_LOADER_STATUS, {16'(env.tables.beats_written), 16'd0}, "before the run");
      env.set_run(1);
      first = env.model.serial;
      discards = env.model.event_counter[EC_LOADER_DISCARD];

      foreach (kinds[set]) kinds[set] = !kinds[set];
      kind_beats(beats);
      foreach (kinds[set]) kinds[set] = !kinds[set];
      open = env.now + LEAD_IN;
      for (int i = 0; i < EVENTS; i++) begin
        env.send(tracks_event(tracks, 5, 6, 4), open + i * PERIOD);
        if (i == EVENTS / 2) begin
          env.wait_until(open + i * PERIOD + 20);
          env.load(beats);
        end
        env.wait_until(open + i * PERIOD + MIDWAY);
      end
      env.drain();
      check_value("loader beats discarded while running",
                  env.model.event_counter[EC_LOADER_DISCARD] - discards, FIT_SETS);
      env.expect_read(REG_LOADER_STATUS, {16'(env.tables.beats_written), 16'd1},
                      "after kind beats while running");
      env.check_counters();

      // Kinds unchanged, flag cleared, and a second run with the loaded kinds
      env.set_run(0);
      check_kinds("after kind beats while running");
      env.axil_write(REG_LOADER_STATUS, 32'd1);
      env.expect_read(REG_LOADER_STATUS, {16'(env.tables.beats_written), 16'd0}, "flag cleared");
      env.set_run(1);
      open = env.now + LEAD_IN;
      for (int i = 0; i < 3; i++) env.send(tracks_event(tracks, 5, 6, 4), open + i * PERIOD);
      env.drain();
      foreach (env.model.all_events[k])
        if (env.model.all_events[k].serial >= first) fives += count_five(env.model.all_events[k]);
      if (fives == 0) env.fail("stimulus: no five-parameter track kept");
    endtask

    // ------------------------------------------------------------------------
    // RESET
    // ------------------------------------------------------------------------
    // Reset with five-parameter sets loaded and events in flight. The kinds stay, the cut
    // register returns to its reset value, and after the patterns are loaded again the
    // records are five-parameter records.
    task reset_with_five();
      tb_track tracks[$];
      int roads[$];
      logic [127:0] beats[$];
      longint open;
      int first;
      int fives = 0;
      int kept = 0;
      start(8, 0, 0);
      foreach (kinds[set]) kinds[set] = 1;
      kinds[1+$urandom%(FIT_SETS-1)] = 0;
      load_kinds();
      random_tracks(30, tracks);
      env.load_patterns(tracks, roads, 10);
      env.axil_write(REG_CHI2_CUT_5P, 32'd250000);
      env.set_run(1);

      open = env.now + LEAD_IN;
      for (int i = 0; i < 4; i++) env.send(tracks_event(tracks, 5, 10, 4), open + i * PERIOD);
      env.wait_until(open + 2 * PERIOD + MIDWAY);
      if (env.model.busy.size() < 2) begin
        env.fail($sformatf("stimulus: %0d events busy as reset starts", env.model.busy.size()));
      end
      env.reset_in_traffic(RESET_LENGTH);
      env.wait_inputs();
      repeat (4) @(posedge env.vif.clk);
      env.expect_read(REG_CHI2_CUT_5P, 32'h3FFFF, "after reset");
      check_kinds("after reset");

      foreach (roads[i])
        beats.push_back(pattern_beat(roads[i], env.tables.pattern[roads[i]][71:0], 1'b1));
      env.load(beats);
      env.set_run(1);
      first = env.model.serial;
      open  = env.now + LEAD_IN;
      for (int i = 0; i < 5; i++) env.send(tracks_event(tracks, 5, 10, 4), open + i * PERIOD);
      env.drain();
      foreach (env.model.all_events[k]) begin
        ref_event ev = env.model.all_events[k];
        if (ev.serial < first) continue;
        fives += count_five(ev);
        kept += ev.kept.size();
      end
      $display("%0d of %0d tracks kept after reset are five-parameter tracks", fives, kept);
      if (fives == 0) env.fail("stimulus: no five-parameter track kept after reset");
    endtask

    // ------------------------------------------------------------------------
    // DUPLICATES ACROSS KINDS
    // ------------------------------------------------------------------------
    // Each track has two roads with wildcards on different layers, so its two fits share four
    // stubs, one of a four-parameter set and one of a five-parameter set. Sets 1 and 2 give the
    // four-parameter track the lower chi-square, sets 3 and 4 the five-parameter track, and sets
    // 5 and 6 the same value. Each pair meets in both road orders.
    task dup_across_kinds();
      localparam int PAIRS = 3;
      localparam int EVENTS = 3;
      longint chi_value[FIT_SETS] = '{0, 10, 20, 30, 5, 12, 12};
      tb_track tracks[$];
      logic [127:0] beats[$];
      int four_road[$];
      int five_road[$];
      bit four_wins[$];
      longint open;
      int first;
      start(8, 0, 0);
      foreach (kinds[set]) kinds[set] = set % 2 == 0;
      for (int set = 0; set < FIT_SETS; set++) begin
        longint offset[FIT_ROWS];
        foreach (offset[row]) offset[row] = 0;
        for (int k = 0; k < FIT_PARAMS; k++)
        offset[k] = value_offset($signed($urandom % 2001) - 1000);
        if (kinds[set]) offset[FIT_PARAMS] = value_offset($signed($urandom % 2001) - 1000);
        offset[FIVE_PARAMS] = value_offset(chi_value[set]);
        offset_set(beats, set, offset);
      end
      env.load(beats);
      beats.delete();

      apart_tracks(2 * PAIRS, tracks);
      for (int t = 0; t < 2 * PAIRS; t++) begin
        int pair = t / 2;
        int four_set = 1 + 2 * pair;
        int five_set = four_set + 1;
        int low = free_road();
        int high = free_road();
        bit four_first = t % 2 == 0;
        if (low > high) begin
          int swap = low;
          low  = high;
          high = swap;
        end
        four_road.push_back(four_first ? low : high);
        five_road.push_back(four_first ? high : low);
        four_wins.push_back(
            chi_value[four_set] < chi_value[five_set]
                            || (chi_value[four_set] == chi_value[five_set] && four_first));
        beats.push_back(set_pattern(tracks[t], four_road[t], four_set));
        beats.push_back(set_pattern(tracks[t], five_road[t], five_set));
      end
      env.load(beats);
      env.axil_write(REG_MAJORITY, 32'd6);
      env.axil_write(REG_CHI2_CUT, 32'd1000);
      env.axil_write(REG_CHI2_CUT_5P, 32'd1000);
      env.set_run(1);

      first = env.model.serial;
      open  = env.now + LEAD_IN;
      for (int i = 0; i < EVENTS; i++) begin
        int none[$];
        env.send(stub_event(tracks, none), open + i * PERIOD);
      end
      env.drain();

      // Stimulus check: the planned track of each pair is the one kept
      foreach (env.model.all_events[k]) begin
        ref_event ev = env.model.all_events[k];
        if (ev.serial < first) continue;
        foreach (four_road[t]) begin
          int kept_road = -1;
          foreach (ev.kept[i]) begin
            if (ev.kept[i].road == four_road[t] || ev.kept[i].road == five_road[t]) begin
              if (kept_road >= 0)
                env.fail($sformatf("stimulus: %s kept both fits of track %0d", ev.name(), t));
              kept_road = ev.kept[i].road;
            end
          end
          check_value($sformatf(
                      "%s: road kept of pair %0d, %s first",
                      ev.name(),
                      t / 2,
                      t % 2 == 0 ? "four-parameter" : "five-parameter"
                      ), kept_road, four_wins[t] ? four_road[t] : five_road[t]);
        end
      end
    endtask

    // ------------------------------------------------------------------------
    // FLUSH AND STAGE DEADLINES
    // ------------------------------------------------------------------------
    // Busy events of both kinds, set 0 a five-parameter set. The comb deadline and then the dup
    // deadline are lowered for two events each, then a soft flush falls on a full event.
    task flush_and_cuts();
      tb_track tracks[$];
      int roads[$];
      start(16, 0, 0);
      random_tracks(60, tracks);
      env.load_patterns(tracks, roads, 10);
      load_flood_sets(300);

      // A dup deadline can leave the tracks of the first road alone, so its set is five-parameter
      random_kinds();
      kinds[0] = 1;
      kinds[flood_shift] = 1;
      if (kinds.sum() with (int'(item)) == FIT_SETS) kinds[flood_shift==1?2 : 1] = 0;
      load_kinds();
      env.axil_write(REG_DUP_THRESHOLD, 32'd6);
      env.set_run(1);
      cuts_and_flush(tracks, 0);
    endtask

    virtual function void check_cut_stream(int first, int lowered_stage[]);
      foreach (env.model.all_events[k]) begin
        ref_event ev = env.model.all_events[k];
        int index = ev.serial - first;
        if (index < 0) continue;
        $display("%s: %0d five-parameter tracks of %0d kept, %0d of %0d fitted", ev.name(),
                 count_five(ev), ev.kept.size(), count_five(ev, 0), ev.combs.size());
        if (lowered_stage[index] >= 0 && count_five(ev) == 0) begin
          env.fail({"stimulus: no five-parameter track kept in the cut ", ev.name()});
        end
      end
    endfunction

    virtual function void check_flush_stream(int first, int flush_event);
      foreach (env.model.all_events[k]) begin
        ref_event ev = env.model.all_events[k];
        if (ev.serial < first || ev.flushed) continue;
        if (ev.serial - first > flush_event && count_five(ev) == 0) begin
          env.fail({"stimulus: no five-parameter track kept in ", ev.name()});
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // ROAD IDS OF OTHER BANKS
    // ------------------------------------------------------------------------
    // Five-parameter tracks on roads of every bank above the first, and on road 300 when that
    // is above one bank, so that a record holding the bank and the pattern within it differs
    // from one holding the road ID whenever a bank has fewer than 1,024 patterns
    task bank_roads();
      localparam int EVENTS = 6;
      tb_track tracks[$];
      int roads[$];
      logic [127:0] beats[$];
      longint open;
      int first;
      int high = 0;
      int total = env.banks * env.patterns_per_bank;
      start(8, 0, 0);
      foreach (kinds[set]) kinds[set] = 1;
      kinds[$urandom%FIT_SETS] = 0;
      kinds[0] = 1;
      load_kinds();
      apart_tracks(12, tracks);
      foreach (tracks[i]) begin
        int road;
        if (i == 0 && HIGH_ROAD >= env.patterns_per_bank && HIGH_ROAD < total
            && !env.road_taken.exists(
                HIGH_ROAD
            )) begin
          road = HIGH_ROAD;
          env.road_taken[road] = 1;
        end else if (i < env.banks) begin
          road = free_road(i * env.patterns_per_bank, (i + 1) * env.patterns_per_bank - 1);
        end else begin
          road = free_road(env.patterns_per_bank, total - 1);
        end
        roads.push_back(road);
        beats.push_back(set_pattern(tracks[i], road, 0));
      end
      env.load(beats);
      env.set_run(1);
      first = env.model.serial;
      open  = env.now + LEAD_IN;
      for (int i = 0; i < EVENTS; i++) env.send(distinct_event(tracks, 6, 4), open + i * PERIOD);
      env.drain();
      foreach (env.model.all_events[k]) begin
        ref_event ev = env.model.all_events[k];
        if (ev.serial < first) continue;
        foreach (ev.kept[t]) begin
          if (ev.kept[t].five_param && ev.kept[t].road >= env.patterns_per_bank) high++;
        end
      end
      $display("%0d five-parameter tracks kept on roads above the first bank", high);
      if (high == 0) env.fail("stimulus: no five-parameter track kept above the first bank");
    endtask
  endclass

endpackage
