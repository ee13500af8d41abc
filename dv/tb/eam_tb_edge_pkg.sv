// Top-level tests of edge cases at the ports and in the register file.
package eam_tb_edge_pkg;
  import eam_tb_pkg::*;
  import eam_tb_model_pkg::*;
  import eam_tb_env_pkg::*;
  import eam_tb_probe_pkg::*;
  import eam_tb_tests_pkg::*;
  import eam_tb_gate_pkg::*;

  class tb_edge_tests extends tb_gate_tests;
    localparam int LATE_JOIN = 80;  // header of a late layer after the opening
    localparam int ENC_CUT = 40;
    localparam int RESTORE_AT = 20;
    localparam int CUT_PATTERNS = 20;
    localparam int CUT_BASE_SS = 40;
    localparam int READBACK_BOUND = 64;  // cycles from the READBACK_ADDR write to bit 0
    localparam int POLL_MAX = 20_000;
    localparam int HEAVY_PATTERNS = 256;
    localparam int HEAVY_BASE_SS = 50;
    localparam int MARK_WAIT = 100;
    localparam int HWM_BUSY = 16;
    localparam int HWM_FIFO = 17;
    localparam int HWM_ROADS = 18;
    localparam int HWM_COMBS = 19;
    localparam int HWM_AGE = 20;
    localparam int MAP_READBACK_BOUND = 160;  // module-map readbacks under back-to-back stubs
    localparam int FULL_FRAME_STUBS = 128;
    localparam int OPEN_FRAME_STUBS = 127;
    localparam int OVERLONG_STUBS = 300;
    localparam int OVERLONG_DEADLINE = 320;
    localparam int OVERLONG_CASES[2] = '{256, OVERLONG_DEADLINE};
    localparam int TARGETS = 5;
    localparam int POOL_PER_TARGET = 4;
    localparam int HOLD_BEATS = 600;
    localparam int HOLD_TAIL = 40;  // beats left in the queue when the readbacks stop
    localparam int HOLD_PRINT_LIMIT = 10;
    localparam int WRITE_RUN_SET = 0;
    localparam int WRITE_RUN_CLEAR = 1;
    localparam int WRITE_DEAD = 2;
    localparam int WRITE_SETTINGS = 3;
    localparam int SWEEP_REACH = 3;  // header offsets from the write's effect, both ways
    localparam int JOIN_LAG = 6;  // headers of the other layers after the swept one
    localparam int SHORT_INPUT_DEADLINE = 4;
    localparam int REOPEN_LATENCY = 120;  // output latency of the event whose slot reopens
    localparam int REOPEN_ENC = 40;
    localparam int REOPEN_BASE_SS = 100;
    localparam int IDLE_BASE_SS = 900;  // superstrips of no pattern
    localparam int JOIN_FIRST = -14;  // late header's cycle from the due cycle
    localparam int JOIN_LAST = 2;
    localparam int STALE_FIRST = -5;  // first late header whose frame ends after the due cycle
    localparam int STALE_LAST = 0;  // last late header that joins the event
    localparam int REOPEN_LAST = 20;  // opening in the slot, cycles after it is free
    localparam int LATE_STUBS = 4;
    localparam int FILLER_STUBS = 2;
    localparam int HEAVY_LATENCY = 110;
    localparam int HEAVY_ENC = 40;
    localparam int HEAVY_SKEW_MAX = 6;  // per layer, cycles after the layer below
    localparam int QUEUE_LEAD = 1;  // a link beat queued for a cycle moves in the next

    int readbacks;
    int readback_worst;
    int write_lead;  // write effect after the start of the write
    int header_lead;  // header moved after its queued cycle
    int loader_lead;  // loader beat moved after its push
    int loader_road;  // unused road written by the sweep's loader beats
    int target_readbacks[TARGETS];
    longint target_low[TARGETS];  // longest readback per target, lower and upper bound
    longint target_high[TARGETS];

    function new(tb_env env);
      super.new(env);
      readbacks = 0;
      readback_worst = 0;
    endfunction

    task run(string name);
      case (name)
        "top_edge_enc_late_layer": enc_late_layer();
        "top_edge_refused_count": refused_count();
        "top_edge_readback_after_write": readback_after_write();
        "top_edge_pattern_high_address": pattern_high_address();
        "top_edge_marks_after_clear": marks_after_clear();
        "top_edge_reset_outputs": reset_outputs();
        "top_edge_readback_bound": readback_bound();
        "top_edge_map_readback_bound": map_readback_bound();
        "top_edge_readback_hold": readback_hold();
        "top_edge_overlong_deadline": overlong_deadline();
        "top_edge_write_run_set": write_sweep(WRITE_RUN_SET);
        "top_edge_write_run_clear": write_sweep(WRITE_RUN_CLEAR);
        "top_edge_write_dead": write_sweep(WRITE_DEAD);
        "top_edge_write_settings": write_sweep(WRITE_SETTINGS);
        "top_edge_reopen_late_join": reopen_sweep(JOIN_FIRST, JOIN_LAST, REOPEN_BASE_SS + 5);
        "top_edge_reopen_stale_start": reopen_sweep(STALE_FIRST, STALE_LAST, IDLE_BASE_SS + 5);
        "top_edge_reopen_heavy": reopen_heavy();
        default: begin
          env.fail({"unknown test ", name});
          env.finish();
          return;
        end
      endcase
      if (readbacks > 0) begin
        $display("%0d readbacks, the longest set %0d cycles after its address write", readbacks,
                 readback_worst);
      end
      foreach (target_readbacks[target]) begin
        if (target_readbacks[target] == 0) continue;
        $display("target %0d: %0d readbacks, the longest set %0d to %0d cycles after its write",
                 target, target_readbacks[target], target_low[target], target_high[target]);
      end
      env.finish();
    endtask

    // ------------------------------------------------------------------------
    // HELPERS
    // ------------------------------------------------------------------------
    function tb_event strip_event(int base, int late[$], int late_at);
      tb_event ev = new(next_id++);
      for (int layer = 0; layer < LAYERS; layer++) begin
        ev.layer[layer].stubs.push_back(
            stub_word(plan_module[layer], base + layer, $urandom % 32, $urandom % 32));
        ev.skew[layer] = 0;
      end
      foreach (late[i]) ev.skew[late[i]] = late_at;
      return ev;
    endfunction

    function logic [71:0] strip_words(int base);
      logic [71:0] words;
      for (int layer = 0; layer < LAYERS; layer++)
      words[12*layer+:12] = layer_word(0, base + layer);
      return words;
    endfunction

    function void header_at(int layer, logic [15:0] id, longint cycle);
      link_beat_t beat;
      beat.kind  = BEAT_HEADER;
      beat.data  = {16'($urandom), id};
      beat.last  = 1'b0;
      beat.cycle = cycle;
      env.stub_queue[layer].push_back(beat);
    endfunction

    task read_counter(logic [11:0] address, output logic [31:0] value);
      env.axil_read(address, value);
      env.compared++;
    endtask

    // Every layer and event counter reads zero
    task expect_counters_zero(string what);
      logic [31:0] value;
      for (int layer = 0; layer < LAYERS; layer++) begin
        for (int c = 0; c < LAYER_CLASSES; c++) begin
          read_counter(REG_LAYER_COUNTERS + 12'(layer) * REG_LAYER_STRIDE + 12'(4 * c), value);
          if (value != 0)
            env.fail($sformatf("%s: layer %0d counter %0d is %0d, expected 0", what, layer, c, value
                     ));
        end
      end
      for (int c = 0; c < EVENT_CLASSES; c++) begin
        read_counter(REG_EVENT_COUNTERS + 12'(4 * c), value);
        if (value != 0)
          env.fail($sformatf("%s: event counter %0d is %0d, expected 0", what, c, value));
      end
    endtask

    // A READBACK_ADDR write, then READBACK_STATUS polled back to back. A poll whose address
    // moved more than the bound after the write and still reads clear proves the readback
    // late, whatever the read latency. The data is compared with expected.
    task bounded_readback(int target, int address, logic [95:0] expected, string what);
      longint effect;
      longint taken;
      logic [31:0] status;
      logic [31:0] data[3];
      int polls = 0;
      bit late = 0;
      longint last_clear = -1;
      setting_write(REG_READBACK_ADDR, {4'd0, 4'(target), 24'(address)}, effect);
      do begin
        poll_read(REG_READBACK_STATUS, status, taken);
        if (!status[0]) last_clear = taken;
        if (!status[0] && taken > effect + READBACK_BOUND) late = 1;
        polls++;
      end while (!status[0] && polls < POLL_MAX);
      readbacks++;
      if (last_clear - effect > readback_worst) readback_worst = int'(last_clear - effect);
      env.compared++;
      if (!status[0]) begin
        env.fail($sformatf(
                 "%s: readback of target %0d address 0x%06h never valid", what, target, address));
        return;
      end
      if (late) begin
        env.fail($sformatf(
                 "%s: readback of target %0d address 0x%06h still clear %0d cycles after its write, bound %0d",
                 what,
                 target,
                 address,
                 last_clear - effect,
                 READBACK_BOUND
                 ));
      end
      for (int i = 0; i < 3; i++) begin
        longint unused;
        poll_read(REG_READBACK_DATA0 + 12'(4 * i), data[i], unused);
      end
      if ({data[2], data[1], data[0]} !== expected) begin
        env.fail($sformatf(
                 "%s: readback of target %0d address 0x%06h is 0x%024h, expected 0x%024h",
                 what,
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
    // LATE LAYER AFTER AN ENCODER-DEADLINE CUT
    // ------------------------------------------------------------------------
    // Event E opens with its late layers still to come and is cut at ENC_DEADLINE 40, which is
    // written back to its default right after the opening. The events after E must be whole.
    task cut_round(int late[$], int events);
      longint open;
      longint effect;
      int cut_serial;
      int whole = 0;
      env.axil_write(REG_MAJORITY, 32'd5);
      env.axil_write(REG_DUP_THRESHOLD, 32'd0);
      env.axil_write(REG_ENC_DEADLINE, 32'(ENC_CUT));
      open = env.now + LEAD_IN;
      cut_serial = env.model.serial;
      env.send(strip_event(CUT_BASE_SS, late, LATE_JOIN), open);
      for (int i = 1; i <= events; i++) begin
        int none[$];
        env.send(strip_event(CUT_BASE_SS, none, 0), open + i * PERIOD);
      end
      env.wait_until(open + RESTORE_AT - 2);
      setting_write(REG_ENC_DEADLINE, 32'd384, effect);
      setting_write(REG_DUP_THRESHOLD, 32'd3, effect);
      env.drain();
      foreach (env.model.all_events[k]) begin
        ref_event ev = env.model.all_events[k];
        logic [63:0] trailer = ev.seen_trailer;
        if (ev.serial < cut_serial) continue;
        if (ev.serial == cut_serial) begin
          check_value($sformatf("late layers %p: cut event's encoder deadline bit", late),
                      trailer[48+ST_ENC_DEADLINE], 1);
          continue;
        end
        whole++;
        check_value($sformatf("late layers %p: %s roads", late, ev.name()), trailer[31:23], 1);
        check_value($sformatf("late layers %p: %s tracks", late, ev.name()), trailer[22:16], 1);
        check_value($sformatf("late layers %p: %s status", late, ev.name()), trailer[63:48], 0);
      end
      check_value($sformatf("late layers %p: events after the cut one", late), whole, events);
    endtask

    task enc_late_layer();
      logic [127:0] beats[$];
      int late[$];
      start(4, 0, 0);
      load_plan_modules();
      for (int p = 0; p < CUT_PATTERNS; p++) begin
        int road;
        do road = env.random_road(); while (env.road_taken.exists(road));
        env.road_taken[road] = 1;
        beats.push_back(pattern_beat(road, strip_words(CUT_BASE_SS + 6 * p), 1'b1));
      end
      env.load(beats);
      env.set_run(1);
      env.loose_stages = 1;
      late = '{5};
      cut_round(late, 13);
      for (int layer = 0; layer < LAYERS - 1; layer++) begin
        late = '{layer};
        cut_round(late, 3);
      end
      late = '{1, 4};
      cut_round(late, 3);
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // REFUSED IDS
    // ------------------------------------------------------------------------
    // Event X waits for layers 4 and 5 while the run bit is cleared. Layer 5 is refused X + 1
    // by rule 5 and then X three times by rule 7, so two IDs and four headers are refused.
    task refused_count();
      tb_track tracks[$];
      int roads[$];
      tb_event ev;
      longint open;
      longint effect;
      logic [15:0] id;
      start(4, 0, 0);
      random_tracks(2, tracks);
      env.load_patterns(tracks, roads, 0);
      env.set_run(1);
      env.send(tracks_event(tracks, 1, 2, 0), env.now + LEAD_IN);
      env.drain();

      ev = tracks_event(tracks, 1, 2, 0);
      id = ev.id;
      ev.layer[5] = null;
      ev.skew[4] = 200;
      open = env.now + LEAD_IN;
      env.send(ev, open);
      header_at(5, id + 16'd1, open + 110);
      header_at(5, id, open + 150);
      header_at(5, id, open + 160);
      header_at(5, id, open + 170);
      env.wait_until(open + 48);
      setting_write(REG_CTRL, 32'd0, effect);
      env.drain();
      check_value("refused events in the model", env.model.event_counter[EC_REFUSED], 2);
      check_value("refused headers of layer 5 in the model", env.model.layer_counter[5][LC_REFUSED],
                  4);
      env.expect_read(REG_EVENT_COUNTERS + 12'(4 * EC_REFUSED), 32'd2, "refused events");
      env.expect_read(REG_LAYER_COUNTERS + 12'(5) * REG_LAYER_STRIDE + 12'(4 * LC_REFUSED), 32'd4,
                      "refused headers of layer 5");
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // READBACK RIGHT AFTER A LOADER WRITE
    // ------------------------------------------------------------------------
    function logic [127:0] entry_beat(int target, int address);
      logic [95:0] data = {$urandom, $urandom, $urandom};
      return loader_beat(target, address, data);
    endfunction

    // One loader beat and one READBACK_ADDR write of the same entry, the write started lead
    // cycles after the beat is queued. Returns the cycle of the write's effect less the cycle in
    // which the beat was taken. At 0 the readback must return the old value, later the new.
    task meet_trial(int target, int address, int lead, output int offset);
      int loader_delay = lead < 0 ? -lead : 0;
      int write_delay = lead > 0 ? lead : 0;
      logic [95:0] old_value = env.tables.image(target, address);
      logic [95:0] new_value;
      logic [95:0] expected;
      logic [127:0] beat = entry_beat(target, address);
      longint taken = -1;
      longint effect;
      logic [31:0] status;
      logic [31:0] data[3];
      longint unused;
      int polls = 0;
      fork
        begin
          int waited = 0;
          repeat (loader_delay + 1) @(negedge env.vif.clk);
          env.loader_queue.push_back(beat);
          while (taken < 0 && waited < HANDSHAKE_LIMIT) begin
            @(negedge env.vif.clk);
            if (env.loader_moved) taken = env.now;
            waited++;
          end
        end
        begin
          repeat (write_delay + 1) @(negedge env.vif.clk);
          setting_write(REG_READBACK_ADDR, {4'd0, 4'(target), 24'(address)}, effect);
        end
      join
      new_value = env.tables.image(target, address);
      offset = int'(effect - taken);
      if (taken < 0) begin
        env.fail($sformatf("loader beat to target %0d not taken", target));
        return;
      end
      do begin
        poll_read(REG_READBACK_STATUS, status, unused);
        polls++;
      end while (!status[0] && polls < POLL_MAX);
      if (!status[0]) begin
        env.fail($sformatf("readback of target %0d address 0x%06h never valid", target, address));
        return;
      end
      for (int i = 0; i < 3; i++) poll_read(REG_READBACK_DATA0 + 12'(4 * i), data[i], unused);
      if (offset < 0) return;
      expected = offset == 0 ? old_value : new_value;
      env.compared++;
      if (old_value === new_value) env.fail("stimulus: the loader beat left the entry unchanged");
      if ({data[2], data[1], data[0]} !== expected) begin
        env.fail($sformatf(
                 "target %0d address 0x%06h, readback %0d cycles after the loader write: 0x%024h, expected the %s value 0x%024h",
                 target,
                 address,
                 offset,
                 {
                   data[2], data[1], data[0]
                 },
                 offset == 0 ? "old" : "new",
                 expected
                 ));
      end
    endtask

    task readback_after_write();
      int address[5];
      logic [127:0] beats[$];
      start(4, 0, 0);
      address[TARGET_PATTERN] = env.random_road();
      address[TARGET_MAP] = (2 << 12) | ($urandom % MODULES);
      address[TARGET_HOT] = (1 << 12) | ($urandom % HOT_WORDS);
      address[TARGET_CONST] = (2 << 6) | (5 << 2) | ($urandom % FIT_GROUPS);
      address[TARGET_FILTER] = (1 << 4) | ($urandom % FILTER_ENTRIES);
      foreach (address[target]) beats.push_back(entry_beat(target, address[target]));
      env.load(beats);
      foreach (address[target]) begin
        bit seen[int];
        for (int lead = -4; lead <= 6; lead++) begin
          int offset;
          meet_trial(target, address[target], lead, offset);
          seen[offset] = 1;
        end
        for (int offset = 0; offset <= 2; offset++) begin
          env.compared++;
          if (!seen.exists(offset)) begin
            env.fail($sformatf(
                     "stimulus: target %0d never had its readback %0d cycles after the write",
                     target,
                     offset
                     ));
          end
        end
      end
    endtask

    // ------------------------------------------------------------------------
    // PATTERN BEAT WITH HIGH ADDRESS BITS
    // ------------------------------------------------------------------------
    task pattern_high_address();
      tb_track tracks[$];
      int road;
      int written;
      logic [95:0] zero = '0;
      start(4, 0, 0);
      random_tracks(2, tracks);
      road = env.random_road();
      env.road_taken[road] = 1;
      env.load('{pattern_beat(road, tracks[0].exact_words(), 1'b1)});
      written = env.tables.beats_written;
      for (int k = 14; k < 24; k++) begin
        int high = road | (1 << k);
        env.axil_write(REG_LOADER_STATUS, 32'd1);
        env.load('{pattern_beat(high, tracks[1].exact_words(), 1'b1)});
        check_value($sformatf("beats written after a beat to 0x%06h", high),
                    env.tables.beats_written, written);
        env.expect_read(REG_LOADER_STATUS, {16'(written), 15'd0, 1'b1}, $sformatf(
                        "LOADER_STATUS after a beat to 0x%06h", high));
        env.expect_read(REG_EVENT_COUNTERS + 12'(4 * EC_LOADER_DISCARD),
                        32'(env.model.event_counter[EC_LOADER_DISCARD]), $sformatf(
                        "discards after a beat to 0x%06h", high));
        bounded_readback(TARGET_PATTERN, road, env.tables.image(TARGET_PATTERN, road), $sformatf(
                         "pattern after a beat to 0x%06h", high));
        bounded_readback(TARGET_PATTERN, high, zero, "address outside the build");
      end
      check_value("discards in the model", env.model.event_counter[EC_LOADER_DISCARD], 10);

      // Pattern r still matches its own track, and nothing matches the other
      env.set_run(1);
      env.send(tracks_event('{tracks[0]}, 1, 0, 0), env.now + LEAD_IN);
      env.send(tracks_event('{tracks[1]}, 1, 0, 0), env.now + LEAD_IN + PERIOD);
      env.drain();
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // MARKS AFTER A COUNTER CLEAR
    // ------------------------------------------------------------------------
    task check_marks(string what, ref_event ev);
      logic [31:0] value;
      env.expect_read(REG_EVENT_COUNTERS + 12'(4 * HWM_BUSY), 32'd1, {what, ": busy slots"});
      env.expect_read(REG_EVENT_COUNTERS + 12'(4 * HWM_ROADS), 32'(ev.roads.size()), {
                      what, ": roads"});
      env.expect_read(REG_EVENT_COUNTERS + 12'(4 * HWM_COMBS), 32'(ev.granted), {
                      what, ": combinations"});
      env.expect_read(REG_EVENT_COUNTERS + 12'(4 * HWM_AGE), 32'(ev.taken - ev.t_open), {
                      what, ": trailer age"});
      // One stub and one end marker per layer at most
      read_counter(REG_EVENT_COUNTERS + 12'(4 * HWM_FIFO), value);
      if (value < 1 || value > 2) begin
        env.fail($sformatf("%s: broadcast high-water mark %0d, expected 1 or 2", what, value));
      end
    endtask

    task marks_after_clear();
      logic [127:0] beats[$];
      longint effect;
      tb_event ev;
      ref_event seen;
      int none[$];
      start(4, 0, 0);
      load_plan_modules();
      beats.push_back(pattern_beat(10, strip_words(60), 1'b1));
      beats.push_back(pattern_beat(20, strip_words(70), 1'b1));
      beats.push_back(pattern_beat(30, strip_words(80), 1'b1));
      env.load(beats);
      env.set_run(1);

      // Two roads of one combination each, with no stub on layer 5, so no layer is left out
      ev = strip_event(60, none, 0);
      for (int layer = 0; layer < LAYERS; layer++)
        ev.layer[layer].stubs.push_back(stub_word(plan_module[layer], 70 + layer, 3, 0));
      ev.layer[LAYERS-1].stubs.delete();
      env.send(ev, env.now + LEAD_IN);
      env.drain();
      seen = env.model.all_events[$];
      check_value("roads of the first event", seen.roads.size(), 2);
      check_value("combinations of the first event", seen.granted, 2);

      setting_write(REG_CTRL, 32'h5, effect);
      env.wait_until(effect + MARK_WAIT);
      expect_counters_zero("after the counter clear");

      ev = strip_event(80, none, 0);
      ev.layer[LAYERS-1].stubs.delete();
      env.send(ev, env.now + LEAD_IN);
      env.drain();
      seen = env.model.all_events[$];
      check_value("roads of the second event", seen.roads.size(), 1);
      check_value("combinations of the second event", seen.granted, 1);
      check_marks("after the next event", seen);
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // OUTPUTS IN THE FIRST CYCLE OF RESET
    // ------------------------------------------------------------------------
    // Sampled at each edge, as a sink would: every valid and ready output low while reset is
    // low, from its first cycle on
    bit reset_watch;
    int reset_cycles_seen;

    task watch_reset();
      forever begin
        @(posedge env.vif.clk);
        if (!reset_watch || env.vif.rst_n !== 1'b0) continue;
        reset_cycles_seen++;
        env.compared++;
        if (env.vif.trk_tvalid !== 1'b0 || env.vif.axil_bvalid !== 1'b0
            || env.vif.axil_rvalid !== 1'b0 || env.vif.stub_tready !== '0
            || env.vif.ld_tready !== 1'b0 || env.vif.axil_awready !== 1'b0
            || env.vif.axil_wready !== 1'b0 || env.vif.axil_arready !== 1'b0) begin
          env.fail($sformatf(
                   "in reset: track TVALID %b, BVALID %b, RVALID %b, stub TREADY %b, loader TREADY %b, AWREADY %b, WREADY %b, ARREADY %b",
                   env.vif.trk_tvalid,
                   env.vif.axil_bvalid,
                   env.vif.axil_rvalid,
                   env.vif.stub_tready,
                   env.vif.ld_tready,
                   env.vif.axil_awready,
                   env.vif.axil_wready,
                   env.vif.axil_arready
                   ));
        end
      end
    endtask

    // A write and a read with their responses held by low BREADY and RREADY
    task pending_responses();
      int cycles = 0;
      while (env.axil_busy) @(posedge env.vif.clk);
      env.axil_busy = 1;
      @(negedge env.vif.clk);
      env.open_write(REG_MAJORITY, 32'd3);
      env.vif.axil_awaddr  = REG_MAJORITY;
      env.vif.axil_wdata   = 32'd3;
      env.vif.axil_wstrb   = 4'hF;
      env.vif.axil_awvalid = 1'b1;
      env.vif.axil_wvalid  = 1'b1;
      env.vif.axil_bready  = 1'b0;
      env.vif.axil_araddr  = REG_DUP_THRESHOLD;
      env.vif.axil_arvalid = 1'b1;
      env.vif.axil_rready  = 1'b0;
      forever begin
        bit aw = env.vif.axil_awvalid && env.vif.axil_awready;
        bit w = env.vif.axil_wvalid && env.vif.axil_wready;
        bit ar = env.vif.axil_arvalid && env.vif.axil_arready;
        @(posedge env.vif.clk);
        aw = env.vif.axil_awvalid && env.vif.axil_awready;
        w  = env.vif.axil_wvalid && env.vif.axil_wready;
        ar = env.vif.axil_arvalid && env.vif.axil_arready;
        @(negedge env.vif.clk);
        if (aw) env.vif.axil_awvalid = 1'b0;
        if (w) env.vif.axil_wvalid = 1'b0;
        if (ar) env.vif.axil_arvalid = 1'b0;
        if (!env.vif.axil_awvalid && !env.vif.axil_wvalid && !env.vif.axil_arvalid
            && env.vif.axil_bvalid === 1'b1 && env.vif.axil_rvalid === 1'b1)
          break;
        if (++cycles > HANDSHAKE_LIMIT) begin
          env.fail("stimulus: held responses never presented");
          break;
        end
      end
      // The model takes the write at the next edge, and reset then restores the default
    endtask

    // Reset for the given cycles, driven at falling edges as a source outside the block would.
    // The loader source holds a beat through the reset. In the first cycle after it, a
    // register write, a read and that loader beat are presented, and every port must take its
    // transfer.
    task reset_and_access(int trial, int cycles);
      logic [127:0] beat = pattern_beat(trial, {$urandom, $urandom, 8'($urandom)}, 1'b1);
      bit aw;
      bit w;
      bit ar;
      bit stale;
      longint first;
      logic [31:0] data;
      int count = 0;
      @(negedge env.vif.clk);
      env.hold_in_reset = 1;
      env.vif.rst_n = 1'b0;
      env.model.reset();
      foreach (env.stub_queue[layer]) env.stub_queue[layer].delete();
      env.loader_queue.delete();
      env.loader_held = 0;
      env.forget_outputs();
      env.loader_queue.push_back(beat);
      repeat (cycles) @(negedge env.vif.clk);
      env.vif.rst_n = 1'b1;
      env.open_write(REG_CHI2_CUT, 32'h1234);
      env.vif.axil_awaddr  = REG_CHI2_CUT;
      env.vif.axil_wdata   = 32'h1234;
      env.vif.axil_wstrb   = 4'hF;
      env.vif.axil_awvalid = 1'b1;
      env.vif.axil_wvalid  = 1'b1;
      env.vif.axil_bready  = 1'b1;
      env.vif.axil_araddr  = REG_MAJORITY;
      env.vif.axil_arvalid = 1'b1;
      env.vif.axil_rready  = 1'b1;
      @(posedge env.vif.clk);
      aw = env.vif.axil_awready === 1'b1;
      w = env.vif.axil_wready === 1'b1;
      ar = env.vif.axil_arready === 1'b1;
      stale = env.vif.axil_bvalid !== 1'b0 || env.vif.axil_rvalid !== 1'b0;
      @(negedge env.vif.clk);
      first = env.now;
      check_value($sformatf("trial %0d: AWREADY in the first cycle after reset", trial), aw, 1);
      check_value($sformatf("trial %0d: WREADY in the first cycle after reset", trial), w, 1);
      check_value($sformatf("trial %0d: ARREADY in the first cycle after reset", trial), ar, 1);
      check_value($sformatf("trial %0d: loader beat taken in the first cycle after reset", trial),
                  env.loader_moved, 1);
      check_value($sformatf("trial %0d: responses from before the reset", trial), stale, 0);
      env.vif.axil_awvalid = !aw;
      env.vif.axil_wvalid = !w;
      env.vif.axil_arvalid = !ar;
      data = '0;
      begin
        bit b_done = 0;
        bit r_done = 0;
        while (!(b_done && r_done) &&
        cycles++
        < HANDSHAKE_LIMIT) begin
          @(posedge env.vif.clk);
          if (env.vif.axil_awvalid && env.vif.axil_awready) aw = 1;
          if (env.vif.axil_wvalid && env.vif.axil_wready) w = 1;
          if (env.vif.axil_arvalid && env.vif.axil_arready) ar = 1;
          if (env.vif.axil_bvalid === 1'b1) b_done = 1;
          if (!r_done && env.vif.axil_rvalid === 1'b1) begin
            r_done = 1;
            data   = env.vif.axil_rdata;
          end
          @(negedge env.vif.clk);
          if (aw) env.vif.axil_awvalid = 1'b0;
          if (w) env.vif.axil_wvalid = 1'b0;
          if (ar) env.vif.axil_arvalid = 1'b0;
          if (b_done) env.vif.axil_bready = 1'b0;
          if (r_done) env.vif.axil_rready = 1'b0;
        end
        if (!(b_done && r_done)) env.fail("accesses after reset not answered");
      end
      env.close_write();
      env.vif.axil_awvalid = 1'b0;
      env.vif.axil_wvalid = 1'b0;
      env.vif.axil_arvalid = 1'b0;
      env.vif.axil_bready = 1'b0;
      env.vif.axil_rready = 1'b0;
      env.axil_busy = 0;
      check_value($sformatf("trial %0d: MAJORITY read in the first cycle after reset", trial), data,
                  5);
      env.expect_read(REG_CHI2_CUT, 32'h1234, "CHI2_CUT written in the first cycle after reset");
      env.expect_read(REG_LOADER_STATUS, 32'h1_0000, "loader beat of the first cycle after reset");
      readback_check(TARGET_PATTERN, trial);
      $display("%0d: accesses of the first cycle after reset checked", first);
    endtask

    task reset_outputs();
      tb_track tracks[$];
      int roads[$];
      int lengths[2] = '{1, 5};
      logic [127:0] beats[$];
      fork
        watch_reset();
      join_none
      start(4, 0, 0);
      mild_constants(beats);
      env.load(beats);
      random_tracks(3, tracks);
      env.load_patterns(tracks, roads, 0);
      foreach (lengths[trial]) begin
        tb_event ev;
        longint open;
        int waited = 0;
        env.set_run(1);
        ev   = tracks_event(tracks, 3, 0, 0);
        open = env.now + LEAD_IN;
        env.send(ev, open);
        env.hold_ready(open, open + 2000);
        while (!(env.vif.trk_tvalid === 1'b1 && env.vif.trk_tready === 1'b0
                 && env.vif.trk_tuser == OUT_FIRST) &&
        waited++
        < 2000)
        @(negedge env.vif.clk);
        check_value($sformatf("trial %0d: record held at the reset", trial), waited < 2000, 1);
        env.ready_low_first.delete();
        env.ready_low_last.delete();
        env.hold_ready(env.now, env.now + 4 * lengths[trial] + 40);
        pending_responses();
        reset_watch = 1;
        reset_cycles_seen = 0;
        reset_and_access(trial, lengths[trial]);
        reset_watch = 0;
        check_value($sformatf("trial %0d: reset cycles sampled", trial), reset_cycles_seen,
                    lengths[trial]);

        // Restore CHI2_CUT after the access check's write, so that every track of the next
        // trial's event passes the cut and a record can be held
        env.axil_write(REG_CHI2_CUT, 32'h3FFFF);
        env.ready_low_first.delete();
        env.ready_low_last.delete();
        env.load_patterns(tracks, roads, 0);
        env.set_run(1);
        env.send(tracks_event(tracks, 2, 0, 0), env.now + LEAD_IN);
        env.drain();
        env.set_run(0);
      end
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // PATTERN READBACKS UNDER TRAFFIC AND LOADER STREAMS
    // ------------------------------------------------------------------------
    // 256 roads of 16 combinations each, at four event spacings, with pattern readbacks
    // polled between and during the events
    task heavy_traffic(int heavy_roads[$], int period, int events);
      longint open = env.now + LEAD_IN;
      for (int i = 0; i < events; i++) begin
        tb_event ev = new(next_id++);
        for (int z = 0; z < 8; z++) begin
          ev.layer[0].stubs.push_back(stub_word(plan_module[0], HEAVY_BASE_SS, z, 0));
          ev.layer[0].stubs.push_back(stub_word(plan_module[0], HEAVY_BASE_SS + 1, z, 0));
        end
        for (int layer = 1; layer < LAYERS; layer++)
        ev.layer[layer].stubs.push_back(stub_word(plan_module[layer], HEAVY_BASE_SS + layer, 0, 0));
        ev.shuffle_stubs();
        env.send(ev, open + i * period);
      end
      while (!env.inputs_idle() || env.model.busy.size() > 0) begin
        int road = heavy_roads[$urandom%heavy_roads.size()];
        bounded_readback(TARGET_PATTERN, road, env.tables.image(TARGET_PATTERN, road), $sformatf(
                         "events %0d cycles apart", period));
      end
      env.drain();
    endtask

    task readback_bound();
      logic [127:0] beats[$];
      logic [71:0] words;
      int heavy_roads[$];
      int stream_roads[$];
      int periods[4] = '{144, 100, 72, 40};
      int patterns = env.banks * env.patterns_per_bank;
      start(4, 0, 0);
      load_plan_modules();
      words[11:0] = layer_word(1, HEAVY_BASE_SS);
      for (int layer = 1; layer < LAYERS; layer++)
        words[12*layer+:12] = layer_word(0, HEAVY_BASE_SS + layer);
      for (int p = 0; p < HEAVY_PATTERNS; p++) begin
        int road;
        do road = env.random_road(); while (env.road_taken.exists(road));
        env.road_taken[road] = 1;
        heavy_roads.push_back(road);
        beats.push_back(pattern_beat(road, words, 1'b1));
      end
      env.load(beats);
      env.axil_write(REG_MAJORITY, 32'd6);
      env.axil_write(REG_DUP_THRESHOLD, 32'd0);
      env.set_run(1);
      env.loose_stages = 1;
      foreach (periods[i]) begin
        if (periods[i] < PERIOD) allow_cuts(6);
        heavy_traffic(heavy_roads, periods[i], 6);
      end
      env.check_counters();

      // A loader stream at full rate into roads apart from the heavy ones, read back meanwhile
      env.set_run(0);
      env.loader_gap_percent = 0;
      beats.delete();
      for (int road = 0; road < patterns && stream_roads.size() < 512; road++)
        if (!env.road_taken.exists(road)) stream_roads.push_back(road);
      for (int n = 0; n < 3000; n++) begin
        int road = stream_roads[n%stream_roads.size()];
        beats.push_back(pattern_beat(road, {$urandom, $urandom, 8'($urandom)}, 1'b0));
      end
      foreach (beats[i]) env.loader_queue.push_back(beats[i]);
      while (env.loader_queue.size() > 0) begin
        int road = heavy_roads[$urandom%heavy_roads.size()];
        bounded_readback(TARGET_PATTERN, road, env.tables.image(TARGET_PATTERN, road),
                         "during a loader stream");
      end
      repeat (8) @(posedge env.vif.clk);
      foreach (stream_roads[i]) begin
        if (i % 64 != 0) continue;
        bounded_readback(TARGET_PATTERN, stream_roads[i], env.tables.image(
                         TARGET_PATTERN, stream_roads[i]), "after the loader stream");
      end
    endtask

    // ------------------------------------------------------------------------
    // TIMED READBACKS
    // ------------------------------------------------------------------------
    // A READBACK_ADDR write, then READBACK_STATUS polled back to back. A read returns the bit
    // as it stood in a cycle from its address to its data, so bit 0 was set in a cycle after
    // last_clear (the address cycle of the last clear poll, or the write's effect) and no later
    // than first_set (the data cycle of the first set poll). A clear poll whose address moved
    // at the bound or later proves the readback late.
    task watched_readback(int target, int address, int bound, string what, output longint effect,
                          output longint last_clear, output longint first_set,
                          output logic [95:0] seen);
      logic [31:0] status;
      logic [31:0] data[3];
      longint taken;
      longint unused;
      int polls = 0;
      first_set = -1;
      seen = 'x;
      setting_write(REG_READBACK_ADDR, {4'd0, 4'(target), 24'(address)}, effect);
      last_clear = effect;
      do begin
        poll_read(REG_READBACK_STATUS, status, taken);
        if (status[0]) first_set = env.now;
        else last_clear = taken;
        polls++;
      end while (!status[0] && polls < POLL_MAX);
      env.compared++;
      if (!status[0]) begin
        env.fail($sformatf(
                 "%s: readback of target %0d address 0x%06h never valid", what, target, address));
        return;
      end
      if (last_clear >= effect + bound) begin
        env.fail($sformatf(
                 "%s: readback of target %0d address 0x%06h written at %0d still clear at %0d, bound %0d",
                 what,
                 target,
                 address,
                 effect,
                 last_clear,
                 bound
                 ));
      end
      target_readbacks[target]++;
      if (last_clear + 1 - effect > target_low[target])
        target_low[target] = last_clear + 1 - effect;
      if (first_set - effect > target_high[target]) target_high[target] = first_set - effect;
      for (int i = 0; i < 3; i++) poll_read(REG_READBACK_DATA0 + 12'(4 * i), data[i], unused);
      seen = {data[2], data[1], data[0]};
    endtask

    function int readback_limit(int target);
      return target == TARGET_MAP ? MAP_READBACK_BOUND : READBACK_BOUND;
    endfunction

    // ------------------------------------------------------------------------
    // MODULE-MAP READBACKS UNDER BACK-TO-BACK STUBS
    // ------------------------------------------------------------------------
    // One readback at a random point of the bursts. Map readbacks of a busy layer come first,
    // some of them written at the start of a frame's stubs.
    task burst_readback(int layers[$], longint frame_start[$], int roads[$], string what);
      int target;
      int address;
      int choice = $urandom % 10;
      if (choice < 6) begin
        int layer = layers[$urandom%layers.size()];
        if (choice == 5) layer = $urandom % LAYERS;
        target = TARGET_MAP;
        address = (layer << 12)
            | env.geometry.module_id[layer][$urandom%env.geometry.module_id[layer].size()];
      end else begin
        case (choice)
          6: begin
            target  = TARGET_PATTERN;
            address = roads[$urandom%roads.size()];
          end
          7: begin
            target  = TARGET_HOT;
            address = (($urandom % LAYERS) << 12) | ($urandom % HOT_WORDS);
          end
          8: begin
            target = TARGET_CONST;
            address = (($urandom % FIT_SETS) << 6) | (($urandom % FIT_ROWS) << 2)
                | ($urandom % FIT_GROUPS);
          end
          default: begin
            target  = TARGET_FILTER;
            address = (($urandom % FIT_SETS) << 4) | ($urandom % (FILTER_SEED_ENTRY + 1));
          end
        endcase
      end

      // A frame's start, give or take the link's latency, or a random cycle
      if ($urandom % 3 == 0) begin
        foreach (frame_start[i]) begin
          if (frame_start[i] > env.now + 4) begin
            env.wait_until(frame_start[i] - 4 + $urandom % 12);
            break;
          end
        end
      end else begin
        repeat ($urandom % 40) @(posedge env.vif.clk);
      end
      begin
        longint effect;
        longint last_clear;
        longint first_set;
        logic [95:0] seen;
        logic [95:0] expected = env.tables.image(target, address);
        watched_readback(target, address, readback_limit(target), what, effect, last_clear,
                         first_set, seen);
        env.compared++;
        if (seen !== expected) begin
          env.fail($sformatf(
                   "%s: readback of target %0d address 0x%06h written at %0d is 0x%024h, expected 0x%024h",
                   what,
                   target,
                   address,
                   effect,
                   seen,
                   expected
                   ));
        end
      end
    endtask

    // Frames of one shape on one layer or on all six, back to back, with readbacks meanwhile.
    // Shape 0 is a whole frame of 128 stubs, 1 a header and 127 stubs, 2 an overlong frame.
    task map_burst(int shape, bit all_layers, int roads[$]);
      int layers[$];
      longint frame_start[$];
      int stubs = shape == 0 ? FULL_FRAME_STUBS : shape == 1 ? OPEN_FRAME_STUBS : OVERLONG_STUBS;
      int frames = shape == 2 ? 5 : 8;
      int length = 1 + stubs + (shape == 1 ? 0 : 2);
      longint at;
      string what;
      tb_track none[$];
      if (all_layers) for (int layer = 0; layer < LAYERS; layer++) layers.push_back(layer);
      else layers.push_back($urandom % LAYERS);
      what = $sformatf(
          "frames of %0d stubs%s on %s",
          stubs,
          shape == 1 ? " without trailers" : "",
          all_layers ? "all layers" : $sformatf(
              "layer %0d", layers[0]
          )
      );
      $display("%0d: %s", env.now, what);
      allow_cuts(frames + 2);
      env.axil_write(REG_DEAD_LAYERS, all_layers ? 32'd0 : 32'(6'b111111 & ~(1 << layers[0])));

      // An overlong frame runs past the default input deadline, so it is raised for the frame to
      // end by its trailer
      env.axil_write(REG_INPUT_DEADLINE, shape == 2 ? 32'(OVERLONG_DEADLINE) : 32'd256);
      at = env.now + LEAD_IN;
      for (int i = 0; i < frames; i++) begin
        tb_event ev = env.make_event(next_id, none, 0, 0);
        next_id++;
        for (int layer = 0; layer < LAYERS; layer++) begin
          if (!all_layers && layer != layers[0]) begin
            ev.layer[layer] = null;
            continue;
          end
          for (int n = 0; n < stubs; n++) begin
            int ss;
            ev.layer[layer].stubs.push_back(env.geometry.random_stub(layer, ss));
          end
          ev.skew[layer] = 0;
          if (shape == 1) begin
            ev.layer[layer].trailer_loss = 2;
            ev.error[layer] = ERR_MISSING_TRAILER;
          end
          if (shape == 2) ev.error[layer] = ERR_OVERLONG;
        end
        env.send(ev, at);
        frame_start.push_back(at);
        at += length;
      end
      while (env.now < at) burst_readback(layers, frame_start, roads, what);
      env.drain();
    endtask

    task map_readback_bound();
      logic [127:0] beats[$];
      int roads[$];
      rate_setup(20, 0, 3);
      env.set_run(0);
      for (int set = 0; set < FIT_SETS; set++) begin
        for (int entry = 0; entry <= FILTER_SEED_ENTRY; entry++)
        beats.push_back(entry_beat(TARGET_FILTER, (set << 4) | entry));
      end
      env.load(beats);
      env.set_run(1);
      foreach (env.road_taken[road]) roads.push_back(road);
      env.loose_stages = 1;
      for (int shape = 0; shape < 3; shape++) begin
        map_burst(shape, 0, roads);
        map_burst(shape, 1, roads);
      end
      check_value("map readbacks", target_readbacks[TARGET_MAP] > 0, 1);
      check_one_trailer_each(serial_before);
      env.axil_write(REG_DEAD_LAYERS, 32'd0);
      env.axil_write(REG_INPUT_DEADLINE, 32'd256);
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // OVERLONG LAYER CLOSED BY THE INPUT DEADLINE
    // ------------------------------------------------------------------------
    // A layer of 300 stubs at one beat per cycle, once closed by the default input deadline and
    // once ending by its trailer under a raised deadline. Both trailers carry the overlong bit,
    // and the layer's overlong counter counts each event.
    task overlong_deadline();
      int layer;
      int overlong_before;
      tb_track none[$];
      logic [31:0] value;
      start(4, 0, 0);
      env.set_run(1);
      env.loose_stages = 1;
      foreach (OVERLONG_CASES[trial]) begin
        tb_event  ev = env.make_event(next_id, none, 2, 0);
        ref_event seen;
        next_id++;
        layer = $urandom % LAYERS;
        env.axil_write(REG_INPUT_DEADLINE, 32'(OVERLONG_CASES[trial]));
        while (ev.layer[layer].stubs.size() < OVERLONG_STUBS) begin
          int ss;
          ev.layer[layer].stubs.push_back(env.geometry.random_stub(layer, ss));
        end
        ev.error[layer] = ERR_OVERLONG;
        overlong_before = int'(env.model.layer_counter[layer][LC_OVERLONG]);
        env.send(ev, env.now + LEAD_IN);
        env.drain();
        seen = env.model.all_events[$];
        check_value(
            $sformatf(
            "input deadline %0d: overlong bit of layer %0d's event", OVERLONG_CASES[trial], layer),
            seen.seen_trailer[48+ST_OVERLONG], 1);
        read_counter(REG_LAYER_COUNTERS + 12'(layer) * REG_LAYER_STRIDE + 12'(4 * LC_OVERLONG),
                     value);
        check_value(
            $sformatf(
            "input deadline %0d: overlong counter of layer %0d", OVERLONG_CASES[trial], layer),
            value, overlong_before + 1);
      end
      env.axil_write(REG_INPUT_DEADLINE, 32'd256);
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // SLOT REOPENED AFTER A TRAILER THAT CLOSES THE INPUT
    // ------------------------------------------------------------------------
    function ref_event event_of(int serial);
      foreach (env.model.all_events[i]) begin
        if (env.model.all_events[i].serial == serial) return env.model.all_events[i];
      end
      return null;
    endfunction

    // Trailer of an event due at due whose last layer sends its CRC beat at crc. A CRC beat in
    // the due cycle still closes the input before the trailer does.
    function longint close_trailer(longint due, longint crc);
      longint close = crc <= due ? crc : due;
      return close + CLOSE_LAG > due ? close + CLOSE_LAG : due;
    endfunction

    // Event E opens on layers 0 to 4, is cut at REOPEN_ENC and is due at REOPEN_LATENCY. Layer 5
    // sends E's header offset cycles from that due cycle, with its stubs in superstrip late_ss,
    // and E's input closes by layer 5's CRC beat or by the trailer in the due cycle. Seven events
    // without layer 5 take the other slots, and event R opens in E's slot distance cycles after
    // the first cycle in which the slot is free, with the default registers.
    task reopen_trial(int offset, int distance, int late_ss, output bit frame_open);
      tb_event late;
      tb_event reopened;
      ref_event seen_late;
      ref_event seen_reopened;
      longint open;
      longint effect;
      longint late_crc;
      longint late_trailer;
      int first_serial = env.model.serial;
      int none[$];
      string what = $sformatf("offset %0d, reopened %0d", offset, distance);

      env.axil_write(REG_ENC_DEADLINE, 32'(REOPEN_ENC));
      env.axil_write(REG_OUT_LATENCY, 32'(REOPEN_LATENCY));
      open = env.now + LEAD_IN;
      late = strip_event(IDLE_BASE_SS, none, 0);
      late.layer[5].stubs.delete();
      for (int z = 1; z <= LATE_STUBS; z++) begin
        late.layer[5].stubs.push_back(stub_word(plan_module[5], late_ss, z, 0));
      end
      late.skew[5] = REOPEN_LATENCY + offset;
      late_crc = open + late.skew[5] + LATE_STUBS + 2;
      late_trailer = close_trailer(open + QUEUE_LEAD + REOPEN_LATENCY, late_crc + QUEUE_LEAD);
      env.send(late, open);
      for (int i = 1; i < SLOTS; i++) begin
        tb_event filler = new(next_id++);
        int stubs = $urandom % (FILLER_STUBS + 1);
        for (int layer = 0; layer < LAYERS - 1; layer++) begin
          for (int k = 0; k < stubs; k++) begin
            filler.layer[layer].stubs.push_back(
                stub_word(plan_module[layer], REOPEN_BASE_SS + layer, 8 + $urandom % 24, 1 + k));
          end
        end
        filler.layer[LAYERS-1] = null;
        env.send(filler, open);
      end
      reopened = strip_event(REOPEN_BASE_SS, none, 0);
      reopened.layer[5].stubs[0] = stub_word(plan_module[5], REOPEN_BASE_SS + 5, 0, 0);
      env.send(reopened, late_trailer + 1 + distance - QUEUE_LEAD);

      env.wait_until(open + 2 * (LATE_STUBS + 3) + (SLOTS - 1) * (FILLER_STUBS + 3));
      setting_write(REG_ENC_DEADLINE, 32'd384, effect);
      setting_write(REG_OUT_LATENCY, 32'd576, effect);
      check_value({what, ": stimulus, registers restored before the reopening"},
                  effect < open + REOPEN_LATENCY, 1);
      env.drain();

      seen_late = event_of(first_serial);
      seen_reopened = event_of(first_serial + SLOTS);
      check_value({what, ": stimulus, events opened"}, env.model.serial - first_serial, SLOTS + 1);
      if (seen_late == null || seen_reopened == null) return;
      check_value({what, ": stimulus, E's trailer where planned"}, seen_late.taken, late_trailer);
      check_value({what, ": stimulus, R in E's slot"}, seen_reopened.slot, seen_late.slot);
      check_value({what, ": stimulus, R's opening after E's trailer"},
                  seen_reopened.t_open - seen_late.taken - 1, distance);
      frame_open = late_crc - open > REOPEN_LATENCY && offset < 0;

      // E: cut at its encoder deadline, layer 5 valid only if its frame ended by the trailer's cycle
      check_value({what, ": E's encoder deadline bit"}, seen_late.seen_trailer[48+ST_ENC_DEADLINE],
                  1);
      check_value({what, ": E's input deadline bit"}, seen_late.seen_trailer[48+ST_INPUT_DEADLINE],
                  0);
      check_value({what, ": E's roads"}, seen_late.seen_trailer[31:23], 0);
      check_value({what, ": E's layer 5 invalid"}, seen_late.seen_trailer[42+5],
                  late_crc - open > REOPEN_LATENCY);

      reopened_whole(what, seen_reopened.seen_trailer);
    endtask

    // R: whole, one road of six layers, seven combinations, one track
    function void reopened_whole(string what, logic [63:0] trailer);
      check_value({what, ": R's roads"}, trailer[31:23], 1);
      check_value({what, ": R's combinations"}, trailer[41:32], 7);
      check_value({what, ": R's tracks"}, trailer[22:16], 1);
      check_value({what, ": R's invalid layers"}, trailer[47:42], 0);
      check_value({what, ": R's status"}, trailer[63:48], 0);
    endfunction

    // One pattern on the reopened event's superstrips, run set, timing left to the trials
    task reopen_start();
      int road;
      start(4, 0, 0);
      load_plan_modules();
      road = env.random_road();
      env.road_taken[road] = 1;
      env.load('{pattern_beat(road, strip_words(REOPEN_BASE_SS), 1'b1)});
      env.set_run(1);
      env.loose_stages  = 1;
      env.timing_checks = 0;
    endtask

    // Layer 5's join swept from first to last cycles around E's due cycle, each against every
    // reopening distance, with its stubs in late_ss. In the stale-START sweep the join comes in
    // the last cycles before the trailer closes E's input, and so at least CLOSE_LAG cycles
    // before the slot is released. Its stubs lie in a superstrip of no pattern, so R's road
    // needs R's own stub.
    task reopen_sweep(int first, int last, int late_ss);
      int open_frames = 0;
      reopen_start();
      env.watchdog_limit = env.now + (last - first + 1) * (REOPEN_LAST + 1) * 1000 + 100_000;
      for (int offset = first; offset <= last; offset++) begin
        for (int distance = 0; distance <= REOPEN_LAST; distance++) begin
          bit frame_open;
          reopen_trial(offset, distance, late_ss, frame_open);
          open_frames += frame_open;
        end
        env.check_counters();
      end
      $display("%0d trials with layer 5 inside the event at its trailer", open_frames);
      check_value("stimulus: trials with layer 5 inside at the trailer", open_frames > 0, 1);
    endtask

    // Event H sends 128 stubs on layers 0 to 4, skewed, and one on layer 5. It is cut at
    // HEAVY_ENC, and its trailer closes its input at HEAVY_LATENCY with every heavy layer still
    // inside and leaves CLOSE_LAG cycles later, so the broadcast still holds its stubs. Seven
    // empty events on layer 5 take the other slots, and event R opens on layer 5 in H's slot
    // distance cycles after the slot is free, with the default registers. R's other layers
    // follow H's frames.
    task heavy_trial(int distance, output int fifo_mark);
      tb_event heavy;
      tb_event reopened;
      ref_event seen_heavy;
      ref_event seen_reopened;
      longint open;
      longint effect;
      logic [31:0] value;
      int first_serial;
      int none[$];
      string what = $sformatf("heavy, reopened %0d", distance);

      env.check_counters();
      setting_write(REG_CTRL, (32'd1 << CTRL_RUN) | (32'd1 << CTRL_CLEAR), effect);
      env.axil_write(REG_ENC_DEADLINE, 32'(HEAVY_ENC));
      env.axil_write(REG_OUT_LATENCY, 32'(HEAVY_LATENCY));
      first_serial = env.model.serial;
      open = env.now + LEAD_IN;
      heavy = new(next_id++);
      for (int layer = 0; layer < LAYERS - 1; layer++) begin
        for (int k = 0; k < FULL_FRAME_STUBS; k++) begin
          int ss = k < 2 ? REOPEN_BASE_SS + layer : IDLE_BASE_SS + k % 120;
          heavy.layer[layer].stubs.push_back(stub_word(
                                             plan_module[layer], ss, 1 + k / 120 + k % 2, k % 32));
        end
        heavy.layer[layer].stubs.shuffle();
        heavy.skew[layer] = layer == 0 ? 0 : heavy.skew[layer-1] + $urandom % (HEAVY_SKEW_MAX + 1);
      end
      heavy.layer[5].stubs.push_back(stub_word(plan_module[5], REOPEN_BASE_SS + 5, 3, 0));
      env.send(heavy, open);
      for (int i = 1; i < SLOTS; i++) begin
        tb_event filler = new(next_id++);
        for (int layer = 0; layer < LAYERS - 1; layer++) filler.layer[layer] = null;
        env.send(filler, open);
      end
      reopened = strip_event(REOPEN_BASE_SS, none, 0);
      reopened.layer[5].stubs[0] = stub_word(plan_module[5], REOPEN_BASE_SS + 5, 0, 0);
      env.send(reopened, open + HEAVY_LATENCY + CLOSE_LAG + 1 + distance);

      env.wait_until(open + 4 + 3 * SLOTS);
      setting_write(REG_ENC_DEADLINE, 32'd384, effect);
      setting_write(REG_OUT_LATENCY, 32'd576, effect);
      check_value({what, ": stimulus, registers restored before the reopening"},
                  effect < open + HEAVY_LATENCY, 1);
      env.drain();
      read_counter(REG_EVENT_COUNTERS + 12'(4 * HWM_FIFO), value);
      fifo_mark = int'(value);

      seen_heavy = event_of(first_serial);
      seen_reopened = event_of(first_serial + SLOTS);
      check_value({what, ": stimulus, events opened"}, env.model.serial - first_serial, SLOTS + 1);
      if (seen_heavy == null || seen_reopened == null) return;
      check_value({what, ": stimulus, H's trailer closed its input at its due cycle"},
                  seen_heavy.t_close, seen_heavy.due());
      check_value({what, ": stimulus, H's trailer after its close"}, seen_heavy.taken,
                  seen_heavy.due() + CLOSE_LAG);
      check_value({what, ": stimulus, R in H's slot"}, seen_reopened.slot, seen_heavy.slot);
      check_value({what, ": stimulus, R's opening after H's trailer"},
                  seen_reopened.t_open - seen_heavy.taken - 1, distance);

      // H: cut, every heavy layer invalid
      check_value({what, ": H's encoder deadline bit"}, seen_heavy.seen_trailer[48+ST_ENC_DEADLINE],
                  1);
      check_value({what, ": H's input deadline bit"}, seen_heavy.seen_trailer[48+ST_INPUT_DEADLINE],
                  0);
      check_value({what, ": H's invalid layers"}, seen_heavy.seen_trailer[47:42], 6'b011111);
      reopened_whole(what, seen_reopened.seen_trailer);
    endtask

    task reopen_heavy();
      int fifo_worst = 0;
      reopen_start();
      for (int distance = 0; distance <= REOPEN_LAST; distance++) begin
        int fifo_mark;
        heavy_trial(distance, fifo_mark);
        if (fifo_mark > fifo_worst) fifo_worst = fifo_mark;
      end
      env.check_counters();
      $display("broadcast FIFO high-water mark at most %0d entries in a round", fifo_worst);
    endtask

    // ------------------------------------------------------------------------
    // LOADER HOLD WHILE A READBACK IS IN FLIGHT
    // ------------------------------------------------------------------------
    // Loader ready and beats of every cycle, sampled at each edge as the environment does
    bit hold_watch;
    bit ready_at[longint];
    longint moved_cycle[$];
    logic [127:0] moved_beat[$];
    bit model_wrote[$];  // the model's verdict on each beat taken
    int model_written;

    // Readbacks of the trial, and the run bit from each CTRL write's effect on
    longint rb_effect[$];
    longint rb_clear[$];
    longint rb_set[$];
    bit rb_inside[$];
    int rb_key[$];
    logic [95:0] rb_data[$];
    longint run_from[$];
    bit run_value[$];

    logic [95:0] entry_value[int];  // value of each pool entry before the trial
    int pool_target[$];
    int pool_address[$];
    int same_cycle_hits;
    int earlier_hits;
    int run_edge_beats;  // beats inside the build taken in the cycle of a run write's effect
    int edge_readbacks;
    int loader_written;
    int loader_discarded;

    task watch_loader();
      forever begin
        bit ready;
        bit valid;
        logic [127:0] beat;
        @(posedge env.vif.clk);
        ready = env.vif.ld_tready === 1'b1;
        valid = env.vif.ld_tvalid === 1'b1;
        beat  = env.vif.ld_tdata;
        @(negedge env.vif.clk);
        if (hold_watch) begin
          ready_at[env.now] = ready;
          if (valid && ready) begin
            moved_cycle.push_back(env.now);
            moved_beat.push_back(beat);
            model_wrote.push_back(env.tables.beats_written != model_written);
          end
        end
        model_written = env.tables.beats_written;
      end
    endtask

    function bit inside_build(int target, logic [23:0] address);
      case (target)
        TARGET_PATTERN: return int'(address) < env.banks * env.patterns_per_bank;
        TARGET_MAP, TARGET_HOT: return address[14:12] <= 3'd5;
        TARGET_CONST: return address[8:6] <= 3'd6 && address[5:2] <= 4'd11;
        TARGET_FILTER: return address[6:4] <= 3'd6 && address[3:0] <= 4'd12;
        default: return 0;
      endcase
    endfunction

    // One key per entry, with the ignored address bits cleared
    function int entry_key(int target, logic [23:0] address);
      case (target)
        TARGET_MAP: address &= 24'h7FFF;
        TARGET_HOT: address &= 24'h700F;
        TARGET_CONST: address &= 24'h1FF;
        TARGET_FILTER: address &= 24'h7F;
        default: ;
      endcase
      return (target << 24) | int'(address);
    endfunction

    // Readback image of the entry that a beat writes, unused bits zero
    function logic [95:0] beat_image(logic [127:0] beat);
      logic [95:0] data = beat[95:0];
      logic [23:0] address = beat[119:96];
      logic [95:0] image = '0;
      case (int'(beat[127:124]))
        TARGET_PATTERN: image[72:0] = data[72:0];
        TARGET_MAP: image[47:0] = data[47:0];
        TARGET_HOT: image[63:0] = data[63:0];
        TARGET_CONST: begin
          if (address[1:0] == 2'd3) begin
            image[35:0] = data[35:0];
            if (address[5:2] == 4'd0) image[36] = data[36];
          end else begin
            image[71:0] = data[71:0];
          end
        end
        TARGET_FILTER: begin
          if (address[3:0] == 4'd12) image[6:0] = data[6:0];
          else image[89:0] = data[89:0];
        end
        default: ;
      endcase
      return image;
    endfunction

    function logic [23:0] outside_address(int target);
      case (target)
        TARGET_PATTERN: begin
          int first = env.banks * env.patterns_per_bank;
          return 24'(first + $urandom % ((1 << 24) - first));
        end
        TARGET_MAP: return 24'(((6 + $urandom % 2) << 12) | ($urandom % MODULES));
        TARGET_HOT: return 24'(((6 + $urandom % 2) << 12) | ($urandom % HOT_WORDS));
        TARGET_CONST: begin
          if ($urandom % 2) return 24'((7 << 6) | ($urandom % 64));
          return 24'((($urandom % FIT_SETS) << 6) | ((12 + $urandom % 4) << 2) | ($urandom % 4));
        end
        default: begin
          if ($urandom % 2) return 24'((7 << 4) | ($urandom % 16));
          return 24'((($urandom % FIT_SETS) << 4) | (13 + $urandom % 3));
        end
      endcase
    endfunction

    // Ignored address bits set at random on the beats of a pool entry
    function logic [127:0] pool_beat(int index);
      int target = pool_target[index];
      int address = pool_address[index];
      if ($urandom % 3 == 0) begin
        case (target)
          TARGET_MAP: address |= ($urandom % 512) << 15;
          TARGET_HOT: address |= (($urandom % 512) << 15) | (($urandom % 256) << 4);
          TARGET_CONST: address |= ($urandom % (1 << 15)) << 9;
          TARGET_FILTER: address |= ($urandom % (1 << 17)) << 7;
          default: ;
        endcase
      end
      return entry_beat(target, address);
    endfunction

    function logic [127:0] stream_beat();
      int pick = $urandom % 100;
      if (pick < 80) return pool_beat($urandom % pool_target.size());
      if (pick < 92) begin
        int target = $urandom % TARGETS;
        return loader_beat(target, int'(outside_address(target)), {$urandom, $urandom, $urandom});
      end
      return {
        4'(TARGETS + $urandom % (16 - TARGETS)), 4'd0, 24'($urandom), $urandom, $urandom, $urandom
      };
    endfunction

    function bit run_at(longint cycle);
      bit run = 0;
      foreach (run_from[i]) if (run_from[i] <= cycle) run = run_value[i];
      return run;
    endfunction

    // Value of an entry as a readback that takes effect in the given cycle must return it
    function logic [95:0] value_before(int key, longint cycle);
      logic [95:0] value = entry_value[key];
      foreach (moved_cycle[i]) begin
        logic [127:0] beat = moved_beat[i];
        int target = int'(beat[127:124]);
        if (moved_cycle[i] >= cycle) break;
        if (run_at(moved_cycle[i]) || !inside_build(target, beat[119:96])) continue;
        if (entry_key(target, beat[119:96]) == key) value = beat_image(beat);
      end
      return value;
    endfunction

    // A readback of the pool, of an entry of the next beats, or outside the build
    task hold_readback(int forced_key = -1);
      int pick = $urandom % 100;
      int target;
      int address;
      longint effect;
      longint last_clear;
      longint first_set;
      logic [95:0] seen;
      int index = $urandom % pool_target.size();
      target  = pool_target[index];
      address = pool_address[index];
      if (pick < 15) begin
        target  = $urandom % TARGETS;
        address = int'(outside_address(target));
      end else if (pick < 60) begin
        int next = $urandom % 6;
        if (next < env.loader_queue.size()) begin
          logic [127:0] beat = env.loader_queue[next];
          int beat_target = int'(beat[127:124]);
          if (inside_build(beat_target, beat[119:96])) begin
            int key = entry_key(beat_target, beat[119:96]);
            target  = beat_target;
            address = key & 24'hFF_FFFF;
          end
        end
      end
      if (forced_key >= 0) begin
        target  = forced_key >> 24;
        address = forced_key & 24'hFF_FFFF;
      end else begin
        repeat ($urandom % 12) @(posedge env.vif.clk);
      end
      watched_readback(target, address, readback_limit(target), "loader hold", effect, last_clear,
                       first_set, seen);
      rb_effect.push_back(effect);
      rb_clear.push_back(last_clear);
      rb_set.push_back(first_set);
      rb_inside.push_back(inside_build(target, 24'(address)));
      rb_key.push_back(entry_key(target, 24'(address)));
      rb_data.push_back(seen);
    endtask

    // Ready low in every cycle from the effect's next to the last clear poll, high from the
    // first set poll's data to the next readback, and low then high once in between. Cycles of
    // no readback inside the build are high, because no slot is busy.
    function void check_hold(longint first, longint last, string what);
      int errors = 0;
      int kind[longint];  // 0 high, 1 low, 2 low then high
      for (longint c = first; c <= last; c++) kind[c] = 0;
      foreach (rb_effect[i]) begin
        if (!rb_inside[i]) continue;
        for (longint c = rb_effect[i] + 1; c <= rb_clear[i]; c++) kind[c] = 1;
        for (longint c = rb_clear[i] + 1; c < rb_set[i]; c++) kind[c] = 2;
      end
      for (longint c = first; c <= last; c++) begin
        bit ready;
        string problem = "";
        env.compared++;
        if (!ready_at.exists(c)) begin
          env.fail($sformatf("%s: loader ready of cycle %0d not sampled", what, c));
          return;
        end
        ready = ready_at[c];
        if (kind[c] == 0 && !ready) problem = "low, expected high";
        if (kind[c] == 1 && ready) problem = "high while a readback is in flight";
        if (kind[c] == 2 && !ready && c > first && kind[c-1] == 2 && ready_at[c-1])
          problem = "low again after it rose while the readback's bit was set";
        if (problem == "") continue;
        if (++errors <= HOLD_PRINT_LIMIT) begin
          string near = "";
          foreach (rb_effect[i]) begin
            if (c >= rb_effect[i] && c <= rb_set[i] + 2) begin
              near = $sformatf(
                  " (readback %0d key 0x%07h %s the build, effect %0d, clear at %0d, set by %0d)",
                  i,
                  rb_key[i],
                  rb_inside[i] ? "inside" : "outside",
                  rb_effect[i],
                  rb_clear[i],
                  rb_set[i]
              );
            end
          end
          env.fail($sformatf("%s: loader TREADY in cycle %0d %s%s", what, c, problem, near));
        end
      end
      if (errors > HOLD_PRINT_LIMIT) env.fail($sformatf("%s: %0d ready errors", what, errors));
    endfunction

    // mode 0 run clear, 1 run set, 2 run written at random; gap_percent 0 keeps TVALID high
    task hold_trial(int mode, int gap_percent);
      string what = $sformatf(
          "%s, TVALID %s",
          mode == 0 ? "run clear" : mode == 1 ? "run set" : "run toggled",
          gap_percent == 0 ? "in every cycle" : "random"
      );
      longint effect;
      longint first;
      longint last;
      bit run = mode == 1;
      int written_before = env.tables.beats_written;
      longint discards_before = env.model.event_counter[EC_LOADER_DISCARD];
      int written = 0;
      int discarded = 0;
      int model_errors = 0;
      $display("%0d: loader hold trial, %s", env.now, what);
      foreach (pool_target[i]) begin
        int key = entry_key(pool_target[i], 24'(pool_address[i]));
        entry_value[key] = env.tables.image(pool_target[i], pool_address[i]);
      end
      setting_write(REG_CTRL, 32'(run), effect);
      setting_write(REG_LOADER_STATUS, 32'd1, effect);
      env.expect_read(REG_LOADER_STATUS, {16'(env.tables.beats_written), 16'd0}, {
                      what, ": LOADER_STATUS after the flag clear"});
      rb_effect.delete();
      rb_clear.delete();
      rb_set.delete();
      rb_inside.delete();
      rb_key.delete();
      rb_data.delete();
      run_from.delete();
      run_value.delete();
      moved_cycle.delete();
      moved_beat.delete();
      model_wrote.delete();
      ready_at.delete();
      run_from.push_back(0);
      run_value.push_back(run);
      env.loader_gap_percent = gap_percent;

      @(negedge env.vif.clk);
      for (int i = 0; i < HOLD_BEATS; i++) env.loader_queue.push_back(stream_beat());
      hold_watch = 1;
      first = env.now + 1;
      while (env.loader_queue.size() > HOLD_TAIL) begin
        if (mode == 2 && $urandom % 5 == 0) begin
          run = !run;
          repeat ($urandom % 8) @(posedge env.vif.clk);
          setting_write(REG_CTRL, 32'(run), effect);
          run_from.push_back(effect);
          run_value.push_back(run);

          // The entry of the beat taken in the write's cycle, read back at once
          @(posedge env.vif.clk);
          for (int i = moved_cycle.size() - 1; i >= 0 && moved_cycle[i] >= effect; i--) begin
            logic [127:0] beat = moved_beat[i];
            if (moved_cycle[i] != effect || !inside_build(int'(beat[127:124]), beat[119:96]))
              continue;
            edge_readbacks++;
            hold_readback(entry_key(int'(beat[127:124]), beat[119:96]));
            break;
          end
        end else begin
          hold_readback();
        end
      end
      while (env.loader_queue.size() > 0) @(posedge env.vif.clk);
      repeat (4) @(negedge env.vif.clk);
      last = env.now - 1;
      hold_watch = 0;
      check_hold(first, last, what);

      // Beats written or discarded by the run bit of their cycle and their address
      foreach (moved_cycle[i]) begin
        logic [127:0] beat = moved_beat[i];
        bit in_build = inside_build(int'(beat[127:124]), beat[119:96]);
        bit write = !run_at(moved_cycle[i]) && in_build;
        if (write) written++;
        else discarded++;
        if (model_wrote[i] != write && ++model_errors <= HOLD_PRINT_LIMIT) begin
          env.fail($sformatf(
                   "%s: the model %s the beat of cycle %0d to target %0d address 0x%06h",
                   what,
                   model_wrote[i] ? "wrote" : "discarded",
                   moved_cycle[i],
                   beat[127:124],
                   beat[119:96]
                   ));
        end
        foreach (run_from[k])
        if (k > 0 && run_from[k] == moved_cycle[i] && in_build) run_edge_beats++;
      end
      loader_written += written;
      loader_discarded += discarded;
      check_value({what, ": beats taken"}, moved_cycle.size(), HOLD_BEATS);
      check_value({what, ": beats written in the model"}, env.tables.beats_written - written_before,
                  written);
      check_value({what, ": beats discarded in the model"},
                  env.model.event_counter[EC_LOADER_DISCARD] - discards_before, discarded);
      if (mode == 1) check_value({what, ": beats written with run set"}, written, 0);
      env.expect_read(REG_LOADER_STATUS, {16'(env.tables.beats_written), 15'd0, 1'(discarded > 0)},
                      {what, ": LOADER_STATUS"});
      env.expect_read(REG_EVENT_COUNTERS + 12'(4 * EC_LOADER_DISCARD),
                      32'(env.model.event_counter[EC_LOADER_DISCARD]), {what, ": discards"});

      // Every readback's data against the beats taken before its effect
      foreach (rb_effect[i]) begin
        logic [95:0] expected = '0;
        logic [95:0] seen = rb_data[i];
        if (rb_inside[i]) begin
          expected = value_before(rb_key[i], rb_effect[i]);
          foreach (moved_cycle[k]) begin
            logic [127:0] beat = moved_beat[k];
            int target = int'(beat[127:124]);
            if (run_at(
                    moved_cycle[k]
                ) || !inside_build(
                    target, beat[119:96]
                ) || entry_key(
                    target, beat[119:96]
                ) != rb_key[i])
              continue;
            if (moved_cycle[k] == rb_effect[i]) same_cycle_hits++;
            if (moved_cycle[k] == rb_effect[i] - 1) earlier_hits++;
          end
        end
        env.compared++;
        if (seen !== expected) begin
          env.fail($sformatf(
                   "%s: readback of key 0x%07h written at %0d is 0x%024h, expected 0x%024h",
                   what,
                   rb_key[i],
                   rb_effect[i],
                   seen,
                   expected
                   ));
        end
      end

      // The pool against the model after the stream
      foreach (pool_target[i]) begin
        int key = entry_key(pool_target[i], 24'(pool_address[i]));
        logic [95:0] model_value = env.tables.image(pool_target[i], pool_address[i]);
        check_value($sformatf("%s: key 0x%07h, model against the beats taken", what, key),
                    model_value === value_before(key, last + 1), 1);
        readback_check(pool_target[i], pool_address[i]);
      end
    endtask

    task readback_hold();
      logic [127:0] beats[$];
      bit used[int];
      start(4, 0, 0);
      fork
        watch_loader();
      join_none

      // Four entries of every target, the kind bit's entry and the seed entry among them
      while (pool_target.size() < TARGETS * POOL_PER_TARGET) begin
        int target = pool_target.size() / POOL_PER_TARGET;
        int slot = pool_target.size() % POOL_PER_TARGET;
        int address;
        case (target)
          TARGET_PATTERN: address = env.random_road();
          TARGET_MAP: address = (($urandom % LAYERS) << 12) | ($urandom % MODULES);
          TARGET_HOT: address = (($urandom % LAYERS) << 12) | ($urandom % HOT_WORDS);
          TARGET_CONST:
          address = slot == 0 ? (($urandom % FIT_SETS) << 6) | 3 :
              (($urandom % FIT_SETS) << 6) | (($urandom % FIT_ROWS) << 2) | ($urandom % FIT_GROUPS);
          default:
          address = (($urandom % FIT_SETS) << 4) | (slot == 0 ? FILTER_SEED_ENTRY :
              $urandom % (FILTER_SEED_ENTRY + 1));
        endcase
        if (used.exists(entry_key(target, 24'(address)))) continue;
        used[entry_key(target, 24'(address))] = 1;
        pool_target.push_back(target);
        pool_address.push_back(address);
        beats.push_back(entry_beat(target, address));
      end
      env.load(beats);

      hold_trial(0, 0);
      hold_trial(1, 0);
      hold_trial(0, 40);
      hold_trial(1, 40);
      hold_trial(2, 0);
      hold_trial(2, 40);

      // A readback meets a write of its entry in its own cycle or the one before only by chance,
      // so trials with run clear and toggled go on until both have, up to eight more
      for (int extra = 0; (same_cycle_hits == 0 || earlier_hits == 0) && extra < 8; extra++)
        hold_trial(extra % 2 == 0 ? 0 : 2, 0);
      env.loader_gap_percent = 0;
      $display(
          "%0d beats written and %0d discarded, %0d of them inside the build in the cycle of a run write, %0d readbacks of an entry written in their own cycle, %0d in the cycle before",
          loader_written, loader_discarded, run_edge_beats, same_cycle_hits, earlier_hits);
      check_value("stimulus: beats inside the build in the cycle of a run write",
                  run_edge_beats > 0, 1);
      check_value("stimulus: readbacks of an entry written in the cycle of a run write",
                  edge_readbacks > 0, 1);
      check_value("stimulus: readbacks of an entry written in their own cycle", same_cycle_hits > 0,
                  1);
      check_value("stimulus: readbacks of an entry written in the cycle before", earlier_hits > 0,
                  1);
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // HEADERS IN THE CYCLE OF A WRITE
    // ------------------------------------------------------------------------
    // Leads of a write, a header and a loader beat over the cycle each is started in, with the
    // block idle, so that a trial can place them on the cycle it plans
    task measure_leads(tb_track tracks[$]);
      longint start;
      longint effect;
      longint taken = -1;
      logic [127:0] beat = pattern_beat(loader_road, {8'($urandom), $urandom, $urandom}, 1'b0);
      start = env.now + LEAD_IN;
      env.send(tracks_event(tracks, 1, 0, 0), start);
      env.drain();
      header_lead = int'(env.header_cycle[0] - start);

      start = env.now + LEAD_IN;
      env.wait_until(start);
      setting_write(REG_DUP_THRESHOLD, 32'd3, effect);
      write_lead = int'(effect - start);

      start = env.now + LEAD_IN;
      env.wait_until(start);
      env.loader_queue.push_back(beat);
      for (int waited = 0; taken < 0 && waited < HANDSHAKE_LIMIT; waited++) begin
        @(negedge env.vif.clk);
        if (env.loader_moved) taken = env.now;
      end
      loader_lead = int'(taken - start);
      $display("header %0d, write effect %0d and loader beat %0d cycles after their start",
               header_lead, write_lead, loader_lead);
      check_value("stimulus: loader beat taken while idle", taken >= 0, 1);
    endtask

    // The first event of the ID opened from serial first on, or null
    function ref_event opened_event(logic [15:0] id, int first);
      foreach (env.model.all_events[k]) begin
        if (env.model.all_events[k].serial >= first && env.model.all_events[k].id == id)
          return env.model.all_events[k];
      end
      return null;
    endfunction

    // A write takes effect at E, and the header of a new event arrives at E + offset, on one layer
    // (the other layers at JOIN_LAG cycles after it) or on all six. A run write meets a loader
    // beat in the header's cycle too. Each trial runs alone, and its trailer, the counters,
    // STATUS and, after a run write, the loader beat's readback and LOADER_STATUS are checked.
    task write_trial(int kind, int offset, bit all_layers, int variant, tb_track tracks[$]);
      int layer = $urandom % LAYERS;
      bit run_write = kind == WRITE_RUN_SET || kind == WRITE_RUN_CLEAR;
      logic [11:0] address;
      logic [31:0] old_value;
      logic [31:0] new_value;
      logic [31:0] status;
      logic [31:0] taken_value;
      logic [127:0] beat = pattern_beat(loader_road, {8'($urandom), $urandom, $urandom}, 1'b0);
      longint start;
      longint planned;
      longint header_at;
      longint effect;
      longint taken = -1;
      longint expected_open;
      int first = env.model.serial;
      longint dead_before;
      bit dead_header;
      bit discard;
      tb_event ev;
      ref_event opened;
      string where;
      string what;

      // Registers before the write, run set but for a write that sets it
      case (kind)
        WRITE_RUN_SET: begin
          address   = REG_CTRL;
          old_value = 32'd0;
          new_value = 32'd1 << CTRL_RUN;
        end
        WRITE_RUN_CLEAR: begin
          address   = REG_CTRL;
          old_value = 32'd1 << CTRL_RUN;
          new_value = 32'd0;
        end
        WRITE_DEAD: begin
          address   = REG_DEAD_LAYERS;
          old_value = variant == 0 ? 32'd0 : 32'd1 << layer;
          new_value = variant == 0 ? 32'd1 << layer : 32'd0;
        end
        default: begin
          address   = variant == 0 ? REG_MAJORITY : REG_INPUT_DEADLINE;
          old_value = variant == 0 ? 32'd5 : 32'd256;
          new_value = variant == 0 ? 32'd6 : 32'(SHORT_INPUT_DEADLINE);
          if ($urandom % 2) begin
            logic [31:0] swap = old_value;
            old_value = new_value;
            new_value = swap;
          end
        end
      endcase
      setting_write(REG_CTRL, kind == WRITE_RUN_SET ? 32'd0 : 32'd1 << CTRL_RUN, effect);
      if (!run_write) setting_write(address, old_value, effect);
      where = all_layers ? "all layers" : $sformatf("layer %0d", layer);
      what = $sformatf(
          "0x%03h from 0x%0h to 0x%0h, header on %s at %0d",
          address,
          old_value,
          new_value,
          where,
          offset
      );

      // The event, with one empty layer for MAJORITY
      ev = tracks_event(tracks, 2, 2, 0);
      if (kind == WRITE_SETTINGS && variant == 0) ev.layer[$urandom%LAYERS].stubs.delete();
      for (int l = 0; l < LAYERS; l++) ev.skew[l] = all_layers || l == layer ? 0 : JOIN_LAG;
      dead_before = env.model.layer_counter[layer][LC_DEAD_HEADER];

      start = env.now + LEAD_IN;
      planned = start + write_lead;
      header_at = planned + offset;
      env.send(ev, header_at - header_lead);
      fork
        begin
          env.wait_until(start);
          setting_write(address, new_value, effect);
        end
        if (run_write) begin
          env.wait_until(header_at - loader_lead);
          env.loader_queue.push_back(beat);
          for (int waited = 0; taken < 0 && waited < HANDSHAKE_LIMIT; waited++) begin
            @(negedge env.vif.clk);
            if (env.loader_moved) taken = env.now;
          end
        end
      join
      $display("%0d: %s, write effect at %0d", env.now, what, effect);
      if (effect != planned) begin
        env.fail($sformatf(
                 "stimulus: %s: write took effect at %0d, planned %0d", what, effect, planned));
      end
      env.wait_inputs();
      if (env.header_cycle[layer] != header_at) begin
        env.fail($sformatf(
                 "stimulus: %s: header moved at %0d, planned %0d",
                 what,
                 env.header_cycle[layer],
                 header_at
                 ));
      end
      if (run_write) check_value({what, ": cycle of the loader beat"}, taken, header_at);

      // The model against the specification: headers and loader beats of the write's cycle
      // see the new run bit, the dead-layer rule and the snapshot the old registers
      dead_header = 0;
      if (kind == WRITE_DEAD) dead_header = (offset > 0 ? new_value : old_value) >> layer & 1;
      check_value({what, ": dead header in the model"},
                  env.model.layer_counter[layer][LC_DEAD_HEADER] - dead_before, dead_header);
      opened = opened_event(ev.id, first);
      case (kind)
        WRITE_RUN_SET: expected_open = offset >= 0 ? header_at : -1;
        WRITE_RUN_CLEAR: expected_open = offset < 0 ? header_at : -1;
        default: expected_open = dead_header && !all_layers ? header_at + JOIN_LAG : header_at;
      endcase
      check_value({what, ": opening in the model"}, opened == null ? -1 : opened.t_open,
                  expected_open);
      if (opened != null && !run_write) begin
        case (kind)
          WRITE_DEAD: taken_value = 32'(opened.snap.dead);
          default:
          taken_value = variant == 0 ? 32'(opened.snap.majority) : 32'(opened.snap.input_deadline);
        endcase
        check_value({what, ": snapshot in the model"}, taken_value,
                    opened.t_open > planned ? new_value : old_value);
      end

      // The block against the model
      env.drain();
      env.check_counters();
      status_check(what, status);
      if (run_write) begin
        discard = kind == WRITE_RUN_SET ? offset >= 0 : offset < 0;
        readback_check(TARGET_PATTERN, loader_road);
        env.expect_read(REG_LOADER_STATUS, {16'(env.tables.beats_written), 15'd0, discard}, {
                        what, ": LOADER_STATUS"});
        if (discard) setting_write(REG_LOADER_STATUS, 32'd1, effect);
      end
    endtask

    // Every offset from -3 to 3 on one layer and on all six, for each direction of the dead
    // layer and for MAJORITY and INPUT_DEADLINE, in random order
    task write_sweep(int kind);
      tb_track tracks[$];
      int roads[$];
      int plan[$];
      int variants = kind == WRITE_DEAD || kind == WRITE_SETTINGS ? 2 : 1;
      start(4, 0, 0);
      random_tracks(4, tracks);
      env.load_patterns(tracks, roads, 0);
      do loader_road = env.random_road(); while (env.road_taken.exists(loader_road));
      env.road_taken[loader_road] = 1;
      measure_leads(tracks);
      for (int offset = -SWEEP_REACH; offset <= SWEEP_REACH; offset++) begin
        for (int all_layers = 0; all_layers < 2; all_layers++) begin
          for (int variant = 0; variant < variants; variant++)
          plan.push_back(((offset + SWEEP_REACH) * 2 + all_layers) * 2 + variant);
        end
      end
      plan.shuffle();
      foreach (plan[p]) begin
        write_trial(kind, plan[p] / 4 - SWEEP_REACH, plan[p] / 2 % 2, plan[p] % 2, tracks);
      end
    endtask
  endclass

endpackage
