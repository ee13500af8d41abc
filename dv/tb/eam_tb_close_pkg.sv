// Top-level tests of the input close and the trailer that waits for it.
package eam_tb_close_pkg;
  import eam_tb_pkg::*;
  import eam_tb_model_pkg::*;
  import eam_tb_env_pkg::*;
  import eam_tb_tests_pkg::*;
  import eam_tb_edge_pkg::*;

  class tb_close_tests extends tb_edge_tests;
    localparam int STATUS_INPUT_DEADLINE = 200;
    localparam int STATUS_GAP = 300;
    localparam int STATUS_STEPS = 6;  // output latency the input deadline plus 1 to 6
    localparam int ROUND_EVENTS = 40;
    localparam int ROUNDS = 3;
    localparam int EXTRA_ROUNDS = 8;
    localparam int ROUND_CYCLES = 400;  // watchdog allowance per event
    localparam int GAP_MIN = 40;
    localparam int GAP_MAX = 200;
    localparam int ENC_CHOICES[3] = '{20, 40, 60};
    localparam int LATENCY_OVER_ENC = 40;
    localparam int LATENCY_TOP = 200;
    localparam int DEFAULT_PERCENT = 20;
    localparam int HELD_PERCENT = 25;
    localparam int WHOLE_PERCENT = 30;  // events on six prompt layers, which find their roads
    localparam int CRC_REACH = 8;  // CRC beats from D - 8 to D + 8
    localparam int CASE_CYCLES = 8;  // CRC beats 1 to 8 cycles before the close
    localparam int ENC_REACH = 6;  // headers from the encoder deadline - 6 to + 6
    localparam int DEFAULT_JOIN_FIRST = 100;  // late headers of an event with the defaults
    localparam int DEFAULT_JOIN_LAST = 230;
    localparam int MAX_STUBS = 3;
    localparam int BUSY_LIMIT = SLOTS - 2;  // busy events before the next is queued
    localparam int PLAN_LEAD = 4;

    typedef enum int {
      ROLE_PROMPT,
      ROLE_ENC_JOIN,
      ROLE_DUE_JOIN,
      ROLE_NO_TRAILER,
      ROLE_SILENT,
      ROLE_HELD_JOIN
    } role_e;

    // Random stream state
    longint layer_free[LAYERS];  // first cycle after the beats queued on each layer
    int patterns_loaded;
    longint last_open;
    longint last_due;
    longint last_close;  // latest close the previous event can have, unless it is held itself
    bit last_plain;  // the previous event had short settings and was not held
    int role_count[ROLE_HELD_JOIN+1];
    int crc_before[CASE_CYCLES+1];  // trailers with a layer's CRC beat d cycles before the close
    int held_after_crc;  // held trailers closed by a CRC beat the cycle before they could leave
    int close_count[CLOSE_TRAILER+1];
    int counted_serial;

    function new(tb_env env);
      super.new(env);
      counted_serial = -1;
    endfunction

    task run(string name);
      case (name)
        "top_edge_deadline_status": deadline_status();
        "top_edge_close_random": close_random();
        default: begin
          super.run(name);
          return;
        end
      endcase
      env.finish();
    endtask

    // ------------------------------------------------------------------------
    // HELPERS
    // ------------------------------------------------------------------------
    task load_strip_patterns();
      logic [127:0] beats[$];
      for (int p = 0; p < CUT_PATTERNS; p++) begin
        int road;
        do road = env.random_road(); while (env.road_taken.exists(road));
        env.road_taken[road] = 1;
        beats.push_back(pattern_beat(road, strip_words(CUT_BASE_SS + 6 * p), 1'b1));
      end
      env.load(beats);
      patterns_loaded = CUT_PATTERNS;
    endtask

    function longint latest(longint a, longint b);
      return a > b ? a : b;
    endfunction

    // One frame on a layer at fixed cycles of the port: the header, the stubs right after it,
    // and the count and CRC beats at crc - 1 and crc. A frame that loses its trailer sends the
    // count beat after the stubs (loss 1) or stops after them (loss 2).
    function void queue_frame(int layer, logic [15:0] id, logic [31:0] stubs[$], longint header,
                              longint crc, int loss);
      link_beat_t beat;
      logic [31:0] check = CRC_INIT;
      logic [31:0] word = {16'($urandom), id};
      longint cycle = header - QUEUE_LEAD;
      crc -= QUEUE_LEAD;
      beat.last  = 1'b0;
      beat.kind  = BEAT_HEADER;
      beat.data  = word;
      beat.cycle = cycle++;
      env.stub_queue[layer].push_back(beat);
      check = crc_update(check, word);
      foreach (stubs[i]) begin
        beat.kind  = BEAT_STUB;
        beat.data  = stubs[i];
        beat.cycle = cycle++;
        env.stub_queue[layer].push_back(beat);
        check = crc_update(check, stubs[i]);
      end
      if (loss < 2) begin
        word = {16'($urandom), 16'(stubs.size())};
        beat.kind = BEAT_COUNT;
        beat.data = word;
        beat.cycle = loss == 0 ? crc - 1 : cycle;
        env.stub_queue[layer].push_back(beat);
        check = crc_update(check, word);
        cycle = beat.cycle + 1;
      end
      if (loss == 0) begin
        beat.kind  = BEAT_CRC;
        beat.data  = crc_final(check);
        beat.last  = 1'b1;
        beat.cycle = crc;
        env.stub_queue[layer].push_back(beat);
        cycle = crc + 1;
      end
      layer_free[layer] = cycle + QUEUE_LEAD;
    endfunction

    // ------------------------------------------------------------------------
    // INPUT DEADLINE BEFORE THE DUE CYCLE
    // ------------------------------------------------------------------------
    // Event E opens on six layers at INPUT_DEADLINE 200 and output latency 201 to 206. Layers 0
    // to 4 send one stub and their trailers, layer 5 its header and a stub and no trailer, so
    // the input deadline closes the input and the trailer waits CLOSE_LAG cycles from it.
    task deadline_status();
      longint open = -1;
      logic [31:0] deadline_before;
      logic [31:0] missing_before;
      logic [31:0] value;
      int none[$];
      start(4, 0, 0);
      load_plan_modules();
      load_strip_patterns();
      env.axil_write(REG_MAJORITY, 32'd5);
      env.axil_write(REG_DUP_THRESHOLD, 32'd0);
      env.axil_write(REG_ENC_DEADLINE, 32'(ENC_CUT));
      env.axil_write(REG_INPUT_DEADLINE, 32'(STATUS_INPUT_DEADLINE));
      env.set_run(1);
      env.loose_stages = 1;
      read_counter(REG_EVENT_COUNTERS + 12'(4 * EC_INPUT_DEADLINE), deadline_before);
      read_counter(REG_LAYER_COUNTERS + 12'(5) * REG_LAYER_STRIDE + 12'(4 * LC_MISSING_TRAILER),
                   missing_before);
      for (int step = 1; step <= STATUS_STEPS; step++) begin
        string what = $sformatf("output latency %0d", STATUS_INPUT_DEADLINE + step);
        int serial;
        tb_event ev;
        ref_event seen;
        longint close;
        longint expected;
        env.axil_write(REG_OUT_LATENCY, 32'(STATUS_INPUT_DEADLINE + step));
        serial = env.model.serial;
        ev = strip_event(CUT_BASE_SS, none, 0);
        open = open < 0 ? env.now + LEAD_IN : open + STATUS_GAP;
        check_value({what, ": stimulus, opening in the future"}, open > env.now + 2, 1);
        ev.layer[5].trailer_loss = 2;
        env.send(ev, open);
        env.drain();

        seen = event_of(serial);
        check_value({what, ": stimulus, events opened"}, env.model.serial - serial, 1);
        if (seen == null) continue;
        check_value({what, ": stimulus, opening"}, seen.t_open, open + QUEUE_LEAD);
        close = seen.t_open + STATUS_INPUT_DEADLINE;
        expected = latest(seen.due(), close + CLOSE_LAG);
        check_value({what, ": input closed by the deadline"}, seen.t_close, close);
        check_value({what, ": close kind"}, seen.close_kind, CLOSE_DEADLINE);
        check_value({what, ": trailer cycle"}, seen.presented, expected);
        check_value({what, ": late bit"}, seen.seen_trailer[48+ST_LATE], expected > seen.due());
        check_value({what, ": input deadline bit"}, seen.seen_trailer[48+ST_INPUT_DEADLINE], 1);
        check_value({what, ": invalid layers"}, seen.seen_trailer[47:42], 6'b100000);

        // Counters read once the block is idle, as the specification gives no cycle in which
        // a read samples them
        read_counter(REG_EVENT_COUNTERS + 12'(4 * EC_INPUT_DEADLINE), value);
        check_value({what, ": events closed by the input deadline"}, value - deadline_before, 1);
        deadline_before = value;
        read_counter(REG_LAYER_COUNTERS + 12'(5) * REG_LAYER_STRIDE + 12'(4 * LC_MISSING_TRAILER),
                     value);
        check_value({what, ": missing trailers on layer 5"}, value - missing_before, 1);
        missing_before = value;
      end
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // RANDOM CLOSES AROUND THE DEADLINES
    // ------------------------------------------------------------------------
    // Stubs of one to two strip patterns on each layer that sends a frame
    function void event_stubs(int patterns[$], int layer, ref logic [31:0] stubs[$]);
      int extra = $urandom % 2;
      stubs.delete();
      foreach (patterns[i]) begin
        stubs.push_back(
            stub_word(
            plan_module[layer], CUT_BASE_SS + 6 * patterns[i] + layer, stubs.size(), $urandom % 32
            ));
      end
      if (stubs.size() + extra > MAX_STUBS) extra = 0;
      for (int i = 0; i < extra; i++) begin
        stubs.push_back(stub_word(plan_module[layer], IDLE_BASE_SS + layer, 16 + i, $urandom % 32));
      end
      stubs.shuffle();
    endfunction

    function role_e draw_role(bit defaults);
      int pick = $urandom % 100;
      if (pick < 25) return ROLE_PROMPT;
      if (pick < 40) return ROLE_ENC_JOIN;
      if (pick < 80 && !defaults) return ROLE_DUE_JOIN;
      if (pick < 92) return ROLE_NO_TRAILER;
      return ROLE_SILENT;
    endfunction

    // Plans and queues one event that opens at open on layer 0. Each other layer takes a role,
    // prompt in a whole event, and a held event's last layer ends its frame at crc_held, when
    // the previous trailer is let go. Returns the latest close the event can have unless the
    // previous one holds it.
    function longint queue_random_event(logic [15:0] id, longint open, int enc, int latency,
                                        bit defaults, bit whole, longint crc_held);
      longint due = open + latency;
      longint close = open;
      int patterns[$];
      bit open_at_due = 0;
      patterns.push_back($urandom % patterns_loaded);
      if ($urandom % 2) patterns.push_back($urandom % patterns_loaded);
      for (int layer = 0; layer < LAYERS; layer++) begin
        logic [31:0] stubs[$];
        role_e role = layer == 0 || whole ? ROLE_PROMPT : draw_role(defaults);
        longint header;
        longint crc;
        int loss = 0;
        if (crc_held >= 0 && (role == ROLE_NO_TRAILER || role == ROLE_SILENT
                              || role == ROLE_DUE_JOIN)) begin
          role = ROLE_ENC_JOIN;
        end
        if (crc_held >= 0 && layer == LAYERS - 1) role = ROLE_HELD_JOIN;
        event_stubs(patterns, layer, stubs);
        case (role)
          ROLE_PROMPT, ROLE_NO_TRAILER: begin
            header = open + (layer == 0 ? 0 : $urandom % 4);
            if (role == ROLE_NO_TRAILER) begin
              loss = 1 + $urandom % 2;
              if ($urandom % 2) begin
                header = defaults ? open + DEFAULT_JOIN_FIRST
                    + $urandom % (DEFAULT_JOIN_LAST - DEFAULT_JOIN_FIRST + 1)
                    : open + enc - ENC_REACH + $urandom % (2 * ENC_REACH + 1);
              end
            end
            crc = header + stubs.size() + 2;
          end
          ROLE_ENC_JOIN: begin
            header = defaults ? open + DEFAULT_JOIN_FIRST
                + $urandom % (DEFAULT_JOIN_LAST - DEFAULT_JOIN_FIRST + 1)
                : open + enc - ENC_REACH + $urandom % (2 * ENC_REACH + 1);
            crc = header + stubs.size() + 2;
          end
          ROLE_DUE_JOIN: begin
            longint last_header = due - 1 - $urandom % 4;
            crc = due - CRC_REACH + $urandom % (2 * CRC_REACH + 1);
            header = crc - stubs.size() - 2;
            if (header > last_header) header = last_header;
          end
          ROLE_HELD_JOIN: begin
            crc = crc_held;
            header = crc - stubs.size() - 2;
          end
          default: begin
            header = -1;
            crc = -1;
          end
        endcase

        // A layer still busy with an earlier frame stays silent
        if (role != ROLE_SILENT && (header < open || header < layer_free[layer])) begin
          if (layer == 0 || role == ROLE_HELD_JOIN) begin
            env.fail($sformatf(
                     "stimulus: layer %0d busy until %0d, frame planned at %0d",
                     layer,
                     layer_free[layer],
                     header
                     ));
          end
          role = ROLE_SILENT;
        end
        role_count[role]++;
        if (role == ROLE_SILENT) begin
          open_at_due = 1;
          continue;
        end
        queue_frame(layer, id, stubs, header, crc, loss);
        if (loss > 0 || crc >= due) open_at_due = 1;
        else if (crc > close) close = crc;
      end
      if (defaults) return latest(close, open + int'(reset_regs(env.banks).input_deadline));
      return open_at_due ? latest(close, due) : close;
    endfunction

    // Trailers of the events taken so far, sorted into the cases of the test
    function void count_cases();
      ref_event previous = null;
      foreach (env.model.all_events[i]) begin
        ref_event ev = env.model.all_events[i];
        if (ev.taken < 0) break;
        if (ev.serial > counted_serial) begin
          bit lead_seen[CASE_CYCLES+1] = '{default: 0};
          counted_serial = ev.serial;
          close_count[ev.close_kind]++;
          for (int layer = 0; layer < LAYERS; layer++) begin
            longint lead = ev.t_close - ev.crc_cycle[layer];
            if (ev.crc_cycle[layer] >= 0 && lead <= CASE_CYCLES) lead_seen[lead] = 1;
          end
          foreach (lead_seen[lead]) crc_before[lead] += lead_seen[lead];
          if (previous != null && ev.unsettled == previous.taken + 1 && ev.unsettled > ev.due()
              && ev.close_kind == CLOSE_LAYERS && ev.t_close == ev.unsettled - 1) begin
            held_after_crc++;
          end
          check_random_bits(ev);
        end
        previous = ev;
      end
    endfunction

    // Bits that follow from the deadlines alone: an input that closes past the encoder
    // deadline leaves no roads, and a trailer presented before the comb and dup deadlines
    // carries neither bit but for the output cut. An event closed by the input deadline is left
    // out of the second check, because the reserves may bring its deadlines forward.
    function void check_random_bits(ref_event ev);
      logic [63:0] trailer = ev.seen_trailer;
      string what = ev.name();
      if (ev.t_close > ev.t_open + longint'(ev.snap.enc_deadline)) begin
        check_value({what, ": encoder deadline bit, input closed after the deadline"},
                    trailer[48+ST_ENC_DEADLINE], 1);
        check_value({what, ": roads, input closed after the encoder deadline"}, trailer[31:23], 0);
      end
      if (ev.close_kind == CLOSE_DEADLINE) return;
      if (ev.presented < ev.t_open + longint'(ev.snap.comb_deadline)) begin
        check_value({what, ": comb deadline bit before the deadline"}, trailer[48+ST_COMB_DEADLINE],
                    0);
      end
      if (ev.presented < ev.t_open + longint'(ev.snap.dup_deadline)) begin
        check_value({what, ": bit 13 before the dup deadline"}, trailer[48+ST_DUP_DEADLINE],
                    ev.out_cut);
      end
    endfunction

    function bit cases_met();
      for (int lead = 1; lead <= CASE_CYCLES; lead++) if (crc_before[lead] == 0) return 0;
      return held_after_crc > 0;
    endfunction

    task write_settings(int enc, int latency, output longint effect);
      setting_write(REG_ENC_DEADLINE, 32'(enc), effect);
      setting_write(REG_OUT_LATENCY, 32'(latency), effect);
    endtask

    task random_round(int events);
      regs_t defaults = reset_regs(env.banks);
      for (int i = 0; i < events; i++) begin
        int enc;
        int latency;
        bit use_defaults = $urandom % 100 < DEFAULT_PERCENT;
        longint effect;
        longint open;
        longint crc_held = -1;
        longint due;
        int gap = GAP_MIN + $urandom % (GAP_MAX - GAP_MIN + 1);
        if (use_defaults) begin
          enc = int'(defaults.enc_deadline);
          latency = int'(defaults.out_latency);
        end else begin
          enc = ENC_CHOICES[$urandom%3];
          latency = enc + LATENCY_OVER_ENC + $urandom % (LATENCY_TOP - enc - LATENCY_OVER_ENC + 1);
        end
        while (env.model.busy.size() > BUSY_LIMIT) @(posedge env.vif.clk);
        write_settings(enc, latency, effect);
        open = latest(last_open + gap, latest(effect + 2, env.now + PLAN_LEAD));
        open = latest(open, layer_free[0]);
        due  = open + latency;

        // A held event: the previous trailer waits behind a low track ready until this event's
        // last layer ends its frame, in or after this event's due cycle
        if (!use_defaults && last_plain && $urandom % 100 < HELD_PERCENT) begin
          crc_held = latest(due, last_close + CLOSE_LAG + 1) + $urandom % 4;
          if (crc_held - MAX_STUBS - 2 < latest(open, layer_free[LAYERS-1])) crc_held = -1;
        end
        if (crc_held >= 0) env.hold_ready(last_due, crc_held - 1);
        last_close = queue_random_event(
            next_id,
            open,
            enc,
            latency,
            use_defaults,
            crc_held < 0 && $urandom % 100 < WHOLE_PERCENT,
            crc_held
        );
        next_id++;
        last_plain = !use_defaults && crc_held < 0;
        last_due   = due;
        last_open  = open;
        env.wait_until(open + 1);
      end
      env.drain();
      env.check_counters();
      count_cases();
    endtask

    task close_random();
      int extra = 0;
      start(4, 0, 0);
      load_plan_modules();
      load_strip_patterns();
      env.set_run(1);
      env.loose_stages  = 1;
      env.timing_checks = 0;
      foreach (layer_free[layer]) layer_free[layer] = 0;
      last_open = env.now;
      last_plain = 0;
      env.watchdog_limit = env.now + (ROUNDS + EXTRA_ROUNDS) * ROUND_EVENTS * ROUND_CYCLES;
      for (int round = 0; round < ROUNDS; round++) random_round(ROUND_EVENTS);

      // A CRC beat in a given cycle before the close, or a held trailer whose last layer ends
      // its frame right before the trailer could leave, comes only by chance, so rounds go on
      // until every case came, up to EXTRA_ROUNDS more
      while (!cases_met() && extra < EXTRA_ROUNDS) begin
        random_round(ROUND_EVENTS);
        extra++;
      end
      $display("%0d rounds of %0d events, %0d of them after the first %0d", ROUNDS + extra,
               ROUND_EVENTS, extra, ROUNDS);
      $display(
          "layer roles: %0d prompt, %0d around the encoder deadline, %0d around the due cycle, %0d without trailer, %0d silent, %0d ending a held event",
          role_count[ROLE_PROMPT], role_count[ROLE_ENC_JOIN], role_count[ROLE_DUE_JOIN],
          role_count[ROLE_NO_TRAILER], role_count[ROLE_SILENT], role_count[ROLE_HELD_JOIN]);
      $display(
          "inputs closed: %0d by their last layer, %0d by the input deadline, %0d by a flush, %0d by the trailer",
          close_count[CLOSE_LAYERS], close_count[CLOSE_DEADLINE], close_count[CLOSE_FLUSH],
          close_count[CLOSE_TRAILER]);
      $display("%0d trailers waited for their input's close", env.trailers_after_close);
      for (int lead = 0; lead <= CASE_CYCLES; lead++) begin
        $display("trailers with a layer's CRC beat %0d cycles before the close: %0d", lead,
                 crc_before[lead]);
      end
      $display(
          "held trailers whose last layer's CRC beat came the cycle before they could leave: %0d",
          held_after_crc);
      for (int lead = 1; lead <= CASE_CYCLES; lead++) begin
        check_value($sformatf(
                    "stimulus: trailers with a layer's CRC beat %0d cycles before the close", lead),
                    crc_before[lead] > 0, 1);
      end
      check_value("stimulus: held trailers after their last layer's CRC beat", held_after_crc > 0,
                  1);
      check_value("stimulus: inputs closed by the trailer", close_count[CLOSE_TRAILER] > 0, 1);
    endtask
  endclass

endpackage
