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

  typedef enum int {
    EFFECT_RIGHT,
    EFFECT_CRC,
    EFFECT_COUNT,
    EFFECT_BAD_BEAT,
    EFFECT_HEADER,
    EFFECT_OVERLONG,
    EFFECT_OVERFLOW,
    EFFECT_SS_CAP,
    EFFECT_FLUSH
  } effect_e;

  typedef enum int {
    CLOSE_AT_DUE,  // the trailer closes the open input in its due cycle
    CLOSE_AT_DEADLINE,
    CLOSE_BY_TRAILER  // the CRC beat of the last layer
  } close_point_e;

  typedef enum int {
    PLACE_FRAME,    // the effect's beat inside the layer's frame
    PLACE_OUTSIDE,  // after the layer's frame has ended
    PLACE_NONE
  } place_e;

  localparam int EFFECTS = 9;
  localparam int CLOSES = 3;
  localparam int MISS_CLOSE = 0;  // input closed away from the planned cycle
  localparam int MISS_RULE = 1;  // trailer sooner than the close lag after the close
  localparam int MISS_FIELDS = 2;

  typedef struct {
    effect_e effect;
    close_point_e close;
    int offset;
    place_e place;
    int layer;
    int serial;  // of the event whose close the trial places
    longint open;
    longint close_at;
    longint effect_at;
    longint free_at;  // first cycle of the next trial
  } trial_t;

  class tb_close_field_tests extends tb_edge_tests;
    localparam int REACH_BEFORE = CLOSE_LAG + 3;
    localparam int REACH_AFTER = 2;
    localparam int HOLDER = LAYERS - 1;
    localparam int GAP = 6;  // idle cycles before a group's first trial
    localparam int MISS_PRINTS = 3;  // of each check and group
    localparam int ENC_CUT = 2;
    localparam int LONG_INPUT = 1000;
    localparam int LONG_STAGE = 1000;
    localparam int DEADLINE_LEAD = 3;  // input deadline below the output latency
    localparam int TRAILER_LEAD = 2;  // last CRC beat before the due cycle
    localparam int SHORT_LATENCY = 72;  // past dup's end of an event cut at ENC_CUT
    localparam int OVERLONG_LATENCY = 156;
    localparam int QUIET_SS = 600;
    localparam int STORE_SS = 700;  // 16 superstrips of eight stubs each
    localparam int CAP_SS = 800;
    localparam int PER_SS = 8;

    // Broadcast overflow: event B holds the broadcast, three fillers queue 384 stubs on the
    // layer, and the 121st stub of event E is stored while 504 are queued
    localparam int QUEUE_LIMIT = 504;
    localparam int FILLERS = 3;
    localparam int FILLER_FRAME = MAX_STUBS + 3;
    localparam int FILLER_START = 40;  // first filler after B, room for three writes
    localparam int QUEUE_OPEN = FILLER_START + FILLERS * FILLER_FRAME;  // E after B
    localparam int QUEUE_LATENCY = 170;
    localparam int QUEUE_STUBS = QUEUE_LIMIT - FILLERS * MAX_STUBS + 1;
    localparam int BLOCK_INPUT = QUEUE_OPEN + QUEUE_LATENCY + 10;
    localparam int BLOCK_LATENCY = BLOCK_INPUT + 30;
    localparam int QUEUE_SETUP = 30;  // B's registers, written before it opens
    localparam int QUEUE_SPACING = 60;  // E's close to the next B

    int move_lag;  // a beat queued for cycle c moves in c + move_lag
    int write_lag;  // a setting write started in cycle c takes effect in c + write_lag
    int runs[EFFECTS][CLOSES][3];  // by placement
    int misses[EFFECTS][CLOSES][3];
    string missed_at[EFFECTS][CLOSES][3];  // offsets
    int overflow_expected[LAYERS];

    logic [31:0] frame_crc[LAYERS];
    int frame_stubs[LAYERS];

    function new(tb_env env);
      super.new(env);
    endfunction

    task run(string name);
      case (name)
        "top_edge_close_fields": fields_sweep();
        default: begin
          super.run(name);
          return;
        end
      endcase
      env.finish();
    endtask

    // ------------------------------------------------------------------------
    // BEATS
    // ------------------------------------------------------------------------
    function void put(int layer, logic [1:0] kind, logic [31:0] data, bit last, longint cycle);
      link_beat_t beat;
      beat.kind  = kind;
      beat.data  = data;
      beat.last  = last;
      beat.cycle = cycle - move_lag;
      env.stub_queue[layer].push_back(beat);
    endfunction

    function void open_frame(int layer, logic [15:0] id, longint cycle);
      logic [31:0] header = {16'($urandom), id};
      put(layer, BEAT_HEADER, header, 1'b0, cycle);
      frame_crc[layer]   = crc_update(CRC_INIT, header);
      frame_stubs[layer] = 0;
    endfunction

    function void frame_stub(int layer, logic [31:0] word, longint cycle);
      put(layer, BEAT_STUB, word, 1'b0, cycle);
      frame_crc[layer] = crc_update(frame_crc[layer], word);
      frame_stubs[layer]++;
    endfunction

    function void frame_count(int layer, longint cycle, bit wrong = 0);
      logic [31:0] count = {16'($urandom), 16'(frame_stubs[layer] + wrong)};
      put(layer, BEAT_COUNT, count, 1'b0, cycle);
      frame_crc[layer] = crc_update(frame_crc[layer], count);
    endfunction

    function void frame_crc_beat(int layer, longint cycle, bit wrong = 0);
      put(layer, BEAT_CRC, crc_final(frame_crc[layer]) ^ (wrong ? 32'h0000_0100 : 32'h0), 1'b1,
          cycle);
    endfunction

    function logic [31:0] word(int layer, int ss, int z);
      return stub_word(plan_module[layer], ss, z, $urandom % 32);
    endfunction

    // Header, one stub, count and CRC in four cycles
    function void quiet_frame(int layer, logic [15:0] id, longint open);
      open_frame(layer, id, open);
      frame_stub(layer, word(layer, QUIET_SS + layer, $urandom % 32), open + 1);
      frame_count(layer, open + 2);
      frame_crc_beat(layer, open + 3);
    endfunction

    function void empty_frame(int layer, logic [15:0] id, longint open);
      open_frame(layer, id, open);
      frame_count(layer, open + 1);
      frame_crc_beat(layer, open + 2);
    endfunction

    // Stubs in distinct words, at most eight in a superstrip
    function void stored_stubs(int layer, int count, longint first);
      for (int i = 0; i < count; i++)
      frame_stub(layer, word(layer, STORE_SS + i / PER_SS, i % PER_SS), first + i);
    endfunction

    // ------------------------------------------------------------------------
    // PLAN
    // ------------------------------------------------------------------------
    function int latency_of(effect_e effect);
      return effect == EFFECT_OVERLONG ? OVERLONG_LATENCY
          : effect == EFFECT_OVERFLOW ? QUEUE_LATENCY : SHORT_LATENCY;
    endfunction

    function int close_time(close_point_e close, int latency);
      case (close)
        CLOSE_AT_DUE: return latency;
        CLOSE_AT_DEADLINE: return latency - DEADLINE_LEAD;
        default: return latency - TRAILER_LEAD;
      endcase
    endfunction

    // Beats of the effect's layer after the effect's beat, up to its CRC beat
    function int tail(effect_e effect);
      case (effect)
        EFFECT_BAD_BEAT: return 1;
        EFFECT_OVERLONG, EFFECT_OVERFLOW, EFFECT_SS_CAP: return 2;
        default: return 0;
      endcase
    endfunction

    // Where the effect's beat goes. With the close by the last layer's CRC beat, the effect's
    // layer must leave by then, so a beat whose frame would end after the close stands after the
    // frame instead, and one too close before it has no place. The broadcast overflow has no
    // place with the close at the due cycle: the 505th queued stub needs three events still
    // unmatched behind an event that holds the broadcast, and each of those trailers leaves
    // after its own match and before the trailer whose cycle would close the input.
    function place_e placement(effect_e effect, close_point_e close, int offset);
      if (effect == EFFECT_FLUSH) return PLACE_FRAME;
      if (effect == EFFECT_OVERFLOW && close == CLOSE_AT_DUE) return PLACE_NONE;
      if (close != CLOSE_BY_TRAILER) return PLACE_FRAME;
      if (offset + tail(effect) <= 0) return PLACE_FRAME;
      if (offset > 0) return PLACE_OUTSIDE;
      return PLACE_NONE;
    endfunction

    // The effect's beat belongs to the event. Beats other than headers in the close cycle do,
    // headers come after the close of their cycle.
    function bit effect_in(effect_e effect, close_point_e close, int offset, place_e place);
      if (place != PLACE_FRAME) return 0;
      if (effect == EFFECT_HEADER && close != CLOSE_BY_TRAILER) return offset < 0;
      return offset <= 0;
    endfunction

    // ------------------------------------------------------------------------
    // EXPECTED BY THE SPECIFICATION
    // ------------------------------------------------------------------------
    // The effect layer's invalid bit and the status bits that the effect sets or that the close
    // sets, from the interface specification alone. A layer closed by the input deadline or by
    // the trailer leaves without its trailer and so sets no link error, whatever bad beats it had.
    function void expect_fields(effect_e effect, close_point_e close, int offset, place_e place,
                                int layer, output logic [5:0] mask, output logic [5:0] mask_care,
                                output logic [15:0] status, output logic [15:0] status_care);
      bit in = effect_in(effect, close, offset, place);
      bit left = place == PLACE_OUTSIDE;  // the layer left by a right trailer before the beat
      bit invalid;
      mask = '0;
      status = '0;
      mask_care = '1;
      status_care = '0;
      status_care[ST_FLUSHED] = 1;
      if (effect == EFFECT_FLUSH) begin
        mask_care = '0;
        return;
      end
      status_care[ST_ID_JUMP] = 1;
      status_care[ST_ID_MISMATCH] = 1;
      status_care[ST_INPUT_DEADLINE] = 1;
      status_care[ST_OVERLONG] = 1;
      status_care[ST_SS_CAP] = 1;
      status_care[ST_FIFO_OVERFLOW] = 1;
      status_care[ST_LINK_ERROR] = 1;
      case (effect)
        EFFECT_RIGHT: invalid = !in && !left;
        EFFECT_OVERLONG, EFFECT_SS_CAP: invalid = !left && offset + tail(effect) > 0;
        default: invalid = in || !left;
      endcase
      mask[layer] = invalid;
      status[ST_INPUT_DEADLINE] = close == CLOSE_AT_DEADLINE;
      status[ST_OVERLONG] = effect == EFFECT_OVERLONG && in;
      status[ST_SS_CAP] = effect == EFFECT_SS_CAP && in;
      status[ST_FIFO_OVERFLOW] = effect == EFFECT_OVERFLOW && in;
      case (effect)
        EFFECT_CRC, EFFECT_COUNT, EFFECT_HEADER: status[ST_LINK_ERROR] = in;
        EFFECT_BAD_BEAT: status[ST_LINK_ERROR] = in && offset < 0;
        default: ;
      endcase

      // The holder stays inside up to the close or leaves by the close's CRC beat. In the
      // overflow's E it is silent, awaited up to the input deadline or dead.
      if (effect == EFFECT_OVERFLOW) mask[HOLDER] = close == CLOSE_AT_DEADLINE;
      else mask[HOLDER] = close != CLOSE_BY_TRAILER;
    endfunction

    // A flush before the close, or in its cycle at the due cycle or the input deadline, closes
    // the input itself
    function close_e close_kind(trial_t trial);
      if (trial.effect == EFFECT_FLUSH && (trial.offset < 0
          || (trial.offset == 0 && trial.close != CLOSE_BY_TRAILER)))
        return CLOSE_FLUSH;
      case (trial.close)
        CLOSE_AT_DUE: return CLOSE_TRAILER;
        CLOSE_AT_DEADLINE: return CLOSE_DEADLINE;
        default: return CLOSE_LAYERS;
      endcase
    endfunction

    function void miss(trial_t trial, int kind, string text);
      missed_at[trial.effect][trial.close][kind] = {
        missed_at[trial.effect][trial.close][kind], $sformatf(" %0d", trial.offset)
      };
      if (misses[trial.effect][trial.close][kind]++ < MISS_PRINTS)
        $display("%0d: close check: %s", env.now, text);
    endfunction

    // The trailer against the specification, and its cycle against the close
    function void check_trial(trial_t trial);
      ref_event ev = event_of(trial.serial);
      logic [5:0] mask;
      logic [5:0] mask_care;
      logic [15:0] status;
      logic [15:0] status_care;
      logic [63:0] seen;
      string what;
      env.compared++;
      if (ev == null) begin
        env.fail($sformatf("stimulus: event %0d of a trial never opened", trial.serial));
        return;
      end
      what = $sformatf(
          "%s, %s, offset %0d, layer %0d (%s)",
          trial.effect.name(),
          trial.close.name(),
          trial.offset,
          trial.layer,
          ev.name()
      );
      if (ev.taken < 0) begin
        env.fail({what, ": no trailer"});
        return;
      end
      seen = ev.seen_trailer;
      check_value({what, ": stimulus, opening"}, ev.t_open, trial.open);
      if (ev.t_close != trial.close_at || ev.close_kind != close_kind(trial)) begin
        miss(trial, MISS_CLOSE, $sformatf(
             "%s: input closed at %0d by %s, planned %0d by %s",
             what,
             ev.t_close,
             ev.close_kind.name(),
             trial.close_at,
             close_kind(
                 trial
             ).name()
             ));
      end

      expect_fields(trial.effect, trial.close, trial.offset, trial.place, trial.layer, mask,
                    mask_care, status, status_care);
      if (trial.effect == EFFECT_FLUSH) status[ST_FLUSHED] = trial.effect_at < ev.presented;
      if (((seen[47:42] ^ mask) & mask_care) != '0 || ((seen[63:48] ^ status) & status_care) != '0)
      begin
        miss(trial, MISS_FIELDS, $sformatf(
             "%s: invalid %b status %b, expected invalid %b (care %b) status %b (care %b)",
             what,
             seen[47:42],
             seen[63:48],
             mask,
             mask_care,
             status,
             status_care
             ));
      end
      if (trial.effect == EFFECT_FLUSH && seen[22:16] != 0)
        miss(trial, MISS_FIELDS, $sformatf("%s: %0d tracks in a flushed trailer", what, seen[22:16]
             ));
      if (ev.presented < ev.t_close + CLOSE_LAG) begin
        miss(trial, MISS_RULE, $sformatf(
             "%s: trailer at %0d, input closed at %0d", what, ev.presented, ev.t_close));
      end
    endfunction

    // ------------------------------------------------------------------------
    // TRIALS
    // ------------------------------------------------------------------------
    // The effect's layer, with the effect's beat in cycle at
    function void effect_frame(effect_e effect, place_e place, int layer, logic [15:0] id,
                               longint open, longint at);
      if (effect == EFFECT_FLUSH) begin
        quiet_frame(layer, id, open);
        return;
      end
      if (place == PLACE_OUTSIDE) begin
        open_frame(layer, id, open);
        case (effect)
          EFFECT_OVERLONG: stored_stubs(layer, MAX_STUBS, open + 1);
          EFFECT_SS_CAP:
          for (int z = 0; z < SS_CAP; z++) frame_stub(layer, word(layer, CAP_SS, z), open + 1 + z);
          default: frame_stub(layer, word(layer, QUIET_SS + layer, 0), open + 1);
        endcase
        frame_count(layer, open + frame_stubs[layer] + 1);
        frame_crc_beat(layer, open + frame_stubs[layer] + 2);
        case (effect)
          EFFECT_RIGHT, EFFECT_CRC, EFFECT_COUNT: put(layer, BEAT_CRC, $urandom, 1'b1, at);
          EFFECT_HEADER: put(layer, BEAT_HEADER, {16'($urandom), id - 16'd1}, 1'b0, at);
          EFFECT_SS_CAP: put(layer, BEAT_STUB, word(layer, CAP_SS, SS_CAP), 1'b0, at);
          default: put(layer, BEAT_STUB, word(layer, QUIET_SS + layer, 1), 1'b0, at);
        endcase
        return;
      end
      open_frame(layer, id, open);
      case (effect)
        EFFECT_RIGHT, EFFECT_CRC, EFFECT_COUNT: begin
          frame_stub(layer, word(layer, QUIET_SS + layer, 0), open + 1);
          frame_count(layer, at - 1, effect == EFFECT_COUNT);
          frame_crc_beat(layer, at, effect == EFFECT_CRC);
        end
        EFFECT_BAD_BEAT: begin
          frame_stub(layer, word(layer, QUIET_SS + layer, 0), open + 1);
          frame_count(layer, open + 2);
          put(layer, BEAT_STUB, word(layer, QUIET_SS + layer, 1), 1'b0, at);
          frame_crc_beat(layer, at + 1);
        end
        EFFECT_HEADER: begin
          frame_stub(layer, word(layer, QUIET_SS + layer, 0), open + 1);
          put(layer, BEAT_HEADER, {16'($urandom), id - 16'd1}, 1'b0, at);
        end
        EFFECT_OVERLONG: begin
          stored_stubs(layer, MAX_STUBS, open + 1);
          frame_stub(layer, word(layer, QUIET_SS + layer, 0), at);
          frame_count(layer, at + 1);
          frame_crc_beat(layer, at + 2);
        end
        default: begin
          for (int z = 0; z < SS_CAP; z++) frame_stub(layer, word(layer, CAP_SS, z), open + 1 + z);
          frame_stub(layer, word(layer, CAP_SS, SS_CAP), at);
          frame_count(layer, at + 1);
          frame_crc_beat(layer, at + 2);
        end
      endcase
    endfunction

    // Event E on all six layers from cycle open: the effect on one of layers 0 to 4, the holder
    // on layer 5, the others with a quiet frame. Returns the trial, with the first cycle in
    // which the next event may open.
    function trial_t plan_trial(effect_e effect, close_point_e close, int offset, place_e place,
                                longint open);
      trial_t trial;
      int latency = latency_of(effect);
      logic [15:0] id = next_id++;
      trial.effect = effect;
      trial.close = close;
      trial.offset = offset;
      trial.place = place;
      trial.layer = $urandom % HOLDER;
      trial.serial = -1;
      trial.open = open;
      trial.close_at = open + close_time(close, latency);
      trial.effect_at = trial.close_at + offset;
      for (int l = 0; l < HOLDER; l++) begin
        if (l == trial.layer) effect_frame(effect, place, l, id, open, trial.effect_at);
        else quiet_frame(l, id, open);
      end
      open_frame(HOLDER, id, open);
      frame_stub(HOLDER, word(HOLDER, QUIET_SS + HOLDER, 0), open + 1);
      if (close == CLOSE_BY_TRAILER) begin
        frame_count(HOLDER, trial.close_at - 1);
        frame_crc_beat(HOLDER, trial.close_at);
      end

      // The holder stays inside up to the close, and the next event's D comes after this
      // trailer, so that nothing but the close holds either trailer
      trial.free_at = trial.close_at + REACH_AFTER + tail(effect) + 1;
      if (effect == EFFECT_FLUSH && trial.effect_at < trial.close_at)
        trial.close_at = trial.effect_at;
      return trial;
    endfunction

    // The trials of a group back to back, each opening once the one before has sent its last
    // beat. A flush acts on every busy event, so each flush trial runs alone.
    task field_group(effect_e effect, close_point_e close);
      longint open = env.now + GAP + move_lag;
      int first = env.model.serial;
      trial_t planned[$];
      for (int offset = -REACH_BEFORE; offset <= REACH_AFTER; offset++) begin
        place_e place = placement(effect, close, offset);
        trial_t trial;
        if (place == PLACE_NONE) continue;
        trial = plan_trial(effect, close, offset, place, open);
        trial.serial = first + planned.size();
        if (effect == EFFECT_FLUSH) begin
          longint effect_at;
          env.wait_until(trial.effect_at - write_lag);
          setting_write(REG_CTRL, (32'd1 << CTRL_RUN) | (32'd1 << CTRL_FLUSH), effect_at);
          check_value("stimulus: cycle of the flush", effect_at, trial.effect_at);
          env.drain(GAP);
          open = env.now + GAP + move_lag;
        end else begin
          open = trial.free_at;
        end
        planned.push_back(trial);
      end
      env.drain(GAP);
      check_value("stimulus: events of the group", env.model.serial - first, planned.size());
      foreach (planned[i]) check_trial(planned[i]);
    endtask

    // B opens on layers 0 to 4 and awaits layer 5 with long deadlines, so the broadcast holds on
    // it past the close. Three fillers then send 128 stubs each on the queue layer with layer 5
    // dead, and E sends its 121st stub there at the offset from its close. The next trial's B
    // opens while this trial's events drain from the queue.
    task overflow_trial(close_point_e close, int offset, place_e place, longint start,
                        ref trial_t trial);
      int layer = $urandom % HOLDER;
      int closer;
      longint open = start + QUEUE_OPEN;
      longint close_at = open + close_time(close, QUEUE_LATENCY);
      longint at = close_at + offset;
      longint effect;
      bit in = effect_in(EFFECT_OVERFLOW, close, offset, place);
      logic [15:0] id;
      ref_event ev;

      trial.effect = EFFECT_OVERFLOW;
      trial.close = close;
      trial.offset = offset;
      trial.place = place;
      trial.layer = layer;
      trial.open = open;
      trial.close_at = close_at;
      trial.effect_at = at;
      trial.free_at = close_at + QUEUE_SPACING;
      do closer = $urandom % HOLDER; while (closer == layer);

      // B
      env.wait_until(start - QUEUE_SETUP);
      trial.serial = env.model.serial + FILLERS + 1;
      setting_write(REG_DEAD_LAYERS, 32'd0, effect);
      setting_write(REG_OUT_LATENCY, 32'(BLOCK_LATENCY), effect);
      setting_write(REG_INPUT_DEADLINE, 32'(BLOCK_INPUT), effect);
      check_value("stimulus: registers before B", effect < start, 1);
      id = next_id++;
      for (int l = 0; l < HOLDER; l++) empty_frame(l, id, start);

      // Fillers
      for (int f = 0; f < FILLERS; f++) begin
        longint filler = start + FILLER_START + f * FILLER_FRAME;
        id = next_id++;
        for (int l = 0; l < HOLDER; l++) begin
          if (l != layer) begin
            empty_frame(l, id, filler);
            continue;
          end
          open_frame(l, id, filler);
          stored_stubs(l, MAX_STUBS, filler + 1);
          frame_count(l, filler + MAX_STUBS + 1);
          frame_crc_beat(l, filler + MAX_STUBS + 2);
        end
      end

      // E
      id = next_id++;
      for (int l = 0; l < HOLDER; l++) begin
        if (l == closer && close == CLOSE_BY_TRAILER) begin
          open_frame(l, id, open);
          frame_count(l, close_at - 1);
          frame_crc_beat(l, close_at);
        end else if (l != layer) begin
          empty_frame(l, id, open);
        end
      end
      open_frame(layer, id, open);
      if (place == PLACE_OUTSIDE) begin
        stored_stubs(layer, QUEUE_STUBS - 1, open + 1);
        frame_count(layer, open + QUEUE_STUBS);
        frame_crc_beat(layer, open + QUEUE_STUBS + 1);
        put(layer, BEAT_STUB, word(layer, QUIET_SS + layer, 0), 1'b0, at);
      end else begin
        longint last = offset > 0 ? close_at - 1 : at - 1;
        stored_stubs(layer, QUEUE_STUBS - 1, last - QUEUE_STUBS + 2);
        frame_stub(layer, word(layer, QUIET_SS + layer, 0), at);
        frame_count(layer, at + 1);
        frame_crc_beat(layer, at + 2);
      end

      // Layer 5 dead for the fillers, and for E unless its input deadline closes it
      env.wait_until(start + 1);
      setting_write(REG_DEAD_LAYERS, 32'd1 << HOLDER, effect);
      setting_write(REG_OUT_LATENCY, 32'(QUEUE_LATENCY), effect);
      setting_write(REG_INPUT_DEADLINE, 32'(LONG_INPUT), effect);
      check_value("stimulus: registers before the fillers", effect < start + FILLER_START, 1);
      env.wait_until(open - FILLER_FRAME + 1);
      if (close == CLOSE_AT_DEADLINE) begin
        setting_write(REG_DEAD_LAYERS, 32'd0, effect);
        setting_write(REG_INPUT_DEADLINE, 32'(QUEUE_LATENCY - DEADLINE_LEAD), effect);
      end
      check_value("stimulus: registers before E", effect < open, 1);

      // The specification's queue, which the model does not hold: the stub stored while 504
      // are queued makes the layer invalid with bit 14
      env.wait_until(open + 1);
      ev = event_of(trial.serial);
      if (ev != null && in) begin
        ev.forced_invalid[layer] = 1;
        ev.status[ST_FIFO_OVERFLOW] = 1;
        overflow_expected[layer]++;
      end
    endtask

    task overflow_group(close_point_e close);
      longint start = env.now + QUEUE_SETUP + GAP + move_lag;
      trial_t planned[$];
      for (int offset = -REACH_BEFORE; offset <= REACH_AFTER; offset++) begin
        place_e place = placement(EFFECT_OVERFLOW, close, offset);
        trial_t trial;
        if (place == PLACE_NONE) continue;
        overflow_trial(close, offset, place, start, trial);
        planned.push_back(trial);
        start = trial.free_at;
      end
      env.drain(GAP);
      foreach (planned[i]) begin
        ref_event blocker = event_of(planned[i].serial - FILLERS - 1);
        ref_event previous = event_of(planned[i].serial - FILLERS - 2);
        check_trial(planned[i]);
        if (blocker == null) continue;
        check_value("stimulus: B's input open past E's close",
                    blocker.t_close > planned[i].close_at + REACH_AFTER, 1);

        // The previous E, last in the queue, matched before the 121st stub came
        if (i > 0 && previous != null)
          check_value("stimulus: queue empty of the trial before",
                      previous.taken < planned[i].effect_at, 1);
      end
    endtask

    // ------------------------------------------------------------------------
    // SWEEP
    // ------------------------------------------------------------------------
    task measure_lags();
      longint start;
      longint effect;
      logic [15:0] id = next_id++;
      move_lag = 0;
      start = env.now + LEAD_IN;
      for (int l = 0; l < LAYERS; l++) quiet_frame(l, id, start);
      env.drain(GAP);
      move_lag = int'(env.header_cycle[0] - start);
      start = env.now + LEAD_IN;
      env.wait_until(start);
      setting_write(REG_DUP_THRESHOLD, 32'd3, effect);
      write_lag = int'(effect - start);
      $display(
          "a beat moves %0d cycles after its queued cycle, a write takes effect %0d after its start",
          move_lag, write_lag);
    endtask

    task group_registers(effect_e effect, close_point_e close);
      int latency = latency_of(effect);
      bit queue = effect == EFFECT_OVERFLOW;
      env.axil_write(REG_DEAD_LAYERS, 32'd0);
      env.axil_write(REG_ENC_DEADLINE, queue ? LONG_STAGE : ENC_CUT);
      env.axil_write(REG_COMB_DEADLINE, queue ? LONG_STAGE : 416);
      env.axil_write(REG_DUP_DEADLINE, queue ? LONG_STAGE : 432);
      env.axil_write(REG_OUT_LATENCY, latency);
      env.axil_write(REG_INPUT_DEADLINE,
                     close == CLOSE_AT_DEADLINE ? latency - DEADLINE_LEAD : LONG_INPUT);
      env.loose_stages = !queue;
    endtask

    task check_overflow_counters();
      logic [31:0] value;
      for (int l = 0; l < LAYERS; l++) begin
        read_counter(REG_LAYER_COUNTERS + 12'(l) * REG_LAYER_STRIDE + 12'(4 * LC_OVERFLOW), value);
        check_value($sformatf("broadcast overflows of layer %0d", l), value, overflow_expected[l]);
      end
      read_counter(REG_EVENT_COUNTERS + 12'(4 * HWM_FIFO), value);
      $display("broadcast FIFO high-water mark %0d", value);
    endtask

    // One line for each check that missed in the group, printed whatever the failures before
    function void report_group(effect_e effect, close_point_e close, int trials);
      string what[3] = '{
          "inputs closed away from the planned cycle (stimulus)",
          $sformatf("trailers presented less than %0d cycles after the close", CLOSE_LAG),
          "trailers that differ from the specification in the effect's fields"
      };
      for (int kind = 0; kind < 3; kind++) begin
        string text;
        if (misses[effect][close][kind] == 0) continue;
        text = $sformatf(
            "%s, %s: %0d of %0d %s, at offsets%s",
            effect.name(),
            close.name(),
            misses[effect][close][kind],
            trials,
            what[kind],
            missed_at[effect][close][kind]
        );
        $display("group: %s", text);
        env.fail(text);
      end
    endfunction

    // +CLOSE_EFFECT=name runs that kind of effect alone
    task fields_sweep();
      string only = "";
      void'($value$plusargs("CLOSE_EFFECT=%s", only));
      start(4, 0, 0);
      load_plan_modules();
      env.set_run(1);
      env.timing_checks  = 0;
      env.watchdog_limit = 2_000_000;
      measure_lags();
      foreach (runs[e, c, p]) runs[e][c][p] = 0;
      foreach (misses[e, c, m]) begin
        misses[e][c][m] = 0;
        missed_at[e][c][m] = "";
      end
      for (int e = 0; e < EFFECTS; e++) begin
        effect_e effect = effect_e'(e);
        if (only != "" && only != effect.name()) continue;

        // Counters from zero for each kind, checked once its groups have drained
        env.axil_write(REG_CTRL, (32'd1 << CTRL_RUN) | (32'd1 << CTRL_CLEAR));
        foreach (overflow_expected[l]) overflow_expected[l] = 0;
        for (int c = 0; c < CLOSES; c++) begin
          close_point_e close = close_point_e'(c);
          bit any = 0;
          for (int offset = -REACH_BEFORE; offset <= REACH_AFTER; offset++) begin
            place_e place = placement(effect, close, offset);
            runs[e][c][place]++;
            any |= place != PLACE_NONE;
          end
          if (!any) continue;
          group_registers(effect, close);
          if (effect == EFFECT_OVERFLOW) overflow_group(close);
          else field_group(effect, close);
          report_group(effect, close, runs[e][c][PLACE_FRAME] + runs[e][c][PLACE_OUTSIDE]);
        end
        env.check_counters();
        if (effect == EFFECT_OVERFLOW) check_overflow_counters();
      end

      $display("offsets from %0d to %0d: run in the frame, after the frame, without a place",
               -REACH_BEFORE, REACH_AFTER);
      for (int e = 0; e < EFFECTS; e++) begin
        for (int c = 0; c < CLOSES; c++) begin
          effect_e effect = effect_e'(e);
          close_point_e close = close_point_e'(c);
          $display("  %s %s: %0d %0d %0d", effect.name(), close.name(), runs[e][c][PLACE_FRAME],
                   runs[e][c][PLACE_OUTSIDE], runs[e][c][PLACE_NONE]);
        end
      end
    endtask
  endclass

endpackage
