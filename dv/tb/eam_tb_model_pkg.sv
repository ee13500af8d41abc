// Transaction-level reference model of the block, from the interface specification.
package eam_tb_model_pkg;
  import eam_tb_pkg::*;

  typedef enum int {
    LAYER_OUTSIDE,
    LAYER_INSIDE,
    LAYER_DROPPING,
    LAYER_ABORTED
  } layer_mode_e;

  typedef enum int {
    RULE_DEAD,
    RULE_DUPLICATE,
    RULE_LEAVE,
    RULE_JOIN,
    RULE_RESTORE,
    RULE_STALE,
    RULE_NEXT,
    RULE_CORRUPTED,
    RULE_JUMP,
    RULE_REFUSED
  } rule_e;

  // Rated stream for the usage counts: openings at least this far apart, and every input closed
  // within the close bound of its opening
  localparam int RATED_GAP = 144;
  localparam int RATED_CLOSE = 137;
  localparam int COUNTS_SETTLED = 140;  // cycles without a busy slot after which no count waits

  // A trailer is presented no sooner than this many cycles after its event's input closes
  localparam int CLOSE_LAG = 18;

  // How an event's input closed
  typedef enum int {
    CLOSE_LAYERS,    // the last live layer left or was skipped
    CLOSE_DEADLINE,
    CLOSE_FLUSH,
    CLOSE_TRAILER
  } close_e;

  typedef enum int {
    SWEEP_CLEAR,
    SWEEP_SET,
    SWEEP_UNKNOWN
  } sweep_e;

  class ref_stub;
    int number;
    int ss;
    int phi;
    int z;

    function new(int number, int ss, int phi, int z);
      this.number = number;
      this.ss = ss;
      this.phi = phi;
      this.z = z;
    endfunction
  endclass

  // ==========================================================================
  // FINE FILTER
  // ==========================================================================
  class filter_verdict;
    bit filtered;
    bit veto;
    bit checked[FIT_COORDS];  // coordinates of the layers that the combination uses
    bit ok[FIT_COORDS];
    longint residual[FIT_COORDS];  // saturated
    bit saturated[FIT_COORDS];
    longint window[FIT_COORDS];
    string problem;
  endclass

  function automatic longint filter_sat18(longint value);
    if (value > FIT_MAX) return FIT_MAX;
    if (value < FIT_MIN) return FIT_MIN;
    return value;
  endfunction

  // Residual of coordinate e against the line through the seeds, all on exact integers. A seed
  // field of 6 or 7 and a seed layer that the combination does not use enter as zero.
  function automatic longint filter_residual(tb_tables tables, int set, int entry,
                                             longint x[FIT_COORDS], output bit saturated);
    int coord = entry % 2;
    int seed_a = tables.filter_seed_a[set];
    int seed_b = tables.filter_seed_b[set];
    longint x_a = seed_a < LAYERS ? x[2*seed_a+coord] : 0;
    longint x_b = seed_b < LAYERS ? x[2*seed_b+coord] : 0;
    longint acc = tables.filter_alpha[set][entry] * x_a + tables.filter_beta[set][entry] * x_b
        + tables.filter_gamma[set][entry];
    longint predicted = (acc + FIT_ROUND) >>> FIT_SHIFT;
    longint difference = x[entry] - predicted;
    saturated = difference > FIT_MAX || difference < FIT_MIN;
    return filter_sat18(difference);
  endfunction

  function automatic filter_verdict filter_check(tb_tables tables, int set, logic [5:0] present,
                                                 int phi[LAYERS], int z[LAYERS],
                                                 bit snapshot_enable);
    filter_verdict verdict = new();
    longint x[FIT_COORDS];
    verdict.problem = "";
    verdict.veto = 0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      x[2*layer]   = present[layer] ? longint'(phi[layer]) : 0;
      x[2*layer+1] = present[layer] ? longint'(z[layer]) : 0;
    end
    if (snapshot_enable && !tables.filter_known[set][FILTER_SEED_ENTRY]) begin
      verdict.problem = $sformatf("filter seeds of set %0d not loaded", set);
    end
    verdict.filtered = snapshot_enable && tables.filter_enable[set];
    for (int entry = 0; entry < FILTER_ENTRIES; entry++) begin
      longint magnitude;
      verdict.checked[entry] = present[entry/2];
      verdict.window[entry] = tables.filter_window[set][entry];
      verdict.residual[entry] = filter_residual(tables, set, entry, x, verdict.saturated[entry]);
      magnitude = verdict.residual[entry] < 0 ? -verdict.residual[entry] : verdict.residual[entry];
      verdict.ok[entry] = magnitude <= verdict.window[entry];
      if (!verdict.filtered || !verdict.checked[entry]) continue;
      if (!tables.filter_known[set][entry]) begin
        verdict.problem = $sformatf("filter entry %0d of set %0d not loaded", entry, set);
      end
      if (!verdict.ok[entry]) verdict.veto = 1;
    end
    return verdict;
  endfunction

  // ==========================================================================
  // EVENT
  // ==========================================================================
  class ref_event;
    int serial;
    int slot;
    logic [15:0] id;
    longint t_open;
    longint t_close;  // cycle its input closed, -1 while open
    close_e close_kind;
    int chain;  // run of openings since the counts were last settled
    regs_t snap;
    bit jump;
    logic [15:0] expected_before_jump;
    int opening_layer;
    int joined_count;
    bit input_open;

    // Per layer
    bit joined[LAYERS];
    bit left[LAYERS];
    bit by_trailer[LAYERS];
    bit closed[LAYERS];
    bit bad[LAYERS];
    bit count_ok[LAYERS];
    bit crc_ok[LAYERS];
    bit mismatch[LAYERS];
    bit overlong[LAYERS];
    longint crc_cycle[LAYERS];  // CRC beat that ended the layer's frame, -1 without
    logic [15:0] entered_id[LAYERS];
    bit saw_count[LAYERS];
    int stub_count[LAYERS];
    int count_value[LAYERS];
    logic [31:0] crc[LAYERS];
    logic [31:0] words[LAYERS][$];

    logic [15:0] status;
    longint last_trailer_cycle;
    longint unsettled;  // trailer cycle by every rule but the close's, set at the take
    bit any_trailer;
    bit flushed;
    bit output_started;
    bit computed;
    bit may_skip;  // its usage scan may have been skipped

    // Results
    logic [5:0] valid_mask;
    logic [5:0] invalid_mask;
    stream_item roads[$];
    logic [5:0] road_care[$];
    stream_item combs[$];
    stream_item kept[$];
    logic [63:0] records[$];
    int sent_records;  // records sent before the output cut, -1 for every kept track
    bit out_cut;
    stream_item wanted[$];  // combinations of every road up to the road cap
    int wanted_first[$];  // per reported road, its first entry in wanted
    int wanted_count[$];
    logic [5:0] forced_invalid;  // layers made invalid by a broadcast overflow
    int flags_set;
    int flagged[$];  // every road flag, past the road cap too
    int granted;
    int unfittable;
    int roads_at_cap;
    bit roads_checked;
    bit combs_checked;
    bit tracks_checked;

    // Seen at the port
    longint presented;
    longint taken;
    longint records_first;  // first and last record beat taken, -1 without records
    longint records_last;
    bit late_seen;
    logic [63:0] seen_records[$];
    logic [63:0] seen_trailer;
    stream_item seen_roads[$];
    stream_item seen_combs[$];
    stream_item seen_tracks[$];

    function new(int serial);
      this.serial = serial;
      status = '0;
      records_first = -1;
      records_last = -1;
      taken = -1;
      any_trailer = 0;
      flushed = 0;
      output_started = 0;
      computed = 0;
      may_skip = 0;
      t_close = -1;
      sent_records = -1;
      out_cut = 0;
      joined_count = 0;
      roads_checked = 0;
      combs_checked = 0;
      tracks_checked = 0;
      forced_invalid = '0;
      foreach (joined[layer]) begin
        joined[layer] = 0;
        left[layer] = 0;
        by_trailer[layer] = 0;
        closed[layer] = 0;
        bad[layer] = 0;
        count_ok[layer] = 0;
        crc_ok[layer] = 0;
        mismatch[layer] = 0;
        overlong[layer] = 0;
        crc_cycle[layer] = -1;
      end
    endfunction

    function bit awaits(int layer);
      return input_open && !snap.dead[layer] && !joined[layer] && !closed[layer];
    endfunction

    function longint due();
      return t_open + longint'(snap.out_latency);
    endfunction

    // First cycle in which the trailer may be presented after the input's close, -1 while open
    function longint settled();
      return t_close < 0 ? -1 : t_close + CLOSE_LAG;
    endfunction

    function logic [63:0] trailer_word();
      logic [15:0] bits = status;
      int tracks = sent_records >= 0 ? sent_records : kept.size();
      if (out_cut) bits[ST_DUP_DEADLINE] = 1;
      return {bits, invalid_mask, 10'(granted), 9'(roads.size()), 7'(tracks), id};
    endfunction

    function string name();
      return $sformatf("event %0d (ID 0x%04h, slot %0d, opened at %0d)", serial, id, slot, t_open);
    endfunction
  endclass

  // ==========================================================================
  // MODEL
  // ==========================================================================
  class ref_model;
    tb_tables tables;
    int banks;
    int patterns_per_bank;
    int lanes;
    int comb_cap;
    regs_t regs;

    // ID state
    bit expected_valid;
    logic [15:0] expected;
    bit last_open_valid;
    logic [15:0] last_open_id;
    longint last_open_cycle;
    bit refused_valid;
    logic [15:0] last_refused;
    bit last_id_valid[LAYERS];
    logic [15:0] last_id[LAYERS];
    longint last_skip_cycle[LAYERS];
    int pending_release[$];

    layer_mode_e mode[LAYERS];
    ref_event layer_event[LAYERS];
    ref_event slot_event[SLOTS];
    int next_slot;
    ref_event open_events[$];
    ref_event busy[$];
    ref_event all_events[$];
    int serial;

    longint layer_counter[LAYERS][LAYER_CLASSES];
    longint event_counter[EVENT_CLASSES];
    bit layer_uncertain[LAYERS][LAYER_CLASSES];
    bit event_uncertain[EVENT_CLASSES];
    longint event_extra[EVENT_CLASSES];  // events that may have counted, above the counter's floor

    rule_e rule_log[$];
    int rule_layer_log[$];
    string problems[$];

    // Usage counts as a range per road ID, absent is zero
    int usage_low[int];
    int usage_high[int];
    bit sweep_pending;
    int usage_clears;  // clearing scans and sweeps so far

    // A clear carried by an event that may have been skipped passes to the next updated event,
    // so until an event is surely updated the counts may still be those before that clear
    bit clear_pending;
    int usage_before_clear[int];
    longint not_scanned_extra;  // events that may have been skipped, above counter 21's floor
    int usage_inexact;  // scans that may have been skipped since the counts surely restarted

    // Runs of openings for the skip rule, with the first serial in each run that breaks the
    // rated stream
    int chain;
    int chain_break[int];

    // STATUS bit 6 of the last clear written while stopped
    bit sweep_window;
    longint sweep_effect;
    longint sweep_set_through;  // set at least through this cycle, -1 until the start is known
    longint sweep_clear_from;  // clear from this cycle on, -1 until the start is known
    longint cycle;
    longint last_release;
    longint usage_read_until;  // a usage read may be in flight up to this cycle
    ref_event scanned[$];

    function new(tb_tables tables, int banks, int patterns_per_bank, int lanes, int comb_cap);
      this.tables = tables;
      this.banks = banks;
      this.patterns_per_bank = patterns_per_bank;
      this.lanes = lanes;
      this.comb_cap = comb_cap;
      serial = 0;
      reset();
    endfunction

    function void reset();
      regs = reset_regs(banks);
      expected_valid = 0;
      expected = '0;
      last_open_valid = 0;
      last_open_id = '0;
      last_open_cycle = 0;
      refused_valid = 0;
      last_refused = '0;
      next_slot = 0;
      open_events.delete();
      busy.delete();
      pending_release.delete();
      for (int layer = 0; layer < LAYERS; layer++) begin
        last_id_valid[layer] = 0;
        last_skip_cycle[layer] = -1;
        mode[layer] = LAYER_OUTSIDE;
        layer_event[layer] = null;
      end
      foreach (slot_event[slot]) slot_event[slot] = null;
      clear_counters();
      tables.reset();
      usage_low.delete();
      usage_high.delete();
      clear_pending = 0;
      usage_before_clear.delete();
      usage_inexact = 0;
      chain++;
      sweep_pending = 0;
      usage_clears = 0;
      sweep_window = 0;
      sweep_effect = -1;
      sweep_set_through = -1;
      sweep_clear_from = -1;
      last_release = -SWEEP_BOUND - 2;
      usage_read_until = -1;
    endfunction

    function void clear_counters();
      foreach (layer_counter[layer, class_index]) begin
        layer_counter[layer][class_index]   = 0;
        layer_uncertain[layer][class_index] = 0;
      end
      foreach (event_counter[class_index]) begin
        event_counter[class_index]   = 0;
        event_uncertain[class_index] = 0;
        event_extra[class_index]     = 0;
      end
      not_scanned_extra = 0;
    endfunction

    local function void count(int layer, int class_index);
      layer_counter[layer][class_index]++;
    endfunction

    local function void log_rule(rule_e rule, int layer);
      rule_log.push_back(rule);
      rule_layer_log.push_back(layer);
    endfunction

    // ------------------------------------------------------------------------
    // REGISTERS AND LOADER
    // ------------------------------------------------------------------------
    // A write is taken in three steps of the cycle in which it takes effect. The run bit
    // changes before the cycle's loader beats and headers, the flush follows the trailers, and
    // the other fields change after the headers, so that the header rules and the snapshot of
    // an opening in that cycle keep the old values.
    function void reg_write(logic [11:0] address, logic [31:0] data, longint now);
      write_run(address, data);
      write_flush(address, data, now);
      write_settings(address, data, now);
    endfunction

    function void write_run(logic [11:0] address, logic [31:0] data);
      if (address == REG_CTRL) regs.run = data[CTRL_RUN];
    endfunction

    function void write_flush(logic [11:0] address, logic [31:0] data, longint now);
      if (address == REG_CTRL && data[CTRL_FLUSH]) flush(now);
    endfunction

    function void write_settings(logic [11:0] address, logic [31:0] data, longint now);
      case (address)
        REG_CTRL: if (data[CTRL_CLEAR]) clear_counters();
        REG_MAJORITY: regs.majority = data[2:0];
        REG_DEAD_LAYERS: regs.dead = data[5:0];
        REG_BANK_ENABLE: regs.bank_enable = data[15:0] & 16'((32'd1 << banks) - 1);
        REG_CHI2_CUT: regs.chi2_cut = data[17:0];
        REG_CHI2_CUT_5P: regs.chi2_cut_5p = data[17:0];
        REG_DUP_THRESHOLD: regs.dup_threshold = data[2:0];
        REG_OUT_LATENCY: regs.out_latency = data[9:0];
        REG_INPUT_DEADLINE: regs.input_deadline = data[9:0];
        REG_ENC_DEADLINE: regs.enc_deadline = data[9:0];
        REG_COMB_DEADLINE: regs.comb_deadline = data[9:0];
        REG_DUP_DEADLINE: regs.dup_deadline = data[9:0];
        REG_FILTER_CTRL: regs.filter_enable = data[FILTER_ENABLE];
        REG_USAGE_CTRL: begin
          regs.usage_freeze = data[USAGE_FREEZE];
          regs.usage_clear  = data[USAGE_CLEAR];
          if (data[USAGE_CLEAR] && !regs.run) begin
            sweep_e state = sweep_state(now);
            case (state)
              SWEEP_CLEAR: begin
                sweep_window = 1;
                sweep_effect = now;
                sweep_set_through = -1;
                sweep_clear_from = -1;
                sweep_pending = 1;
                usage_sweep();
              end
              SWEEP_SET: ;
              default:
              problems.push_back($sformatf(
                                 "clear written at %0d while STATUS bit 6 may be set (set through %0d, clear from %0d)",
                                 now,
                                 sweep_set_through,
                                 sweep_clear_from
                                 ));
            endcase
          end
        end
        default: ;
      endcase
    endfunction

    function bit slot_busy();
      return busy.size() > 0;
    endfunction

    // Returns a problem text when the beat should not have moved
    function string loader_beat(logic [127:0] beat);
      if (regs.run) begin
        event_counter[EC_LOADER_DISCARD]++;
        return "";
      end
      if (slot_busy())
        return $sformatf("loader beat taken with run clear while %0d events are busy", busy.size());
      if (!tables.write(beat)) event_counter[EC_LOADER_DISCARD]++;
      return "";
    endfunction

    // ------------------------------------------------------------------------
    // FLUSH, DEADLINES, RELEASE
    // ------------------------------------------------------------------------
    // An event opened from cycle spared on is left alone
    function void flush(longint now, longint spared = -1);
      foreach (busy[i]) begin
        ref_event ev = busy[i];
        if (ev.output_started || ev.flushed) continue;
        if (spared >= 0 && ev.t_open >= spared) continue;
        ev.flushed = 1;
        event_counter[EC_FLUSHED]++;

        // An encoder or comb cut reported before the flush stays counted. The model does not
        // know the report's cycle, so each stage past its deadline may have counted once.
        if (now >= ev.t_open + longint'(ev.snap.enc_deadline)) event_extra[EC_ENC_DEADLINE]++;
        if (now >= ev.t_open + longint'(ev.snap.comb_deadline)) event_extra[EC_COMB_DEADLINE]++;
        for (int layer = 0; layer < LAYERS; layer++) begin
          // Stub classes of a cut event depend on how far the pipeline got
          layer_uncertain[layer][LC_SECTOR] = 1;
          layer_uncertain[layer][LC_HOT] = 1;
          layer_uncertain[layer][LC_DUP_STUB] = 1;
          layer_uncertain[layer][LC_SS_CAP] = 1;
          layer_uncertain[layer][LC_LATE_BEAT] = 1;
          if (layer_event[layer] == ev) begin
            ev.left[layer] = 1;
            mode[layer] = LAYER_ABORTED;
            layer_event[layer] = null;
          end
        end
        if (ev.input_open) begin
          ev.input_open = 0;
          closed_at(ev, now, CLOSE_FLUSH);
          remove_open(ev);
        end
      end
    endfunction

    local function void remove_open(ref_event ev);
      foreach (open_events[i]) begin
        if (open_events[i] == ev) begin
          open_events.delete(i);
          return;
        end
      end
    endfunction

    function void deadlines(longint now);
      ref_event due_events[$];
      foreach (open_events[i]) begin
        if (now >= open_events[i].t_open + longint'(open_events[i].snap.input_deadline)) begin
          due_events.push_back(open_events[i]);
        end
      end
      foreach (due_events[i]) begin
        ref_event ev = due_events[i];
        bit hit = 0;
        for (int layer = 0; layer < LAYERS; layer++) begin
          if (ev.snap.dead[layer]) continue;
          if (ev.joined[layer] && !ev.left[layer]) begin
            ev.left[layer]   = 1;
            ev.closed[layer] = 1;
            count(layer, LC_MISSING_TRAILER);
            mode[layer] = LAYER_ABORTED;
            layer_event[layer] = null;
            hit = 1;
          end else if (!ev.joined[layer] && !ev.closed[layer]) begin
            ev.closed[layer] = 1;
            skip_count(now, layer);
            hit = 1;
          end
        end
        if (hit) begin
          ev.status[ST_INPUT_DEADLINE] = 1;
          event_counter[EC_INPUT_DEADLINE]++;
        end
        ev.input_open = 0;
        closed_at(ev, now, CLOSE_DEADLINE);
        remove_open(ev);
        compute(ev);
      end
    endfunction

    // The trailer closes an input still open in the cycle in which the other rules would present
    // it, after that cycle's input deadline and before its headers. Nothing is counted, and a
    // layer still inside counts its later beats up to its next header as late beats.
    function void trailer_close(ref_event ev, longint now);
      for (int layer = 0; layer < LAYERS; layer++) begin
        if (ev.snap.dead[layer]) continue;
        if (ev.joined[layer] && !ev.left[layer]) begin
          ev.left[layer] = 1;
          mode[layer] = LAYER_ABORTED;
          layer_event[layer] = null;
        end else if (!ev.joined[layer]) begin
          ev.closed[layer] = 1;
        end
      end
      ev.input_open = 0;
      closed_at(ev, now, CLOSE_TRAILER);
      remove_open(ev);
      compute(ev);
    endfunction

    // The trailer of the oldest busy event was taken
    // The slot stays busy through the cycle in which the trailer is taken
    function void release_oldest();
      ref_event ev = busy.pop_front();
      pending_release.push_back(ev.slot);
      event_counter[EC_TRAILERS]++;
      count_vetoes(ev);
      last_release = cycle;
      usage_scan(ev);
      usage_sweep();
    endfunction

    // Vetoes count in the fit. Which combinations of a flushed event or one cut at the comb
    // deadline reached the fit is not known.
    function void count_vetoes(ref_event ev);
      if (!ev.snap.filter_enable) return;
      if (ev.flushed || ev.seen_trailer[48+ST_FLUSHED] || ev.seen_trailer[48+ST_COMB_DEADLINE]) begin
        event_uncertain[EC_VETOED] = 1;
        return;
      end
      foreach (ev.combs[c]) if (ev.combs[c].veto) event_counter[EC_VETOED]++;
    endfunction

    function void begin_cycle(longint now = -1);
      cycle = now;
      while (pending_release.size() > 0) slot_event[pending_release.pop_front()] = null;
    endfunction

    // ------------------------------------------------------------------------
    // LAYER BEATS
    // ------------------------------------------------------------------------
    function void beat(longint now, int layer, logic [1:0] kind, logic [31:0] data, logic last);
      if (kind == BEAT_HEADER) begin
        header(now, layer, data);
        return;
      end
      case (mode[layer])
        LAYER_OUTSIDE: count(layer, LC_OUTSIDE);
        LAYER_ABORTED: count(layer, LC_LATE_BEAT);
        LAYER_INSIDE: inside_beat(now, layer, kind, data, last);
        default: ;
      endcase
    endfunction

    local function void bad_beat(ref_event ev, int layer);
      ev.bad[layer] = 1;
      count(layer, LC_BAD_BEAT);
    endfunction

    local function void inside_beat(longint now, int layer, logic [1:0] kind, logic [31:0] data,
                                    logic last);
      ref_event ev = layer_event[layer];
      case (kind)
        BEAT_STUB: begin
          if (ev.saw_count[layer] || last) begin
            bad_beat(ev, layer);
          end else begin
            ev.stub_count[layer]++;
            ev.crc[layer] = crc_update(ev.crc[layer], data);
            if (ev.words[layer].size() < MAX_STUBS) begin
              ev.words[layer].push_back(data);
            end else if (!ev.overlong[layer]) begin
              ev.overlong[layer] = 1;
              ev.status[ST_OVERLONG] = 1;
              count(layer, LC_OVERLONG);
            end
          end
        end
        BEAT_COUNT: begin
          if (ev.saw_count[layer] || last) begin
            bad_beat(ev, layer);
          end else begin
            ev.saw_count[layer] = 1;
            ev.count_value[layer] = int'(data[15:0]);
            ev.crc[layer] = crc_update(ev.crc[layer], data);
          end
        end
        default: begin
          if (!ev.saw_count[layer] || !last) begin
            bad_beat(ev, layer);
          end else begin
            ev.count_ok[layer] = ev.count_value[layer] == ev.stub_count[layer];
            ev.crc_ok[layer]   = data == crc_final(ev.crc[layer]);
            if (!ev.count_ok[layer]) count(layer, LC_COUNT);
            if (!ev.crc_ok[layer]) count(layer, LC_CRC);
            if (!ev.count_ok[layer] || !ev.crc_ok[layer] || ev.bad[layer])
              ev.status[ST_LINK_ERROR] = 1;
            ev.left[layer] = 1;
            ev.by_trailer[layer] = 1;
            ev.any_trailer = 1;
            ev.last_trailer_cycle = now;
            ev.crc_cycle[layer] = now;
            mode[layer] = LAYER_OUTSIDE;
            layer_event[layer] = null;
            check_close(ev);
          end
        end
      endcase
    endfunction

    // ------------------------------------------------------------------------
    // HEADER RULES
    // ------------------------------------------------------------------------
    local function void join_layer(ref_event ev, int layer, logic [31:0] header, bit mismatch);
      ev.joined[layer] = 1;
      ev.entered_id[layer] = header[15:0];
      ev.joined_count++;
      ev.saw_count[layer] = 0;
      ev.stub_count[layer] = 0;
      ev.crc[layer] = crc_update(CRC_INIT, header);
      mode[layer] = LAYER_INSIDE;
      layer_event[layer] = ev;
      last_id[layer] = ev.id;
      last_id_valid[layer] = 1;
      if (mismatch) begin
        ev.mismatch[layer] = 1;
        ev.status[ST_ID_MISMATCH] = 1;
        count(layer, LC_ID_MISMATCH);
      end
    endfunction

    local function void skip(ref_event ev, int layer, longint now);
      ev.closed[layer] = 1;
      skip_count(now, layer);
    endfunction

    // Skipped events count once per layer and cycle
    local function void skip_count(longint now, int layer);
      if (last_skip_cycle[layer] == now) return;
      last_skip_cycle[layer] = now;
      count(layer, LC_SKIPPED);
    endfunction

    local function void check_close(ref_event ev);
      if (!ev.input_open) return;
      for (int layer = 0; layer < LAYERS; layer++) begin
        if (ev.snap.dead[layer]) continue;
        if (!((ev.joined[layer] && ev.left[layer]) || ev.closed[layer])) return;
      end
      ev.input_open = 0;
      closed_at(ev, cycle, CLOSE_LAYERS);
      remove_open(ev);
      compute(ev);
    endfunction

    local function bit stale(longint now, int layer, logic [15:0] id);
      if (last_id_valid[layer] && id == last_id[layer]) return 1;
      if (last_open_valid && now - last_open_cycle < STALE_WINDOW
          && 16'(last_open_id - id) <= 16'(STALE_DEPTH)) begin
        return 1;
      end
      return 0;
    endfunction

    local function void open_event(longint now, int layer, logic [31:0] header, bit jump);
      logic [15:0] id = header[15:0];
      bit refuse = !regs.run || slot_event[next_slot] != null;
      sweep_e state = sweep_state(now);
      ref_event ev;
      bit id_open = 0;
      bit same_id = refused_valid && id == last_refused;
      foreach (open_events[i]) if (open_events[i].id == id) id_open = 1;
      if (same_id && !id_open) refuse = 1;
      case (state)
        SWEEP_SET: refuse = 1;
        SWEEP_UNKNOWN: begin
          problems.push_back($sformatf(
                             "header at %0d while STATUS bit 6 may be set (set through %0d, clear from %0d)",
                             now,
                             sweep_set_through,
                             sweep_clear_from
                             ));
          refuse = 1;
        end
        default:   ;
      endcase
      if (refuse) begin
        count(layer, LC_REFUSED);
        if (!same_id) event_counter[EC_REFUSED]++;
        mode[layer] = LAYER_DROPPING;
        layer_event[layer] = null;
        expected = id + 16'd1;
        expected_valid = 1;
        last_refused = id;
        refused_valid = 1;
        log_rule(RULE_REFUSED, layer);
        return;
      end
      ev = new(serial++);
      if (busy.size() == 0 && now - last_release > COUNTS_SETTLED) chain++;
      else if (last_open_valid && now - last_open_cycle < RATED_GAP) begin
        break_chain(chain, ev.serial, $sformatf(
                    "opened %0d cycles after the last opening", now - last_open_cycle));
      end
      ev.chain = chain;
      ev.slot = next_slot;
      next_slot = (next_slot + 1) % SLOTS;
      slot_event[ev.slot] = ev;
      ev.id = id;
      ev.t_open = now;
      ev.snap = regs;
      ev.jump = jump;
      ev.expected_before_jump = expected;
      ev.opening_layer = layer;
      ev.input_open = 1;
      if (jump) begin
        ev.status[ST_ID_JUMP] = 1;
        event_counter[EC_ID_JUMP]++;
      end
      open_events.push_back(ev);
      busy.push_back(ev);
      all_events.push_back(ev);
      expected = id + 16'd1;
      expected_valid = 1;
      last_open_valid = 1;
      last_open_id = id;
      last_open_cycle = now;
      event_counter[EC_ACCEPTED]++;
      join_layer(ev, layer, header, 0);
      check_close(ev);
    endfunction

    function void header(longint now, int layer, logic [31:0] data);
      logic [15:0] id = data[15:0];
      ref_event ev;
      ref_event awaiting[$];

      // Rule 0, leaving the current event first as in rule 1
      if (regs.dead[layer]) begin
        if (mode[layer] == LAYER_INSIDE) begin
          ev = layer_event[layer];
          ev.left[layer] = 1;
          ev.status[ST_LINK_ERROR] = 1;
          count(layer, LC_MISSING_TRAILER);
          layer_event[layer] = null;
          check_close(ev);
        end
        count(layer, LC_DEAD_HEADER);
        mode[layer] = LAYER_DROPPING;
        log_rule(RULE_DEAD, layer);
        return;
      end

      // Rule 1
      if (mode[layer] == LAYER_INSIDE) begin
        ev = layer_event[layer];
        if (id == ev.id || id == ev.entered_id[layer]) begin
          count(layer, LC_DUP_HEADER);
          log_rule(RULE_DUPLICATE, layer);
          return;
        end
        ev.left[layer] = 1;
        ev.status[ST_LINK_ERROR] = 1;
        count(layer, LC_MISSING_TRAILER);
        mode[layer] = LAYER_OUTSIDE;
        layer_event[layer] = null;
        log_rule(RULE_LEAVE, layer);
        check_close(ev);
      end

      foreach (open_events[i]) if (open_events[i].awaits(layer)) awaiting.push_back(open_events[i]);

      // Rule 2
      foreach (awaiting[i]) begin
        if (awaiting[i].id == id) begin
          for (int older = 0; older < i; older++) skip(awaiting[older], layer, now);
          join_layer(awaiting[i], layer, data, 0);
          log_rule(RULE_JOIN, layer);
          for (int older = 0; older < i; older++) check_close(awaiting[older]);
          return;
        end
      end

      // Rule 3
      if (open_events.size() > 0) begin
        ev = open_events[$];
        if (ev.jump && ev.joined_count == 1 && ev.awaits(
                layer
            ) && id == ev.expected_before_jump) begin
          int opener = ev.opening_layer;
          ev.id = id;
          ev.jump = 0;
          ev.status[ST_ID_JUMP] = 0;
          ev.mismatch[opener] = 1;
          ev.status[ST_ID_MISMATCH] = 1;
          layer_uncertain[opener][LC_ID_MISMATCH] = 1;
          event_uncertain[EC_ID_JUMP] = 1;
          last_id[opener] = id;
          expected = id + 16'd1;
          last_open_id = id;
          join_layer(ev, layer, data, 0);
          log_rule(RULE_RESTORE, layer);
          return;
        end
      end

      // Rule 4
      if (stale(now, layer, id)) begin
        count(layer, LC_STALE);
        mode[layer] = LAYER_DROPPING;
        log_rule(RULE_STALE, layer);
        return;
      end

      // Rule 5
      if (!expected_valid || id == expected) begin
        if (!(awaiting.size() > 0 && last_open_valid && now - last_open_cycle < NEXT_GUARD)) begin
          foreach (awaiting[i]) skip(awaiting[i], layer, now);
          log_rule(RULE_NEXT, layer);
          open_event(now, layer, data, 0);
          foreach (awaiting[i]) check_close(awaiting[i]);
          return;
        end
      end

      // Rule 6
      if (awaiting.size() > 0) begin
        join_layer(awaiting[0], layer, data, 1);
        log_rule(RULE_CORRUPTED, layer);
        return;
      end

      // Rule 7
      log_rule(RULE_JUMP, layer);
      open_event(now, layer, data, 1);
    endfunction

    // ------------------------------------------------------------------------
    // DATA PATH
    // ------------------------------------------------------------------------
    local function void used_superstrips(logic [11:0] word, ref int list[$]);
      int ss = int'(word[9:0]);
      list.delete();
      case (word[11:10])
        2'd0: list.push_back(ss);
        2'd1: begin
          list.push_back(ss & ~1);
          list.push_back(ss | 1);
        end
        2'd2: for (int i = 0; i < 4; i++) list.push_back((ss & ~3) + i);
        default: ;
      endcase
    endfunction

    local function longint sat18(longint value);
      if (value > FIT_MAX) return FIT_MAX;
      if (value < FIT_MIN) return FIT_MIN;
      return value;
    endfunction

    function void fit(stream_item item, regs_t snap);
      longint x[FIT_COORDS];
      longint v[FIT_ROWS];
      longint chi2 = 0;
      filter_verdict verdict;
      for (int layer = 0; layer < LAYERS; layer++) begin
        x[2*layer]   = item.present[layer] ? longint'(item.phi[layer]) : 0;
        x[2*layer+1] = item.present[layer] ? longint'(item.z[layer]) : 0;
      end
      for (int row = 0; row < FIT_ROWS; row++) begin
        longint acc;
        for (int group = 0; group < FIT_GROUPS; group++) begin
          if (!tables.const_known[item.set][row][group]) begin
            problems.push_back(
                $sformatf(
                "fit constants of set %0d row %0d group %0d not loaded", item.set, row, group));
          end
        end
        acc = tables.offset[item.set][row];
        for (int j = 0; j < FIT_COORDS; j++) acc += tables.coef[item.set][row][j] * x[j];
        v[row] = sat18((acc + FIT_ROUND) >>> FIT_SHIFT);
      end
      for (int k = 0; k < FIT_PARAMS; k++) item.param[k] = v[k];
      item.five_param = tables.five_param[item.set];
      if (item.five_param) begin
        item.param4 = v[FIT_PARAMS];
        for (int k = 0; k < FIVE_CHI_TERMS; k++) chi2 += v[FIVE_PARAMS+k] * v[FIVE_PARAMS+k];
      end else begin
        item.param4 = 0;
        for (int k = 0; k < CHI_TERMS; k++) chi2 += v[FIT_PARAMS+k] * v[FIT_PARAMS+k];
      end
      item.chi2 = chi2 > CHI2_MAX ? CHI2_MAX : chi2;
      verdict = filter_check(tables, item.set, item.present, item.phi, item.z, snap.filter_enable);
      if (verdict.problem != "") problems.push_back(verdict.problem);
      item.filtered = verdict.filtered;
      item.veto = verdict.veto;
      item.pass = item.chi2 <= longint'(item.five_param ? snap.chi2_cut_5p : snap.chi2_cut)
          && !item.veto;
    endfunction

    local function int shared_stubs(stream_item a, stream_item b);
      int shared = 0;
      for (int layer = 0; layer < LAYERS; layer++) begin
        if (a.present[layer] && b.present[layer] && a.stub[layer] == b.stub[layer]) shared++;
      end
      return shared;
    endfunction

    // Odometer over the given layers, highest layer fastest
    local function void enumerate(stream_item road, logic [5:0] use_layers, int set, bit left_out,
                                  ref ref_stub usable[LAYERS][$], ref stream_item order[$],
                                  input int limit);
      int position[LAYERS];
      int layers[$];
      for (int layer = 0; layer < LAYERS; layer++) begin
        position[layer] = 0;
        if (use_layers[layer]) layers.push_back(layer);
      end
      while (order.size() < limit) begin
        int digit;
        stream_item item = new();
        item.road = road.road;
        item.set = set;
        item.left_out = left_out;
        item.present = use_layers;
        for (int layer = 0; layer < LAYERS; layer++) begin
          item.stub[layer] = 0;
          item.phi[layer] = 0;
          item.z[layer] = 0;
          if (use_layers[layer]) begin
            ref_stub stub = usable[layer][position[layer]];
            item.stub[layer] = stub.number;
            item.phi[layer] = stub.phi;
            item.z[layer] = stub.z;
          end
        end
        order.push_back(item);
        digit = layers.size() - 1;
        while (digit >= 0) begin
          position[layers[digit]]++;
          if (position[layers[digit]] < usable[layers[digit]].size()) break;
          position[layers[digit]] = 0;
          digit--;
        end
        if (digit < 0) break;
      end
    endfunction

    // Grants combinations to the given roads (indices into ev.roads) in road order
    function void grant(ref_event ev, int reported[$]);
      ev.combs.delete();
      ev.granted = 0;
      ev.status[ST_COMB_CAP] = 0;
      foreach (reported[n]) begin
        int r = reported[n];
        int take = ev.wanted_count[r];
        if (ev.granted + take > comb_cap) begin
          take = comb_cap - ev.granted;
          ev.status[ST_COMB_CAP] = 1;
        end
        for (int i = 0; i < take; i++) begin
          stream_item item = ev.wanted[ev.wanted_first[r]+i];
          item.slot  = ev.slot;
          item.index = i;
          item.lane  = (ev.granted + i) % lanes;
          fit(item, ev.snap);
          ev.combs.push_back(item);
        end
        ev.granted += take;
      end
    endfunction

    // One track through duplicate removal, in combination order
    local function void dedup_step(ref_event ev, stream_item track, ref bit full_passed[int],
                                   ref stream_item kept[$]);
      int threshold = int'(ev.snap.dup_threshold);
      bit drop = 0;
      if (!track.pass) return;
      if (!track.left_out) full_passed[track.road] = 1;
      else if (full_passed.exists(track.road)) return;
      if (threshold != 0) begin
        foreach (kept[k]) begin
          if (shared_stubs(kept[k], track) >= threshold && kept[k].chi2 <= track.chi2) drop = 1;
        end
        if (drop) return;
        for (int k = kept.size() - 1; k >= 0; k--) begin
          if (shared_stubs(kept[k], track) >= threshold) kept.delete(k);
        end
      end
      if (kept.size() >= TRACK_CAP) begin
        ev.status[ST_TRACK_CAP] = 1;
        return;
      end
      kept.push_back(track);
    endfunction

    function void make_records(stream_item kept[$], ref logic [63:0] records[$]);
      records.delete();
      foreach (kept[k]) begin
        stream_item track = kept[k];
        logic [13:0] road = 14'(track.road);
        if (track.five_param) begin
          records.push_back({
                            1'b1,
                            track.set != 0,
                            4'(track.index),
                            road[13:ROAD_LOW_W],
                            18'(track.param[2]),
                            18'(track.param[1]),
                            18'(track.param[0])
                            });
          records.push_back(
              {road[ROAD_LOW_W-1:0], 18'(track.param4), 18'(track.chi2), 18'(track.param[3])});
        end else begin
          records.push_back({10'd0, 18'(track.param[2]), 18'(track.param[1]), 18'(track.param[0])});
          records.push_back(
              {7'd0, 3'(track.set), 4'(track.index), road, 18'(track.chi2), 18'(track.param[3])});
        end
      end
    endfunction

    // Kept tracks and records of the event's combinations
    function void deduplicate(ref_event ev);
      bit full_passed[int];
      ev.kept.delete();
      ev.status[ST_TRACK_CAP] = 0;
      foreach (ev.combs[c]) dedup_step(ev, ev.combs[c], full_passed, ev.kept);
      make_records(ev.kept, ev.records);
    endfunction

    function bit begins_with(logic [63:0] longer[$], logic [63:0] start[$]);
      if (longer.size() <= start.size()) return 0;
      foreach (start[i]) if (longer[i] !== start[i]) return 0;
      return 1;
    endfunction

    // Returns 1 when the records equal the kept list after some prefix of the combinations, or
    // failing that begin it, since the output may drop the last records at the due cycle. The
    // list found is left in the event.
    function bit dedup_prefix(ref_event ev, logic [63:0] records[$]);
      bit full_passed[int];
      stream_item kept[$];
      stream_item longer[$];
      logic [63:0] candidate[$];
      logic [63:0] longer_records[$];
      bit begins = 0;
      bit capped = ev.status[ST_TRACK_CAP];
      for (int c = 0; c <= ev.combs.size(); c++) begin
        if (c > 0) dedup_step(ev, ev.combs[c-1], full_passed, kept);
        make_records(kept, candidate);
        if (candidate == records) begin
          ev.kept = kept;
          ev.records = candidate;
          ev.status[ST_TRACK_CAP] = capped;
          return 1;
        end
        if (!begins && begins_with(candidate, records)) begin
          begins = 1;
          longer = kept;
          longer_records = candidate;
        end
      end
      ev.status[ST_TRACK_CAP] = capped;
      if (!begins) return 0;
      ev.kept = longer;
      ev.records = longer_records;
      return 1;
    endfunction

    // Results again with more layers invalid, counters as after the first pass
    function void recompute(ref_event ev, logic [5:0] invalid);
      longint layer_saved[LAYERS][LAYER_CLASSES] = layer_counter;
      longint event_saved[EVENT_CLASSES] = event_counter;
      ev.forced_invalid = invalid;
      ev.computed = 0;
      ev.roads.delete();
      ev.road_care.delete();
      ev.combs.delete();
      ev.kept.delete();
      ev.records.delete();
      ev.wanted.delete();
      ev.wanted_first.delete();
      ev.wanted_count.delete();
      for (int bit_index = ST_ROAD_CAP; bit_index <= ST_TRACK_CAP; bit_index++) begin
        ev.status[bit_index] = 0;
      end
      compute(ev);
      layer_counter = layer_saved;
      event_counter = event_saved;
      foreach (event_uncertain[c]) begin
        if (c >= EC_ROAD_CAP && c <= EC_TRACK_CAP || c == EC_UNFITTABLE) event_uncertain[c] = 1;
      end
    endfunction

    function void compute(ref_event ev);
      ref_stub stored[LAYERS][$];
      bit present_ss[LAYERS][SUPERSTRIPS];
      logic [5:0] live;
      logic [5:0] valid;
      int reported[$];
      bit road_comb_cap = 0;

      if (ev.computed || ev.flushed) return;
      ev.computed = 1;

      // Validity
      for (int layer = 0; layer < LAYERS; layer++) begin
        live[layer] = !ev.snap.dead[layer];
        valid[layer] = live[layer] && ev.joined[layer] && ev.by_trailer[layer] && !ev.bad[layer]
            && ev.count_ok[layer] && ev.crc_ok[layer] && !ev.mismatch[layer]
            && !ev.forced_invalid[layer];
      end
      ev.valid_mask   = valid;
      ev.invalid_mask = live & ~valid;

      // Superstrips, hot strips, duplicates, superstrip cap
      foreach (present_ss[layer, ss]) present_ss[layer][ss] = 0;
      for (int layer = 0; layer < LAYERS; layer++) begin
        int ss_count[int];
        bit seen[logic [31:0]];
        if (!ev.joined[layer]) continue;
        foreach (ev.words[layer][i]) begin
          logic [31:0] word = ev.words[layer][i];
          int key = layer * MODULES + int'(word[31:20]);
          int ss;
          int phi;
          int z;
          if (!tables.module_map.exists(key)) begin
            problems.push_back(
                $sformatf(
                "stub 0x%08h on layer %0d uses a module map entry never loaded", word, layer));
            continue;
          end
          if (!map_stub(tables.module_map[key], word, ss, phi, z)) begin
            count(layer, LC_SECTOR);
            continue;
          end
          if (!tables.hot_known[layer][ss/HOT_WORD_W]) begin
            problems.push_back($sformatf("hot-strip mask of layer %0d never loaded", layer));
          end
          if (tables.hot_strip(layer, ss)) begin
            count(layer, LC_HOT);
            continue;
          end
          if (seen.exists(word)) begin
            count(layer, LC_DUP_STUB);
            continue;
          end
          seen[word] = 1;
          if (!ss_count.exists(ss)) ss_count[ss] = 0;
          if (ss_count[ss] >= SS_CAP) begin
            count(layer, LC_SS_CAP);
            ev.status[ST_SS_CAP] = 1;
            continue;
          end
          ss_count[ss]++;
          begin
            ref_stub stub = new(stored[layer].size(), ss, phi, z);
            stored[layer].push_back(stub);
          end
          if (valid[layer]) present_ss[layer][ss] = 1;
        end
      end

      // Matching and roads
      ev.flags_set = 0;
      ev.flagged.delete();
      foreach (tables.pattern[road]) begin
        logic [72:0] pattern = tables.pattern[road];
        logic [5:0] matched = '0;
        logic [5:0] care = '0;
        int hits = 0;
        if (!pattern[72]) continue;
        if (!ev.snap.bank_enable[road/patterns_per_bank]) continue;
        for (int layer = 0; layer < LAYERS; layer++) begin
          logic [11:0] word = pattern[12*layer+:12];
          int list[$];
          care[layer] = valid[layer] || stored[layer].size() == 0 || word[11:10] == 2'd3;
          if (word[11:10] == 2'd3) begin
            matched[layer] = 1;
          end else if (valid[layer]) begin
            used_superstrips(word, list);
            foreach (list[i]) if (present_ss[layer][list[i]]) matched[layer] = 1;
          end
          if (matched[layer] && valid[layer]) hits++;
        end
        if (hits < int'(ev.snap.majority)) continue;
        ev.flags_set++;
        ev.flagged.push_back(road);
        if (ev.roads.size() < ROAD_CAP) begin
          stream_item item = new();
          item.slot = ev.slot;
          item.road = road;
          item.matched = matched;
          ev.roads.push_back(item);
          ev.road_care.push_back(care);
        end
      end
      if (ev.flags_set > ROAD_CAP) begin
        ev.status[ST_ROAD_CAP] = 1;
        event_counter[EC_ROAD_CAP]++;
      end

      // Combinations
      ev.unfittable   = 0;
      ev.roads_at_cap = 0;
      foreach (ev.roads[r]) begin
        stream_item road = ev.roads[r];
        logic [72:0] pattern = tables.pattern[road.road];
        ref_stub usable[LAYERS][$];
        longint counted[LAYERS];
        logic [5:0] present = '0;
        int missing = 0;
        int missing_layer = 0;
        longint total;
        int wanted;
        stream_item order[$];
        ev.wanted_first.push_back(ev.wanted.size());
        ev.wanted_count.push_back(0);
        for (int layer = 0; layer < LAYERS; layer++) begin
          logic [11:0] word = pattern[12*layer+:12];
          int list[$];
          int found = 0;
          counted[layer] = 0;
          if (!ev.snap.dead[layer] && valid[layer] && word[11:10] != 2'd3) begin
            used_superstrips(word, list);
            foreach (list[i]) begin
              for (int s = stored[layer].size() - 1; s >= 0; s--) begin
                if (stored[layer][s].ss == list[i]) begin
                  if (found < USABLE_STUBS) usable[layer].push_back(stored[layer][s]);
                  found++;
                end
              end
            end
          end
          if (found == 0) begin
            missing++;
            missing_layer = layer;
          end else begin
            present[layer] = 1;
            counted[layer] = found > COUNTED_STUBS ? COUNTED_STUBS : found;
          end
        end
        if (missing >= 2) begin
          ev.unfittable++;
          continue;
        end
        total = 1;
        for (int layer = 0; layer < LAYERS; layer++) if (present[layer]) total *= counted[layer];
        if (missing == 0 && ev.snap.majority < 6) begin
          for (int out = 0; out < LAYERS; out++) begin
            longint product = 1;
            for (int layer = 0; layer < LAYERS; layer++) begin
              if (layer != out) product *= counted[layer];
            end
            total += product;
          end
        end
        wanted = total > ROAD_COMB_CAP ? ROAD_COMB_CAP : int'(total);
        if (total > ROAD_COMB_CAP) begin
          road_comb_cap = 1;
          ev.roads_at_cap++;
        end
        enumerate(road, present, missing == 0 ? 0 : 1 + missing_layer, 0, usable, order, wanted);
        if (missing == 0 && ev.snap.majority < 6) begin
          for (int out = 0; out < LAYERS; out++) begin
            enumerate(road, present & ~(6'd1 << out), 1 + out, 1, usable, order, wanted);
          end
        end
        ev.wanted_count[r] = wanted;
        for (int i = 0; i < wanted; i++) ev.wanted.push_back(order[i]);
      end
      foreach (ev.roads[r]) reported.push_back(r);
      grant(ev, reported);
      if (road_comb_cap) ev.status[ST_ROAD_COMB_CAP] = 1;
      if (ev.status[ST_COMB_CAP]) event_counter[EC_COMB_CAP]++;
      event_counter[EC_ROAD_COMB_CAP] += int'(ev.roads_at_cap > 0);
      event_counter[EC_UNFITTABLE] += int'(ev.unfittable > 0);

      // Duplicate removal and records
      deduplicate(ev);
      if (ev.status[ST_TRACK_CAP]) event_counter[EC_TRACK_CAP]++;
    endfunction

    // ------------------------------------------------------------------------
    // USAGE COUNTS
    // ------------------------------------------------------------------------
    // The flags of an event whose match may have been cut before the copy are not known, so
    // every loaded pattern of an enabled bank may rise by one for it
    function bit usage_cut(ref_event ev);
      return ev.flushed || ev.seen_trailer[48+ST_FLUSHED] || ev.seen_trailer[48+ST_ENC_DEADLINE];
    endfunction

    function bit may_flag(ref_event ev, int road);
      return tables.pattern.exists(road) && tables.pattern[road][72] &&
          ev.snap.bank_enable[road/patterns_per_bank];
    endfunction

    local function void usage_raise(int road, bit low, bit high);
      if (!usage_low.exists(road)) begin
        usage_low[road]  = 0;
        usage_high[road] = 0;
      end
      if (low && usage_low[road] < USAGE_MAX) usage_low[road]++;
      if (high && usage_high[road] < USAGE_MAX) usage_high[road]++;
    endfunction

    // ------------------------------------------------------------------------
    // SKIPPED SCANS
    // ------------------------------------------------------------------------
    function void break_chain(int run, int first_serial, string why);
      if (chain_break.exists(run) && chain_break[run] <= first_serial) return;
      chain_break[run] = first_serial;
      $display("%0d: event %0d may let a usage scan be skipped: %s", cycle, first_serial, why);
    endfunction

    function void closed_at(ref_event ev, longint now, close_e kind);
      ev.t_close = now;
      ev.close_kind = kind;
      if (now - ev.t_open > RATED_CLOSE) begin
        break_chain(ev.chain, ev.serial, $sformatf(
                    "input closed %0d cycles after its opening", now - ev.t_open));
      end
    endfunction

    // An event is skipped only when the copy of the next one comes while it still waits, so it
    // is safe while its run of openings, up to and including the next event, keeps the rated
    // stream. A run starts after the counts have settled with no slot busy.
    function bit skip_possible(ref_event ev);
      if (ev.serial + 1 < serial) begin
        foreach (busy[i]) begin
          ref_event next = busy[i];
          if (next.serial != ev.serial + 1 || next.chain != ev.chain) continue;
          if (next.input_open && cycle - next.t_open > RATED_CLOSE) begin
            break_chain(next.chain, next.serial, "input still open 137 cycles after its opening");
          end
        end
      end
      return chain_break.exists(ev.chain) && chain_break[ev.chain] <= ev.serial + 1;
    endfunction

    // The bank's copy of one event, taken when its trailer leaves, which is in opening order.
    // An event that may have been skipped raises only the top of each range, and counter 21
    // may count it.
    function void usage_scan(ref_event ev);
      bit skip;
      scanned.push_back(ev);
      if (ev.snap.usage_freeze) begin
        if (event_counter[EC_NOT_SCANNED] < 64'hFFFF_FFFF) event_counter[EC_NOT_SCANNED]++;
        return;
      end
      skip = skip_possible(ev);
      ev.may_skip = skip;
      if (skip) begin
        not_scanned_extra++;
        usage_inexact++;
      end else if (ev.snap.usage_clear) begin
        usage_inexact = 0;
      end
      if (ev.snap.usage_clear) begin
        if (skip) begin
          if (!clear_pending) usage_before_clear = usage_high;
          else foreach (usage_high[road]) usage_keep_before(road, usage_high[road]);
          clear_pending = 1;
        end else begin
          clear_pending = 0;
          usage_before_clear.delete();
        end
        usage_low.delete();
        usage_high.delete();
        usage_clears++;
      end else if (!skip && clear_pending) begin
        clear_pending = 0;
        usage_before_clear.delete();
      end
      if (usage_cut(ev) || skip) begin
        if (usage_cut(ev)) begin
          foreach (tables.pattern[road]) if (may_flag(ev, road)) usage_raise(road, 0, 1);
        end else begin
          foreach (ev.flagged[i]) usage_raise(ev.flagged[i], 0, 1);
        end
      end else begin
        foreach (ev.flagged[i]) usage_raise(ev.flagged[i], 1, 1);
      end
    endfunction

    local function void usage_keep_before(int road, int value);
      if (!usage_before_clear.exists(road) || usage_before_clear[road] < value)
        usage_before_clear[road] = value;
    endfunction

    function bit not_scanned_ok(longint value);
      return value >= event_counter[EC_NOT_SCANNED]
          && value <= event_counter[EC_NOT_SCANNED] + not_scanned_extra;
    endfunction

    function string not_scanned_text();
      if (not_scanned_extra == 0) return $sformatf("%0d", event_counter[EC_NOT_SCANNED]);
      return $sformatf(
          "%0d to %0d",
          event_counter[EC_NOT_SCANNED],
          event_counter[EC_NOT_SCANNED] + not_scanned_extra
      );
    endfunction

    // A clear written while stopped sweeps once the last busy event is counted
    function void usage_sweep();
      longint start;
      if (!sweep_pending || busy.size() > 0) return;
      sweep_pending = 0;
      usage_low.delete();
      usage_high.delete();
      usage_inexact = 0;
      clear_pending = 0;
      usage_before_clear.delete();
      usage_clears++;

      // Bounds of STATUS bit 6. The sweep starts after the write and after the last busy
      // cycle of a slot, and takes SWEEP_LENGTH cycles. The bound of SWEEP_BOUND cycles holds
      // from the first cycle in which no slot has been busy for SWEEP_BOUND cycles and no
      // usage read is in flight.
      start = sweep_effect;
      if (last_release + 1 > start) start = last_release + 1;
      sweep_set_through = start + SWEEP_LENGTH - 1;
      start = sweep_effect;
      if (last_release + SWEEP_BOUND + 1 > start) start = last_release + SWEEP_BOUND + 1;
      if (usage_read_until > start) start = usage_read_until;
      sweep_clear_from = start + SWEEP_BOUND;
    endfunction

    // STATUS bit 6 in a cycle at or after the last clear written while stopped
    function sweep_e sweep_state(longint now);
      if (!sweep_window || now < sweep_effect) return SWEEP_CLEAR;
      if (sweep_pending || now <= sweep_set_through) return SWEEP_SET;
      if (now >= sweep_clear_from) return SWEEP_CLEAR;
      return SWEEP_UNKNOWN;
    endfunction

    function void usage_range(int road, output int low, output int high);
      low  = usage_low.exists(road) ? usage_low[road] : 0;
      high = usage_high.exists(road) ? usage_high[road] : 0;
      if (clear_pending && usage_before_clear.exists(road) && usage_before_clear[road] > high)
        high = usage_before_clear[road];
    endfunction

    // Range of a read while events are busy: each may already be counted, and a busy clear
    // may already have restarted the counts
    function void usage_busy_range(int road, output int low, output int high);
      regs_t defaults = reset_regs(banks);
      usage_range(road, low, high);
      foreach (busy[i]) begin
        ref_event ev = busy[i];
        bit flag = 0;
        if (ev.snap.usage_freeze) continue;
        if (ev.snap.usage_clear) low = 0;
        if (ev.computed && !ev.flushed && ev.snap.enc_deadline >= defaults.enc_deadline) begin
          foreach (ev.flagged[k]) if (ev.flagged[k] == road) flag = 1;
        end else begin
          flag = may_flag(ev, road);
        end
        if (flag && high < USAGE_MAX) high++;
      end
      if (sweep_pending) low = 0;
    endfunction
  endclass

endpackage
