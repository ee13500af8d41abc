// Top-level sweep of the trailer's fields around the close of an event's input.
package eam_tb_close_pkg;
  import eam_tb_pkg::*;
  import eam_tb_model_pkg::*;
  import eam_tb_env_pkg::*;
  import eam_tb_tests_pkg::*;
  import eam_tb_edge_pkg::*;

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
  } close_e;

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
    close_e close;
    int offset;
    place_e place;
    int layer;
    int serial;  // of the event whose close the trial places
    longint open;
    longint close_at;
    longint effect_at;
    longint free_at;  // first cycle of the next trial
  } trial_t;

  class tb_close_tests extends tb_edge_tests;
    localparam int CLOSE_LAG = 18;  // cycles from the input's close to the trailer, at least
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

    function int close_time(close_e close, int latency);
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
    function place_e placement(effect_e effect, close_e close, int offset);
      if (effect == EFFECT_FLUSH) return PLACE_FRAME;
      if (effect == EFFECT_OVERFLOW && close == CLOSE_AT_DUE) return PLACE_NONE;
      if (close != CLOSE_BY_TRAILER) return PLACE_FRAME;
      if (offset + tail(effect) <= 0) return PLACE_FRAME;
      if (offset > 0) return PLACE_OUTSIDE;
      return PLACE_NONE;
    endfunction

    // The effect's beat belongs to the event. Beats other than headers in the close cycle do,
    // headers come after the close of their cycle.
    function bit effect_in(effect_e effect, close_e close, int offset, place_e place);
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
    function void expect_fields(effect_e effect, close_e close, int offset, place_e place,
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
      if (ev.t_close != trial.close_at) begin
        miss(trial, MISS_CLOSE, $sformatf(
             "%s: input closed at %0d, planned %0d", what, ev.t_close, trial.close_at));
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
    function trial_t plan_trial(effect_e effect, close_e close, int offset, place_e place,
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
    task field_group(effect_e effect, close_e close);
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
    task overflow_trial(close_e close, int offset, place_e place, longint start, ref trial_t trial);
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

    task overflow_group(close_e close);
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

    task group_registers(effect_e effect, close_e close);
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
    function void report_group(effect_e effect, close_e close, int trials);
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
          close_e close = close_e'(c);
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
          close_e  close = close_e'(c);
          $display("  %s %s: %0d %0d %0d", effect.name(), close.name(), runs[e][c][PLACE_FRAME],
                   runs[e][c][PLACE_OUTSIDE], runs[e][c][PLACE_NONE]);
        end
      end
    endtask
  endclass

endpackage
