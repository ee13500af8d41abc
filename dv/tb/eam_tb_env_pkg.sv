// Drivers, monitors, scoreboard and coverage of the top-level testbench.
package eam_tb_env_pkg;
  import eam_tb_pkg::*;
  import eam_tb_model_pkg::*;
  import eam_tb_probe_pkg::*;

  localparam int HANDSHAKE_LIMIT = 2000;
  localparam int READBACK_LIMIT = 200;
  localparam int MISMATCH_PRINT_LIMIT = 40;
  localparam int RESET_CYCLES = 8;
  localparam int FIRST_RECORD_LAG = 5;  // cycles to an event's first record, see record_start
  localparam int NEXT_RECORD_LAG = 4;
  localparam int TRAILER_END_LAG = 3;  // cycles from dup's end of the event to a late trailer
  localparam int STAGE_MARGIN = 16;  // output latency past every stage deadline of a fixed time

  // Usage cover points: the scanned event, and how a count was read
  localparam int USAGE_EVENT_FLAGS = 0;
  localparam int USAGE_EVENT_NO_FLAGS = 1;
  localparam int USAGE_EVENT_ROAD_CAP = 2;
  localparam int USAGE_EVENT_INPUT_DEADLINE = 3;
  localparam int USAGE_EVENT_MASKED = 4;
  localparam int USAGE_EVENT_FLUSHED = 5;
  localparam int USAGE_EVENT_ENC_DEADLINE = 6;
  localparam int USAGE_READ_IDLE = 0;
  localparam int USAGE_READ_BUSY = 1;
  localparam int USAGE_READ_RESET = 2;
  localparam int USAGE_READ_SWEEP = 3;

  // Fit limits as int, because Verilator misses a negative longint value in a bin of an int
  // coverpoint
  localparam int PARAM_LOW = int'(FIT_MIN);
  localparam int PARAM_HIGH = int'(FIT_MAX);
  localparam int CHI2_HIGH = int'(CHI2_MAX);

  // ==========================================================================
  // COVERAGE
  // ==========================================================================
  class tb_coverage;
    int status_bit;
    int rule;
    int layer;
    int error_kind;
    int roads;
    int combs;
    int tracks;
    int invalid_layers;
    int usage_setting;  // freeze in bit 0, clear in bit 1
    int usage_event;
    int usage_read;
    int usage_value;
    int usage_cycles;
    int five_param;
    int set;
    int param4;
    int chi2;
    int out_cut;
    int skipped_scan;
    int held_late;
    int filter_entry;
    int filter_ok;
    int filter_edge;  // 1 at the window, 2 one past it
    int filter_saturation;  // 1 high, 2 low
    int filter_snapshot;
    int filter_set_enable;

    covergroup status_cg;
      coverpoint status_bit {bins set[] = {[0 : STATUS_W - 1]};}
    endgroup

    covergroup rule_cg;
      coverpoint rule {bins rules[] = {[RULE_DEAD : RULE_REFUSED]};}
      coverpoint layer {bins layers[] = {[0 : LAYERS - 1]};}
      rule_by_layer: cross rule, layer;
    endgroup

    covergroup error_cg;
      coverpoint error_kind {bins kinds[] = {[ERR_BAD_CRC : ERR_RESEND]};}
      coverpoint layer {bins layers[] = {[0 : LAYERS - 1]};}
      error_by_layer: cross error_kind, layer;
    endgroup

    covergroup size_cg;
      coverpoint roads {
        bins none = {0}; bins some = {[1 : ROAD_CAP - 1]}; bins at_cap = {ROAD_CAP};
      }
      coverpoint combs {
        bins none = {0};
        bins some = {[1 : 255]};
        bins small_cap = {256};
        bins more = {[257 : 511]};
        bins large_cap = {512};
      }
      coverpoint tracks {
        bins none = {0}; bins some = {[1 : TRACK_CAP - 1]}; bins at_cap = {TRACK_CAP};
      }
      coverpoint invalid_layers {
        bins none = {0}; bins one = {1, 2, 4, 8, 16, 32}; bins more = default;
      }
    endgroup

    covergroup usage_scan_cg;
      coverpoint usage_setting {
        bins counted = {0}; bins freeze = {1}; bins clear = {2}; bins both = {3};
      }
      coverpoint usage_event {bins kinds[] = {[USAGE_EVENT_FLAGS : USAGE_EVENT_ENC_DEADLINE]};}
      setting_by_event: cross usage_setting, usage_event;
    endgroup

    // A saturated count needs 65,535 events, about 9.4 million cycles, and the specification
    // gives no preset, so saturation is left to the bank's unit test with narrow counts. A read
    // right after reset or during a sweep returns zero by the specification, so only idle and
    // busy reads are crossed with the value.
    covergroup usage_read_cg;
      coverpoint usage_read {bins kinds[] = {[USAGE_READ_IDLE : USAGE_READ_SWEEP]};}
      counted_read: coverpoint usage_read {bins kinds[] = {[USAGE_READ_IDLE : USAGE_READ_BUSY]};}
      coverpoint usage_value {
        bins zero = {0};
        bins one = {1};
        bins some = {[2 : USAGE_MAX - 1]};
        ignore_bins saturated = {USAGE_MAX};
      }
      coverpoint usage_cycles {
        bins quick = {[0 : 15]};
        bins waited = {[16 : 63]};
        bins long_wait = {[64 : USAGE_READ_BOUND]};
      }
      read_by_value: cross counted_read, usage_value;
    endgroup

    // Records of either kind by constant set, and the fields of five-parameter records at
    // their limits
    covergroup kind_cg;
      kind: coverpoint five_param {bins four = {0}; bins five = {1};}
      coverpoint set {bins sets[] = {[0 : FIT_SETS - 1]};}
      kind_by_set: cross kind, set;
    endgroup

    covergroup five_param_cg;
      missing: coverpoint set {bins all_layers = {0}; bins layer_missing = {[1 : FIT_SETS - 1]};}
      coverpoint param4 {
        bins low = {PARAM_LOW};
        bins middle = {[PARAM_LOW + 1 : PARAM_HIGH - 1]};
        bins high = {PARAM_HIGH};
      }
      coverpoint chi2 {bins unsaturated = {[0 : CHI2_HIGH - 1]}; bins saturated = {CHI2_HIGH};}
    endgroup

    // Records dropped at the due cycle, usage scans skipped at the ports, and late trailers of
    // a held track stream
    covergroup rate_cg;
      coverpoint out_cut {bins cut = {1};}
      coverpoint skipped_scan {bins skipped = {1};}
      coverpoint held_late {bins late = {1};}
    endgroup

    // Coordinates of filtered combinations that the filter checks
    covergroup filter_verdict_cg;
      entry: coverpoint filter_entry {bins entries[] = {[0 : FIT_COORDS - 1]};}
      verdict: coverpoint filter_ok {bins fail = {0}; bins pass = {1};}
      entry_by_verdict: cross entry, verdict;
      window_edge: coverpoint filter_edge {bins at_window = {1}; bins past_window = {2};}
      saturation: coverpoint filter_saturation {bins high = {1}; bins low = {2};}
    endgroup

    covergroup filter_enable_cg;
      snapshot: coverpoint filter_snapshot {bins off = {0}; bins on = {1};}
      set_bit: coverpoint filter_set_enable {bins off = {0}; bins on = {1};}
      snapshot_by_set: cross snapshot, set_bit;
    endgroup

    function new();
      rate_cg = new();
      filter_verdict_cg = new();
      filter_enable_cg = new();
      kind_cg = new();
      five_param_cg = new();
      status_cg = new();
      rule_cg = new();
      error_cg = new();
      size_cg = new();
      usage_scan_cg = new();
      usage_read_cg = new();
    endfunction

    function void sample_trailer(logic [63:0] trailer);
      for (int i = 0; i < STATUS_W; i++) begin
        if (trailer[48+i]) begin
          status_bit = i;
          status_cg.sample();
        end
      end
      tracks = int'(trailer[22:16]);
      roads = int'(trailer[31:23]);
      combs = int'(trailer[41:32]);
      invalid_layers = int'(trailer[47:42]);
      size_cg.sample();
    endfunction

    function void sample_rate(bit cut, bit skipped, bit late);
      out_cut = cut;
      skipped_scan = skipped;
      held_late = late;
      rate_cg.sample();
    endfunction

    function void sample_track(stream_item track);
      five_param = track.five_param;
      set = track.set;
      param4 = int'(track.param4);
      chi2 = int'(track.chi2);
      kind_cg.sample();
      if (track.five_param) five_param_cg.sample();
    endfunction

    function void sample_filter(tb_tables tables, ref_event ev);
      foreach (ev.combs[c]) begin
        stream_item item = ev.combs[c];
        filter_verdict verdict;
        if (!tables.filter_known[item.set][FILTER_SEED_ENTRY]) continue;
        verdict =
            filter_check(tables, item.set, item.present, item.phi, item.z, ev.snap.filter_enable);
        filter_snapshot = ev.snap.filter_enable;
        filter_set_enable = tables.filter_enable[item.set];
        filter_enable_cg.sample();
        if (!verdict.filtered) continue;
        for (int entry = 0; entry < FIT_COORDS; entry++) begin
          longint magnitude = verdict.residual[entry] < 0 ? -verdict.residual[entry]
              : verdict.residual[entry];
          if (!verdict.checked[entry]) continue;
          filter_entry = entry;
          filter_ok = verdict.ok[entry];
          filter_edge = magnitude == verdict.window[entry] ? 1
              : magnitude == verdict.window[entry] + 1 ? 2 : 0;
          filter_saturation = !verdict.saturated[entry] ? 0 : verdict.residual[entry] > 0 ? 1 : 2;
          filter_verdict_cg.sample();
        end
      end
    endfunction

    function void sample_rule(int rule, int layer);
      this.rule  = rule;
      this.layer = layer;
      rule_cg.sample();
    endfunction

    function void sample_error(error_e kind, int layer);
      error_kind = int'(kind);
      this.layer = layer;
      error_cg.sample();
    endfunction

    // The first kind that applies, in this order
    static function int usage_kind(ref_event ev, int banks);
      if (ev.flushed) return USAGE_EVENT_FLUSHED;
      if (ev.seen_trailer[48+ST_ENC_DEADLINE]) return USAGE_EVENT_ENC_DEADLINE;
      if (ev.status[ST_INPUT_DEADLINE]) return USAGE_EVENT_INPUT_DEADLINE;
      if (ev.flags_set > ROAD_CAP) return USAGE_EVENT_ROAD_CAP;
      if (ev.snap.bank_enable != 16'((32'd1 << banks) - 1)) return USAGE_EVENT_MASKED;
      if (ev.flags_set > 0) return USAGE_EVENT_FLAGS;
      return USAGE_EVENT_NO_FLAGS;
    endfunction

    function void sample_usage_scan(ref_event ev, int banks);
      usage_setting = {ev.snap.usage_clear, ev.snap.usage_freeze};
      usage_event   = usage_kind(ev, banks);
      usage_scan_cg.sample();
    endfunction

    function void sample_usage_read(int kind, int value, int cycles);
      usage_read   = kind;
      usage_value  = value;
      usage_cycles = cycles;
      usage_read_cg.sample();
    endfunction

    function void report();
      $display(
          "COVERAGE status %0.1f%% rules %0.1f%% errors %0.1f%% sizes %0.1f%% usage scans %0.1f%% usage reads %0.1f%% kinds %0.1f%% five-parameter fields %0.1f%% rate %0.1f%% filter verdicts %0.1f%% filter enables %0.1f%%",
          status_cg.get_coverage(), rule_cg.get_coverage(), error_cg.get_coverage(),
          size_cg.get_coverage(), usage_scan_cg.get_coverage(), usage_read_cg.get_coverage(),
          kind_cg.get_coverage(), five_param_cg.get_coverage(), rate_cg.get_coverage(),
          filter_verdict_cg.get_coverage(), filter_enable_cg.get_coverage());
    endfunction
  endclass

  // ==========================================================================
  // STIMULUS OBJECTS
  // ==========================================================================
  // A straight-through track: one module, strip and z strip per layer
  class tb_track;
    int module_id[LAYERS];
    int strip[LAYERS];
    int zstrip[LAYERS];
    int ss[LAYERS];

    function logic [31:0] stub(int layer);
      return stub_word(module_id[layer], strip[layer], zstrip[layer], $urandom % 32);
    endfunction

    function logic [71:0] words(int code[LAYERS]);
      logic [71:0] result;
      for (int layer = 0; layer < LAYERS; layer++) begin
        result[12*layer+:12] = {2'(code[layer]), 10'(ss[layer])};
      end
      return result;
    endfunction

    function logic [71:0] exact_words();
      int code[LAYERS];
      foreach (code[layer]) code[layer] = 0;
      return words(code);
    endfunction
  endclass

  // Module maps of the sector
  class tb_geometry;
    int module_id[LAYERS][$];
    logic [47:0] entry[LAYERS][$];
    int outside_module[LAYERS];

    function void build(int per_layer);
      for (int layer = 0; layer < LAYERS; layer++) begin
        bit used[int];
        module_id[layer].delete();
        entry[layer].delete();
        while (module_id[layer].size() < per_layer + 1) begin
          int id = $urandom % MODULES;
          int phi_shift = 2 + $urandom % 3;
          int z_shift = 3 + $urandom % 5;  // 6 and 7 act as 5
          int zbits = 5 - (z_shift > 5 ? 5 : z_shift);
          int width = 128 + $urandom % 384;
          int phi_low = $urandom % (1024 - width);
          int span = (((width - 1) >> phi_shift) << zbits) + (31 >> (z_shift > 5 ? 5 : z_shift));
          int ss_base = span >= SS_MAX ? 0 : $urandom % (SS_MAX - span + 1);
          bit in_sector = module_id[layer].size() < per_layer;
          if (used.exists(id)) continue;
          used[id] = 1;
          if (!in_sector) outside_module[layer] = id;
          module_id[layer].push_back(id);
          entry[layer].push_back(map_entry(
                                 in_sector,
                                 phi_low,
                                 phi_low + width - 1,
                                 ss_base,
                                 phi_shift,
                                 z_shift,
                                 $urandom % 64,
                                 $urandom % 32
                                 ));
        end
      end
    endfunction

    function void map_beats(ref logic [127:0] beats[$]);
      for (int layer = 0; layer < LAYERS; layer++) begin
        foreach (module_id[layer][i])
        beats.push_back(map_beat(layer, module_id[layer][i], entry[layer][i]));
      end
    endfunction

    // A stub inside the window of a random module of the sector
    function logic [31:0] random_stub(int layer, output int ss);
      int phi;
      int z;
      forever begin
        int index = $urandom % (module_id[layer].size() - 1);
        logic [47:0] map = entry[layer][index];
        int low = int'(map[46:37]);
        int high = int'(map[36:27]);
        logic [31:0] word = stub_word(
            module_id[layer][index], low + $urandom % (high - low + 1), $urandom % 32, $urandom % 32
        );
        if (map_stub(map, word, ss, phi, z)) return word;
      end
    endfunction

    // A stub that the sector window discards
    function logic [31:0] sector_stub(int layer);
      if ($urandom % 2) begin
        return stub_word(outside_module[layer], $urandom % 1024, $urandom % 32, $urandom % 32);
      end else begin
        logic [47:0] map = entry[layer][0];
        int low = int'(map[46:37]);
        int high = int'(map[36:27]);
        int strip = low > 0 ? $urandom % low : high + 1;
        if (strip > 1023) strip = 0;
        return stub_word(module_id[layer][0], strip, $urandom % 32, $urandom % 32);
      end
    endfunction

    function tb_track random_track();
      tb_track track = new();
      for (int layer = 0; layer < LAYERS; layer++) begin
        int ss;
        logic [31:0] word = random_stub(layer, ss);
        track.module_id[layer] = int'(word[31:20]);
        track.strip[layer] = int'(word[19:10]);
        track.zstrip[layer] = int'(word[9:5]);
        track.ss[layer] = ss;
      end
      return track;
    endfunction
  endclass

  // One event on all six layers, with the start cycle of each layer
  class tb_event;
    logic [15:0] id;
    link_event layer[LAYERS];
    int skew[LAYERS];
    error_e error[LAYERS];

    function new(logic [15:0] id);
      this.id = id;
      for (int i = 0; i < LAYERS; i++) begin
        layer[i] = new(id);
        skew[i]  = 0;
        error[i] = ERR_NONE;
      end
    endfunction

    function void shuffle_stubs();
      for (int i = 0; i < LAYERS; i++) if (layer[i] != null) layer[i].stubs.shuffle();
    endfunction
  endclass

  // ==========================================================================
  // ENVIRONMENT
  // ==========================================================================
  class tb_env;
    virtual eam_tb_if vif;
    int banks;
    int patterns_per_bank;
    int lanes;
    int comb_cap;
    string test_name;

    tb_tables tables;
    ref_model model;
    tb_coverage coverage;
    tb_geometry geometry;
    bit axil_busy;

    longint now;
    longint watchdog_limit;
    int failures;
    int compared;
    int backpressure_percent;
    longint ready_low_first[$];  // track ready low from each first cycle to its last
    longint ready_low_last[$];
    int hold_for[int];  // by serial, cycles of low ready from the event's first presented record
    int hold_past_due[int];  // by serial, low ready from that record to this far past the due cycle
    int hold_at_due[int];  // by serial, low ready from the due cycle to this far past it
    bit timing_checks;
    bit hold_in_reset;
    int loader_gap_percent;
    bit check_counters_at_end;
    bit loose_stages;  // internal streams compared at the trailer, which tells of cuts
    bit dup_cut_allowed;  // dup may reach a default deadline where cut_at_defaults allows cuts
    bit cut_at_defaults[int];  // serials of events that may reach a default stage deadline
    bit internal_streams;  // cleared for a netlist, which has no monitor inside
    int overflow_events[LAYERS];

    bit road_taken[int];
    link_beat_t stub_queue[LAYERS][$];
    logic [127:0] loader_queue[$];
    bit loader_held;

    // Output monitor state
    logic [63:0] out_beats[$];
    bit out_held;
    logic [66:0] out_held_beat;
    bit trailer_seen;
    longint trailer_first;
    longint record_first;
    longint record_last;
    logic [15:0] trailer_ids[$];
    longint record_starts[$];  // first presentation of each record of the current event
    longint record_ends[$];  // cycle each record's second beat was taken
    bit out_stalled;  // a beat of the current event was presented and not taken
    longint previous_taken;  // cycle the previous trailer was taken, -1 after reset
    bit previous_held;  // the previous event's output was held by the stream
    bit dup_may_cut;  // bit 13 of the trailer being checked may come from dup's deadline
    int out_cuts;
    int trailers_late;
    int trailers_after_dup;  // trailers whose cycle dup's end of the event set
    int trailers_after_close;  // trailers whose cycle their input's close set
    bit keep_taken;
    logic [65:0] taken_beats[$];  // type and data of every beat taken, when keep_taken is set

    // Internal stream observations per slot
    stream_item road_obs[SLOTS][$];
    stream_item comb_obs[SLOTS][$];
    stream_item track_obs[SLOTS][$];
    stream_item verdict_obs[SLOTS][$];

    function new(virtual eam_tb_if vif, int banks, int patterns_per_bank, int lanes, int comb_cap,
                 string test_name);
      this.vif = vif;
      this.banks = banks;
      this.patterns_per_bank = patterns_per_bank;
      this.lanes = lanes;
      this.comb_cap = comb_cap;
      this.test_name = test_name;
      tables = new(banks, patterns_per_bank);
      model = new(tables, banks, patterns_per_bank, lanes, comb_cap);
      coverage = new();
      geometry = new();
      axil_busy = 0;
      now = 0;
      watchdog_limit = 200_000;
      failures = 0;
      compared = 0;
      backpressure_percent = 0;
      timing_checks = 1;
      hold_in_reset = 0;
      loader_gap_percent = 0;
      check_counters_at_end = 0;
      loose_stages = 0;
      dup_cut_allowed = 1;
      internal_streams = 1;
      foreach (overflow_events[layer]) overflow_events[layer] = 0;
      foreach (header_cycle[layer]) header_cycle[layer] = -1;
      write_open = 0;
      write_effect = -1;
      loader_held = 0;
      out_held = 0;
      trailer_seen = 0;
      trailers_late = 0;
      trailers_after_dup = 0;
      trailers_after_close = 0;
      out_cuts = 0;
      previous_taken = -1;
      previous_held = 0;
      out_stalled = 0;
      keep_taken = 0;
      reset_cycles_checked = 0;
      reset_starts_checked = 0;
      resets_driven = 0;
      reset_before = 0;
    endfunction

    function void fail(string text);
      failures++;
      if (failures <= MISMATCH_PRINT_LIMIT) $display("MISMATCH at cycle %0d: %s", now, text);
    endfunction

    // ------------------------------------------------------------------------
    // CLOCK LOOP
    // ------------------------------------------------------------------------
    task run_clock();
      forever begin
        @(posedge vif.clk);
        now++;
        sample_cycle();
        @(negedge vif.clk);
        drive_cycle();
      end
    endtask

    bit stub_moved[LAYERS];
    bit loader_moved;
    int reset_cycles_checked;
    int reset_starts_checked;  // first cycles of a reset after the first edge
    int resets_driven;  // by reset() and reset_in_traffic() with reset high before
    bit reset_before;  // reset low in the sample before
    bit write_open;  // write presented and not yet taken by the model
    logic [11:0] write_address;
    logic [31:0] write_data;
    longint write_effect;  // cycle in which the last write took effect
    longint header_cycle[LAYERS];  // last cycle in which a header moved on each layer

    function void sample_cycle();
      bit write_now;
      foreach (stub_moved[layer]) stub_moved[layer] = 0;
      loader_moved = 0;
      if (now > watchdog_limit) begin
        fail($sformatf("watchdog: test still running after %0d cycles", watchdog_limit));
        finish();
      end
      if (!vif.rst_n) begin
        // The first rising edge (now 1) is left out of the output check, because its sample
        // shows the outputs before any clock edge, when no reset edge has reached a register and
        // the registers hold their initial values (unknown, or random in Verilator). Only a
        // transfer is refused there. Every later reset cycle is checked in full, the first
        // cycle of every reset in mid-run included.
        if (now == 1) begin
          if ((vif.stub_tvalid & vif.stub_tready) !== '0
              || (vif.ld_tvalid === 1'b1 && vif.ld_tready === 1'b1)
              || (vif.trk_tvalid === 1'b1 && vif.trk_tready === 1'b1)
              || (vif.axil_awvalid === 1'b1 && vif.axil_awready === 1'b1)
              || (vif.axil_wvalid === 1'b1 && vif.axil_wready === 1'b1)
              || (vif.axil_arvalid === 1'b1 && vif.axil_arready === 1'b1)) begin
            fail($sformatf(
                 "a transfer moved at the first clock edge (stub %b, loader %b, AW %b, W %b, AR %b)",
                 vif.stub_tvalid & vif.stub_tready,
                 vif.ld_tvalid & vif.ld_tready,
                 vif.axil_awvalid & vif.axil_awready,
                 vif.axil_wvalid & vif.axil_wready,
                 vif.axil_arvalid & vif.axil_arready
                 ));
          end
          reset_before = 1;
          return;
        end
        if (!reset_before) reset_starts_checked++;
        reset_before = 1;
        reset_cycles_checked++;
        if (vif.stub_tready !== '0 || vif.ld_tready !== 1'b0 || vif.trk_tvalid !== 1'b0
            || vif.axil_awready !== 1'b0 || vif.axil_wready !== 1'b0
            || vif.axil_arready !== 1'b0 || vif.axil_bvalid !== 1'b0
            || vif.axil_rvalid !== 1'b0) begin
          fail($sformatf(
               "an output is not low during reset (track TVALID %b, BVALID %b, RVALID %b, stub TREADY %b, loader TREADY %b, AWREADY %b, WREADY %b, ARREADY %b)",
               vif.trk_tvalid,
               vif.axil_bvalid,
               vif.axil_rvalid,
               vif.stub_tready,
               vif.ld_tready,
               vif.axil_awready,
               vif.axil_wready,
               vif.axil_arready
               ));
        end
        return;
      end
      reset_before = 0;
      if (vif.stub_tready !== {LAYERS{1'b1}}) begin
        fail($sformatf("stub TREADY %b outside reset", vif.stub_tready));
      end

      model.begin_cycle(now);

      // Write taking effect, run bit first
      write_now = write_open && vif.axil_bvalid === 1'b1;
      if (write_now) begin
        write_open   = 0;
        write_effect = now;
        model.write_run(write_address, write_data);
      end

      // Loader
      if (vif.ld_tvalid && vif.ld_tready === 1'b1) begin
        string problem = model.loader_beat(vif.ld_tdata);
        if (problem != "") fail(problem);
        loader_moved = 1;
      end

      // Input: trailers and other beats, then the output, the flush, the input deadline, the
      // close of an input by its trailer, then headers in layer order, and the written settings
      // after them
      for (int layer = 0; layer < LAYERS; layer++) begin
        if (vif.stub_tvalid[layer] && vif.stub_tready[layer]) begin
          stub_moved[layer] = 1;
          if (vif.stub_tuser[layer] != BEAT_HEADER) begin
            model.beat(now, layer, vif.stub_tuser[layer], vif.stub_tdata[layer],
                       vif.stub_tlast[layer]);
          end
        end
      end
      sample_output();
      if (write_now) model.write_flush(write_address, write_data, now);
      model.deadlines(now);
      close_by_trailer();
      for (int layer = 0; layer < LAYERS; layer++) begin
        if (stub_moved[layer] && vif.stub_tuser[layer] == BEAT_HEADER) begin
          header_cycle[layer] = now;
          model.beat(now, layer, vif.stub_tuser[layer], vif.stub_tdata[layer],
                     vif.stub_tlast[layer]);
        end
      end
      if (write_now) model.write_settings(write_address, write_data, now);
      while (model.rule_log.size() > 0) begin
        coverage.sample_rule(int'(model.rule_log.pop_front()), model.rule_layer_log.pop_front());
      end
      while (model.problems.size() > 0) fail({"stimulus: ", model.problems.pop_front()});

      start_holds();
      drain_streams();
    endfunction

    task drive_cycle();
      if (!vif.rst_n && !hold_in_reset) begin
        vif.stub_tvalid = '0;
        vif.ld_tvalid   = 1'b0;
        vif.trk_tready  = 1'b0;
        return;
      end
      for (int layer = 0; layer < LAYERS; layer++) begin
        if (stub_moved[layer]) void'(stub_queue[layer].pop_front());
        if (stub_queue[layer].size() > 0 && stub_queue[layer][0].cycle <= now) begin
          vif.stub_tvalid[layer] = 1'b1;
          vif.stub_tdata[layer]  = stub_queue[layer][0].data;
          vif.stub_tuser[layer]  = stub_queue[layer][0].kind;
          vif.stub_tlast[layer]  = stub_queue[layer][0].last;
        end else begin
          vif.stub_tvalid[layer] = 1'b0;
          vif.stub_tdata[layer]  = 32'($urandom);
          vif.stub_tuser[layer]  = 2'($urandom);
          vif.stub_tlast[layer]  = 1'($urandom);
        end
      end
      if (loader_moved) begin
        void'(loader_queue.pop_front());
        loader_held = 0;
      end
      if (loader_queue.size() > 0
          && (loader_held || loader_gap_percent == 0 || ($urandom % 100) >= loader_gap_percent))
      begin
        vif.ld_tvalid = 1'b1;
        vif.ld_tdata  = loader_queue[0];
        vif.ld_tlast  = 1'($urandom);
        loader_held   = 1;
      end else begin
        vif.ld_tvalid = 1'b0;
      end
      vif.trk_tready = vif.rst_n
          && (backpressure_percent == 0 || ($urandom % 100) >= backpressure_percent)
          && !ready_held(now + 1);
    endtask

    function bit ready_held(longint cycle);
      foreach (ready_low_first[i]) begin
        if (cycle >= ready_low_first[i] && cycle <= ready_low_last[i]) return 1;
      end
      return 0;
    endfunction

    function void hold_ready(longint first, longint last);
      ready_low_first.push_back(first);
      ready_low_last.push_back(last);
      $display("%0d: track ready low from %0d to %0d", now, first, last);
    endfunction

    // Stretches of low track ready tied to events, started from the monitor of each cycle
    function void start_holds();
      foreach (model.busy[i]) begin
        ref_event ev = model.busy[i];
        if (hold_at_due.exists(ev.serial)) begin
          hold_ready(ev.due(), ev.due() + hold_at_due[ev.serial]);
          hold_at_due.delete(ev.serial);
        end
      end
      if (vif.trk_tvalid !== 1'b1 || vif.trk_tuser == OUT_TRAILER || model.busy.size() == 0) return;
      if (hold_for.exists(model.busy[0].serial)) begin
        hold_ready(now + 1, now + hold_for[model.busy[0].serial]);
        hold_for.delete(model.busy[0].serial);
      end
      if (hold_past_due.exists(model.busy[0].serial)) begin
        hold_ready(now + 1, model.busy[0].due() + hold_past_due[model.busy[0].serial]);
        hold_past_due.delete(model.busy[0].serial);
      end
    endfunction

    // ------------------------------------------------------------------------
    // RESET
    // ------------------------------------------------------------------------
    task reset();
      @(negedge vif.clk);
      if (vif.rst_n === 1'b1) resets_driven++;
      vif.rst_n = 1'b0;
      repeat (RESET_CYCLES) @(negedge vif.clk);
      model.reset();
      foreach (stub_queue[layer]) stub_queue[layer].delete();
      loader_queue.delete();
      loader_held = 0;
      forget_outputs();
      vif.rst_n = 1'b1;
    endtask

    function void forget_outputs();
      out_beats.delete();
      out_held = 0;
      trailer_seen = 0;
      record_starts.delete();
      record_ends.delete();
      out_stalled = 0;
      previous_taken = -1;
      previous_held = 0;
      foreach (road_obs[slot]) begin
        road_obs[slot].delete();
        comb_obs[slot].delete();
        track_obs[slot].delete();
        verdict_obs[slot].delete();
      end
      stream_sink::roads.delete();
      stream_sink::verdicts.delete();
      stream_sink::combs.delete();
      stream_sink::tracks.delete();
    endfunction

    // Reset alone in mid-traffic. The link sources are not reset, so they hold their beats
    // through it. Reset is driven at a rising edge, so it returns in the last cycle of reset
    // and the caller can queue accesses for the first cycle after it.
    task reset_in_traffic(int cycles);
      hold_in_reset = 1;
      @(posedge vif.clk);
      if (vif.rst_n === 1'b1) resets_driven++;
      vif.rst_n <= 1'b0;
      repeat (cycles) @(posedge vif.clk);
      model.reset();
      loader_queue.delete();
      loader_held = 0;
      forget_outputs();
      vif.rst_n <= 1'b1;
    endtask

    // ------------------------------------------------------------------------
    // AXI4-LITE DRIVER
    // ------------------------------------------------------------------------
    task axil_write(logic [11:0] address, logic [31:0] data);
      bit aw_done = 0;
      bit w_done = 0;
      int aw_delay = $urandom % 3;
      int w_delay = $urandom % 3;
      int cycles = 0;
      while (axil_busy) @(posedge vif.clk);
      axil_busy = 1;
      @(negedge vif.clk);
      open_write(address, data);
      vif.axil_awaddr = address;
      vif.axil_awprot = 3'($urandom);
      vif.axil_wdata  = data;
      vif.axil_wstrb  = 4'hF;
      while (!(aw_done && w_done)) begin
        if (!aw_done) vif.axil_awvalid = aw_delay == 0;
        if (!w_done) vif.axil_wvalid = w_delay == 0;
        if (aw_delay > 0) aw_delay--;
        if (w_delay > 0) w_delay--;
        @(posedge vif.clk);
        if (vif.axil_awvalid && vif.axil_awready) aw_done = 1;
        if (vif.axil_wvalid && vif.axil_wready) w_done = 1;
        @(negedge vif.clk);
        if (aw_done) vif.axil_awvalid = 1'b0;
        if (w_done) vif.axil_wvalid = 1'b0;
        if (++cycles > HANDSHAKE_LIMIT) begin
          fail($sformatf("AXI write to 0x%03h not taken", address));
          break;
        end
      end
      forever begin
        vif.axil_bready = ($urandom % 4) != 0;
        @(posedge vif.clk);
        if (vif.axil_bvalid && vif.axil_bready) begin
          if (vif.axil_bresp != 2'b00) fail($sformatf("write response %0d", vif.axil_bresp));
          break;
        end
        @(negedge vif.clk);
        if (++cycles > HANDSHAKE_LIMIT) begin
          fail($sformatf("AXI write response for 0x%03h missing", address));
          break;
        end
      end
      @(negedge vif.clk);
      close_write();
      vif.axil_bready = 1'b0;
      axil_busy = 0;
    endtask

    // The write is taken by sample_cycle in the cycle in which BVALID rises. The writer opens
    // it before it presents AW and W, and closes it at the falling edge after its response.
    function void open_write(logic [11:0] address, logic [31:0] data);
      write_open = 1;
      write_address = address;
      write_data = data;
    endfunction

    // A write without a response is still taken, so that the model follows the registers
    function void close_write();
      if (!write_open) return;
      write_open = 0;
      model.reg_write(write_address, write_data, now);
    endfunction

    task axil_read(logic [11:0] address, output logic [31:0] data);
      int delay = $urandom % 3;
      int cycles = 0;
      while (axil_busy) @(posedge vif.clk);
      axil_busy = 1;
      data = '0;
      @(negedge vif.clk);
      vif.axil_araddr = address;
      vif.axil_arprot = 3'($urandom);
      forever begin
        vif.axil_arvalid = delay == 0;
        if (delay > 0) delay--;
        @(posedge vif.clk);
        if (vif.axil_arvalid && vif.axil_arready) break;
        @(negedge vif.clk);
        if (++cycles > HANDSHAKE_LIMIT) begin
          fail($sformatf("AXI read of 0x%03h not taken", address));
          break;
        end
      end
      @(negedge vif.clk);
      vif.axil_arvalid = 1'b0;
      forever begin
        vif.axil_rready = ($urandom % 4) != 0;
        @(posedge vif.clk);
        if (vif.axil_rvalid && vif.axil_rready) begin
          data = vif.axil_rdata;
          if (vif.axil_rresp != 2'b00) fail($sformatf("read response %0d", vif.axil_rresp));
          break;
        end
        @(negedge vif.clk);
        if (++cycles > HANDSHAKE_LIMIT) begin
          fail($sformatf("AXI read data for 0x%03h missing", address));
          break;
        end
      end
      @(negedge vif.clk);
      vif.axil_rready = 1'b0;
      axil_busy = 0;
    endtask

    task expect_read(logic [11:0] address, logic [31:0] expected, string what);
      logic [31:0] data;
      axil_read(address, data);
      compared++;
      if (data !== expected) begin
        fail($sformatf(
             "%s: register 0x%03h reads 0x%08h, expected 0x%08h", what, address, data, expected));
      end
    endtask

    // ------------------------------------------------------------------------
    // LOADER
    // ------------------------------------------------------------------------
    task load(logic [127:0] beats[$]);
      int idle = 0;
      foreach (beats[i]) loader_queue.push_back(beats[i]);
      while (loader_queue.size() > 0) begin
        @(posedge vif.clk);
        if (++idle > 4 * HANDSHAKE_LIMIT + 2 * beats.size() + 4000) begin
          fail("loader beats not taken");
          loader_queue.delete();
        end
      end
      repeat (4) @(posedge vif.clk);
    endtask

    // ------------------------------------------------------------------------
    // OUTPUT MONITOR AND SCOREBOARD
    // ------------------------------------------------------------------------
    function void sample_output();
      logic [66:0] beat = {vif.trk_tuser, vif.trk_tlast, vif.trk_tdata};
      bit first_presented = !out_held;
      if (out_held && (!vif.trk_tvalid || beat !== out_held_beat)) begin
        fail("track stream beat dropped or changed before it was taken");
      end
      out_held = 0;
      if (vif.trk_tvalid !== 1'b1) return;
      if (model.busy.size() > 0) model.busy[0].output_started = 1;
      if (vif.trk_tuser == OUT_TRAILER && !trailer_seen) begin
        trailer_seen  = 1;
        trailer_first = now;
      end
      if (vif.trk_tuser == OUT_FIRST && first_presented) record_starts.push_back(now);
      if (!vif.trk_tready) begin
        out_stalled = 1;
        out_held = 1;
        out_held_beat = beat;
        return;
      end
      if (keep_taken) taken_beats.push_back({vif.trk_tuser, vif.trk_tdata});
      case (vif.trk_tuser)
        OUT_FIRST, OUT_SECOND: begin
          if (vif.trk_tlast) fail("TLAST on a record beat");
          if (vif.trk_tuser != (out_beats.size() % 2 == 0 ? OUT_FIRST : OUT_SECOND)) begin
            fail($sformatf("record beat of type %0d out of order", vif.trk_tuser));
          end
          if (out_beats.size() == 0) record_first = now;
          if (vif.trk_tuser == OUT_SECOND) record_ends.push_back(now);
          record_last = now;
          out_beats.push_back(vif.trk_tdata);
        end
        OUT_TRAILER: begin
          if (!vif.trk_tlast) fail("trailer without TLAST");
          check_trailer(vif.trk_tdata);
          out_beats.delete();
          record_starts.delete();
          record_ends.delete();
          out_stalled  = 0;
          trailer_seen = 0;
        end
        default: fail("track beat of type 3");
      endcase
    endfunction

    function string trailer_text(logic [63:0] trailer);
      return $sformatf(
          "ID 0x%04h tracks %0d roads %0d combs %0d invalid %b status %b",
          trailer[15:0],
          trailer[22:16],
          trailer[31:23],
          trailer[41:32],
          trailer[47:42],
          trailer[63:48]
      );
    endfunction

    function void check_trailer(logic [63:0] trailer);
      ref_event ev;
      logic [63:0] expected;
      logic [63:0] care = '1;
      bit late = trailer[48+ST_LATE];
      compared++;
      coverage.sample_trailer(trailer);
      // Two events may share an ID once the stale window has passed, as the model tells
      foreach (trailer_ids[i]) begin
        if (trailer_ids[i] == trailer[15:0] && trailer_ids.size() - i <= 8
            && (model.busy.size() == 0 || model.busy[0].id !== trailer[15:0])) begin
          fail($sformatf("event ID 0x%04h sent twice", trailer[15:0]));
        end
      end
      trailer_ids.push_back(trailer[15:0]);
      if (model.busy.size() == 0) begin
        fail({"trailer with no accepted event: ", trailer_text(trailer)});
        return;
      end
      ev = model.busy[0];
      if (ev.input_open) begin
        fail({ev.name(), ": trailer taken while its input is open"});
        model.trailer_close(ev, now);
      end

      // Trailer fields
      if (ev.flushed) begin
        expected = '0;
        expected[15:0] = ev.id;
        expected[48+ST_FLUSHED] = 1;
        care = '0;
        care[15:0] = '1;
        care[22:16] = '1;
        care[48+ST_FLUSHED] = 1;
        care[48+ST_ENC_DEADLINE] = 1;
        care[48+ST_COMB_DEADLINE] = 1;
        care[48+ST_DUP_DEADLINE] = 1;
      end else begin
        dup_may_cut = 0;
        if (loose_stages) settle_stages(ev, trailer, care);
        settle_output(ev, trailer);
        expected = ev.trailer_word();
        coverage.sample_filter(tables, ev);
      end
      care[48+ST_LATE] = 0;
      $display("%0d: %s trailer %s", now, ev.name(), trailer_text(trailer));
      if ((trailer & care) !== (expected & care)) begin
        fail($sformatf(
             "%s trailer\n    got      %s\n    expected %s",
             ev.name(),
             trailer_text(
                 trailer
             ),
             trailer_text(
                 expected
             )
             ));
      end

      // Records, a prefix of the kept list when the output was cut at the due cycle
      if (!ev.flushed || out_beats.size() > 0) begin
        int records = ev.flushed ? 0 : ev.records.size();
        if (out_beats.size() > records || out_beats.size() % 2 != 0
            || (out_beats.size() < records && !ev.out_cut)) begin
          fail($sformatf("%s: %0d record beats, expected %0d", ev.name(), out_beats.size(), records
               ));
        end
        for (int i = 0; i < out_beats.size() && i < records; i++) begin
          if (i % 2 == 1 && out_beats[i-1] === ev.records[i-1] && out_beats[i] === ev.records[i])
            coverage.sample_track(ev.kept[i/2]);
          if (out_beats[i] !== ev.records[i]) begin
            fail($sformatf(
                 "%s: record %0d beat %0d is 0x%016h, expected 0x%016h (%s)",
                 ev.name(),
                 i / 2,
                 i % 2,
                 out_beats[i],
                 ev.records[i],
                 ev.kept[i/2].track_text()
                 ));
          end
        end
      end

      // Timing. A trailer leaves at its due cycle unless its records, the previous trailer or
      // dup's end of the event hold it (trailer_cycle).
      ev.presented = trailer_first;
      ev.records_first = out_beats.size() > 0 ? record_first : -1;
      ev.records_last = out_beats.size() > 0 ? record_last : -1;
      ev.late_seen = late;
      ev.seen_records = out_beats;
      ev.seen_trailer = trailer;
      ev.taken = now;
      if (late) trailers_late++;
      begin
        bit held = out_stalled || (previous_held && previous_taken > ev.due() - 2);
        bit fixed_time = timing_checks || fixed_output_time(ev);
        longint expected = trailer_cycle(ev);
        longint unheld = ev.due();
        if (ev.settled() > unheld) unheld = ev.settled();
        coverage.sample_rate(0, 0, held && late);
        if (fixed_time && !held && trailer_first != unheld) begin
          fail($sformatf(
               "%s: trailer presented at %0d, due at %0d, input closed at %0d, and the track stream did not hold it",
               ev.name(),
               trailer_first,
               ev.due(),
               ev.t_close
               ));
        end else if (trailer_first != expected) begin
          fail($sformatf(
               "%s: trailer presented at %0d, expected at %0d, due at %0d",
               ev.name(),
               trailer_first,
               expected,
               ev.due()
               ));
        end
        if (late != (trailer_first > ev.due())) begin
          fail($sformatf(
               "%s: late bit %0d, presented at %0d, due at %0d",
               ev.name(),
               late,
               trailer_first,
               ev.due()
               ));
        end
        if (timing_checks && !held && ev.any_trailer
            && trailer_first - ev.last_trailer_cycle > LATENCY_BOUND) begin
          fail($sformatf(
               "%s: trailer %0d cycles after the last input trailer",
               ev.name(),
               trailer_first - ev.last_trailer_cycle
               ));
        end
        previous_held  = held;
        previous_taken = now;
      end

      // Internal streams of the event must be complete by now
      if (!ev.flushed && internal_streams) begin
        if (!ev.roads_checked) fail({ev.name(), ": road stream never closed the event"});
        if (!ev.combs_checked) fail({ev.name(), ": combination stream never closed the event"});
        if (!ev.tracks_checked) fail({ev.name(), ": fitter stream never closed the event"});
        if (road_obs[ev.slot].size() > 0 || comb_obs[ev.slot].size() > 0
            || track_obs[ev.slot].size() > 0) begin
          fail($sformatf(
               "%s: %0d roads, %0d combinations and %0d fitted tracks after the end markers",
               ev.name(),
               road_obs[ev.slot].size(),
               comb_obs[ev.slot].size(),
               track_obs[ev.slot].size()
               ));
        end
      end
      if (!ev.flushed && internal_streams) compare_verdicts(ev);
      road_obs[ev.slot].delete();
      comb_obs[ev.slot].delete();
      track_obs[ev.slot].delete();
      verdict_obs[ev.slot].delete();
      model.release_oldest();
    endfunction

    // An output latency past every stage deadline leaves the stages done by the due cycle
    function bit fixed_output_time(ref_event ev);
      int latest = int'(ev.snap.input_deadline);
      if (int'(ev.snap.enc_deadline) > latest) latest = int'(ev.snap.enc_deadline);
      if (int'(ev.snap.comb_deadline) > latest) latest = int'(ev.snap.comb_deadline);
      if (int'(ev.snap.dup_deadline) > latest) latest = int'(ev.snap.dup_deadline);
      return int'(ev.snap.out_latency) >= latest + STAGE_MARGIN;
    endfunction

    // A trailer is presented at its due cycle, or later in the cycle after the last record beat
    // or the previous trailer is taken. When dup ends the event in or after the cycle the
    // previous trailer is taken, it also waits TRAILER_END_LAG cycles from that end. A netlist
    // has no dup monitor, so there the trailer must not wait for dup at all. The trailer then
    // waits until CLOSE_LAG cycles after its input closed.
    function longint trailer_cycle(ref_event ev);
      longint cycle = ev.due();
      longint dup_end = dup_timing::end_out_at[ev.slot];
      if (previous_taken >= 0 && previous_taken + 1 > cycle) cycle = previous_taken + 1;
      if (out_beats.size() > 0 && record_last + 1 > cycle) cycle = record_last + 1;
      if (internal_streams) begin
        if (dup_end < ev.t_open) begin
          fail({ev.name(), ": trailer without dup's end of the event"});
        end else if (dup_end >= previous_taken && dup_end + TRAILER_END_LAG > cycle) begin
          cycle = dup_end + TRAILER_END_LAG;
          trailers_after_dup++;
          $display("%0d: %s trailer waits for dup's end at %0d", now, ev.name(), dup_end);
        end
      end
      ev.unsettled = cycle;
      if (ev.settled() > cycle) begin
        cycle = ev.settled();
        trailers_after_close++;
        $display("%0d: %s trailer waits for its input's close at %0d", now, ev.name(), ev.t_close);
      end
      return cycle;
    endfunction

    // Cycle in which the other rules would present the trailer of the oldest busy event, as far
    // as the stream has shown it by now, or -1 while a record may still come or dup has not
    // ended the event. Records start by D - 2, so past D only a record in flight can follow.
    function longint presentable(ref_event ev);
      longint cycle = ev.due();
      longint dup_end = dup_timing::end_out_at[ev.slot];
      if (now < cycle || out_held || out_beats.size() % 2 != 0) return -1;
      if (previous_taken >= 0 && previous_taken + 1 > cycle) cycle = previous_taken + 1;
      if (out_beats.size() > 0 && record_last + 1 > cycle) cycle = record_last + 1;
      if (internal_streams) begin
        if (dup_end < ev.t_open) return -1;
        if (dup_end >= previous_taken && dup_end + TRAILER_END_LAG > cycle) begin
          cycle = dup_end + TRAILER_END_LAG;
        end
      end
      return cycle;
    endfunction

    // An input still open in the cycle in which the other rules would present its trailer is
    // closed by the trailer in that cycle
    function void close_by_trailer();
      ref_event ev;
      longint   cycle;
      if (model.busy.size() == 0 || !model.busy[0].input_open) return;
      ev = model.busy[0];
      cycle = presentable(ev);
      if (cycle < 0 || now < cycle) return;
      if (now > cycle)
        fail($sformatf("%s: input closed by its trailer at %0d, after %0d", ev.name(), now, cycle));
      $display("%0d: %s input closed by its trailer", now, ev.name());
      model.trailer_close(ev, now);
    endfunction

    // Cycle in which record k of the current event must first be presented, on the stream as
    // it was, from the cycle dup handed its track to out. The first record waits for the
    // previous trailer to be taken, every later one for the second beat before it.
    function longint record_start(int k, longint handed);
      longint start;
      if (k == 0) begin
        start = handed + FIRST_RECORD_LAG;
        if (previous_taken >= 0 && previous_taken + FIRST_RECORD_LAG > start) begin
          start = previous_taken + FIRST_RECORD_LAG;
        end
      end else begin
        start = handed + NEXT_RECORD_LAG;
        if (record_ends[k-1] + 1 > start) start = record_ends[k-1] + 1;
      end
      return start;
    endfunction

    // Records not started by D - 2 are dropped, and the trailer counts those sent with bit 13.
    // Every record sent must start exactly at record_start, and the first one left out must
    // have had its start after D - 2. A record whose track dup never handed on cannot start, so
    // it is left out by dup's deadline or by out's discard, which reaches dup at D - 1 at the
    // earliest.
    function void settle_output(ref_event ev, logic [63:0] trailer);
      int sent = out_beats.size() / 2;
      longint last_start = ev.due() - 2;
      longint dup_end = dup_timing::end_out_at[ev.slot];
      bit timed = internal_streams && dup_end >= ev.t_open;
      longint handed[$];
      if (timed) handed = dup_timing::handed_at[ev.slot];
      ev.out_cut = 0;
      ev.sent_records = -1;

      // Records sent
      foreach (record_starts[i]) begin
        if (record_starts[i] > last_start) begin
          fail($sformatf(
               "%s: records %0d to %0d started from %0d, after D - 2 = %0d",
               ev.name(),
               i,
               record_starts.size() - 1,
               record_starts[i],
               last_start
               ));
          break;
        end
      end
      if (timed && sent > handed.size()) begin
        fail($sformatf(
             "%s: %0d records sent, %0d tracks handed on by dup", ev.name(), sent, handed.size()));
      end else if (timed) begin
        int waited = 0;  // records whose start was set by dup's hand-over
        for (int k = 0; k < sent; k++) begin
          longint start = record_start(k, handed[k]);
          if (k == 0 ? handed[k] > previous_taken : start > record_ends[k-1] + 1) waited++;
          if (record_starts[k] != start) begin
            fail($sformatf(
                 "%s: record %0d started at %0d, expected at %0d (track handed on at %0d)",
                 ev.name(),
                 k,
                 record_starts[k],
                 start,
                 handed[k]
                 ));
            break;
          end
        end
        if (waited > 0) $display("%0d: %s %0d records waited for dup", now, ev.name(), waited);
      end

      // Records left out
      if (out_beats.size() < ev.records.size() || handed.size() > sent) begin
        ev.out_cut = 1;
        ev.sent_records = sent;
        out_cuts++;
        coverage.sample_rate(1, 0, 0);
        $display("%0d: %s output cut after %0d records, %0d kept by the model and %0d by dup", now,
                 ev.name(), sent, ev.records.size() / 2, handed.size());
        if (!timed) begin
          fail({ev.name(), ": output cut, and dup's timing of the event is not known"});
        end else if (sent < handed.size()) begin
          longint start = record_start(sent, handed[sent]);
          if (start <= last_start) begin
            fail($sformatf(
                 "%s: %0d of %0d records sent, though record %0d could start at %0d, by D - 2 = %0d",
                 ev.name(),
                 sent,
                 ev.records.size() / 2,
                 sent,
                 start,
                 last_start
                 ));
          end
        end else if (dup_end < ev.due() - 1 && !dup_may_cut) begin
          fail($sformatf(
               "%s: dup ended the event at %0d after %0d of %0d records, before out's cut",
               ev.name(),
               dup_end,
               sent,
               ev.records.size() / 2
               ));
        end
      end
      if (ev.out_cut || (dup_may_cut && trailer[48+ST_DUP_DEADLINE])) begin
        model.event_counter[EC_DUP_DEADLINE]++;
      end
    endfunction

    // ------------------------------------------------------------------------
    // INTERNAL STREAMS
    // ------------------------------------------------------------------------
    // An event that reaches its encoder deadline before its input closes passes every stage
    // with no work, so its streams may end with no item before the close
    function ref_event stream_event(int slot, string stream, int items);
      ref_event ev = model.slot_event[slot];
      if (ev == null) begin
        fail($sformatf("%s stream ends an event in free slot %0d", stream, slot));
      end else if (!ev.computed && !ev.flushed && loose_stages && items == 0
                   && now >= ev.t_open + longint'(ev.snap.enc_deadline)) begin
        $display("%0d: %s %s stream ends the event at its encoder deadline", now, ev.name(),
                 stream);
      end else if (!ev.computed && !ev.flushed) begin
        fail($sformatf("%s: %s stream ends the event before its input closed", ev.name(), stream));
        ev = null;
      end
      return ev;
    endfunction

    function void drain_streams();
      while (stream_sink::roads.size() > 0) begin
        stream_item item = stream_sink::roads.pop_front();
        if (item.slot >= SLOTS) continue;
        if (!item.last) road_obs[item.slot].push_back(item);
        else check_roads(item.slot);
      end
      while (stream_sink::combs.size() > 0) begin
        stream_item item = stream_sink::combs.pop_front();
        if (!item.last) comb_obs[item.slot].push_back(item);
        else check_combs(item.slot, 0);
      end
      while (stream_sink::verdicts.size() > 0) begin
        stream_item item = stream_sink::verdicts.pop_front();
        verdict_obs[item.slot].push_back(item);
      end
      while (stream_sink::tracks.size() > 0) begin
        stream_item item = stream_sink::tracks.pop_front();
        if (!item.last) track_obs[item.slot].push_back(item);
        else check_combs(item.slot, 1);
      end
    endfunction

    // Each combination that reached a filter against the model's veto, whatever its chi-square.
    // An event cut at the comb deadline may have fewer.
    function void compare_verdicts(ref_event ev);
      stream_item seen[$] = verdict_obs[ev.slot];
      bit used[int];
      bit cut = ev.seen_trailer[48+ST_COMB_DEADLINE];
      compared++;
      if (seen.size() > ev.combs.size() || (!cut && seen.size() != ev.combs.size())) begin
        fail($sformatf(
             "%s: %0d combinations through the filters, expected %0d",
             ev.name(),
             seen.size(),
             ev.combs.size()
             ));
      end
      foreach (seen[i]) begin
        int match = -1;
        foreach (ev.combs[c]) begin
          if (!used.exists(c) && same_combo(seen[i], ev.combs[c], 0, 1)) begin
            match = c;
            break;
          end
        end
        if (match < 0) begin
          fail($sformatf(
               "%s: filtered combination of no expected one: %s", ev.name(), seen[i].combo_text()));
          continue;
        end
        used[match] = 1;
        if (seen[i].veto != ev.combs[match].veto) begin
          fail($sformatf(
               "%s: veto %0d, expected %0d for %s",
               ev.name(),
               seen[i].veto,
               ev.combs[match].veto,
               ev.combs[match].track_text()
               ));
        end
      end
    endfunction

    function void check_roads(int slot);
      ref_event ev = stream_event(slot, "road", road_obs[slot].size());
      stream_item seen[$] = road_obs[slot];
      road_obs[slot].delete();
      if (ev == null) return;
      if (ev.flushed) return;
      ev.roads_checked = 1;
      if (loose_stages) ev.seen_roads = seen;
      else compare_roads(ev, seen);
    endfunction

    function void compare_roads(ref_event ev, stream_item seen[$]);
      compared++;
      if (seen.size() != ev.roads.size()) begin
        fail($sformatf("%s: %0d roads, expected %0d", ev.name(), seen.size(), ev.roads.size()));
      end
      for (int i = 0; i < seen.size() && i < ev.roads.size(); i++) begin
        logic [5:0] care = ev.road_care[i];
        if (seen[i].road != ev.roads[i].road
            || (seen[i].matched & care) !== (ev.roads[i].matched & care)) begin
          fail($sformatf(
               "%s: road %0d is %0d matched %b, expected %0d matched %b (care %b)",
               ev.name(),
               i,
               seen[i].road,
               seen[i].matched,
               ev.roads[i].road,
               ev.roads[i].matched,
               care
               ));
          break;
        end
      end
    endfunction

    function bit same_combo(stream_item seen, stream_item expected, bit with_fit,
                            bit stubs_only = 0);
      if (seen.road != expected.road || seen.index != expected.index || seen.set != expected.set
          || seen.left_out != expected.left_out || seen.present !== expected.present) begin
        return 0;
      end
      for (int layer = 0; layer < LAYERS; layer++) begin
        if (!expected.present[layer]) continue;
        if (seen.stub[layer] != expected.stub[layer]) return 0;
        if (!with_fit && !stubs_only && (seen.phi[layer] != expected.phi[layer]
            || seen.z[layer] != expected.z[layer])) begin
          return 0;
        end
      end
      if (with_fit) begin
        for (int k = 0; k < FIT_PARAMS; k++) if (seen.param[k] != expected.param[k]) return 0;
        if (seen.chi2 != expected.chi2 || seen.pass != expected.pass) return 0;
        if (seen.five_param != expected.five_param || seen.param4 != expected.param4) return 0;
      end
      return 1;
    endfunction

    function void check_combs(int slot, bit with_fit);
      string stream = with_fit ? "fitter" : "combination";
      ref_event ev = stream_event(
          slot, stream, with_fit ? track_obs[slot].size() : comb_obs[slot].size()
      );
      stream_item seen[$];
      if (with_fit) begin
        seen = track_obs[slot];
        track_obs[slot].delete();
      end else begin
        seen = comb_obs[slot];
        comb_obs[slot].delete();
      end
      if (ev == null) return;
      if (ev.flushed) return;
      if (with_fit) ev.tracks_checked = 1;
      else ev.combs_checked = 1;
      if (!loose_stages) void'(compare_combs(ev, seen, with_fit, 0));
      else if (with_fit) ev.seen_tracks = seen;
      else ev.seen_combs = seen;
    endfunction

    // With cut set, every lane may stop short of the model's sequence; returns 1 when one did
    function bit compare_combs(ref_event ev, stream_item seen[$], bit with_fit, bit cut);
      string stream = with_fit ? "fitter" : "combination";
      bit short = 0;
      compared++;
      if (seen.size() > ev.combs.size() || (!cut && seen.size() != ev.combs.size())) begin
        fail($sformatf(
             "%s: %0d items on the %s stream, expected %0d",
             ev.name(),
             seen.size(),
             stream,
             ev.combs.size()
             ));
      end
      for (int lane = 0; lane < lanes; lane++) begin
        stream_item seen_lane[$];
        stream_item expected_lane[$];
        foreach (seen[i]) if (seen[i].lane == lane) seen_lane.push_back(seen[i]);
        foreach (ev.combs[i]) if (ev.combs[i].lane == lane) expected_lane.push_back(ev.combs[i]);
        if (seen_lane.size() < expected_lane.size()) short = 1;
        if (cut && seen_lane.size() > expected_lane.size()) begin
          fail($sformatf(
               "%s: %0d items on %s lane %0d, expected at most %0d",
               ev.name(),
               seen_lane.size(),
               stream,
               lane,
               expected_lane.size()
               ));
        end
        for (int i = 0; i < seen_lane.size() && i < expected_lane.size(); i++) begin
          if (!same_combo(seen_lane[i], expected_lane[i], with_fit)) begin
            fail($sformatf(
                 "%s: %s lane %0d item %0d\n    got      %s\n    expected %s",
                 ev.name(),
                 stream,
                 lane,
                 i,
                 with_fit ? seen_lane[i].track_text() : seen_lane[i].combo_text(),
                 with_fit ? expected_lane[i].track_text() : expected_lane[i].combo_text()
                 ));
            break;
          end
        end
      end
      return short;
    endfunction

    // ------------------------------------------------------------------------
    // CUT AND OVERFLOWED EVENTS
    // ------------------------------------------------------------------------
    // A stage at its deadline drops the rest of its work: the encoder sends the model's roads
    // with some left out, each comb lane sends a prefix of its sequence, and duplicate removal
    // stops after a prefix of the tracks in combination order. The stages after a cut work
    // exactly on what reached them. A broadcast overflow is found from the trailer's mask, and
    // the event is worked out again with that layer invalid.
    function void settle_stages(ref_event ev, logic [63:0] trailer, ref logic [63:0] care);
      regs_t defaults = reset_regs(banks);
      logic [9:0] deadline[3] = '{
          ev.snap.enc_deadline,
          ev.snap.comb_deadline,
          ev.snap.dup_deadline
      };
      logic [9:0] standard[3] = '{
          defaults.enc_deadline,
          defaults.comb_deadline,
          defaults.dup_deadline
      };
      bit cut[3];
      int full_roads = ev.roads.size();
      int full_combs = ev.combs.size();
      int full_records = ev.records.size() / 2;
      for (int stage = 0; stage < 3; stage++) begin
        // Without the timing checks the stream is held or runs above the event rate, and then
        // a stage can reach any deadline
        bit may_cut = deadline[stage] < standard[stage] || !timing_checks || cut_at_defaults.exists(
            ev.serial
        );
        if (stage == 2 && !dup_cut_allowed && deadline[stage] >= standard[stage]) may_cut = 0;
        cut[stage] = trailer[48+ST_ENC_DEADLINE+stage];

        // Bit 13 without a reachable dup deadline comes from the output cut
        if (stage == 2) begin
          dup_may_cut = may_cut;
          cut[stage] &= may_cut;
          if (may_cut) care[48+ST_DUP_DEADLINE] = 0;
          continue;
        end
        if (cut[stage] && !may_cut) begin
          fail($sformatf(
               "%s: deadline bit %0d set with the stage deadline at %0d",
               ev.name(),
               ST_ENC_DEADLINE + stage,
               deadline[stage]
               ));
        end
        if (cut[stage]) model.event_counter[EC_ENC_DEADLINE+stage]++;
        if (may_cut) care[48+ST_ENC_DEADLINE+stage] = 0;
      end
      if (cut[0] || cut[1] || cut[2]) begin
        for (int bit_index = ST_ROAD_CAP; bit_index <= ST_TRACK_CAP; bit_index++) begin
          care[48+bit_index] = 0;
        end
        for (int c = EC_ROAD_CAP; c <= EC_TRACK_CAP; c++) model.event_uncertain[c] = 1;
        model.event_uncertain[EC_UNFITTABLE] = 1;
      end

      // Broadcast overflow
      if (trailer[48+ST_FIFO_OVERFLOW]) begin
        logic [5:0] overflowed = trailer[47:42] & ev.valid_mask;
        if (overflowed == '0) begin
          fail({ev.name(), ": FIFO overflow bit without a layer made invalid"});
        end else begin
          for (int layer = 0; layer < LAYERS; layer++) overflow_events[layer] += overflowed[layer];
          model.recompute(ev, overflowed);
          $display("%0d: %s overflowed on layers %b", now, ev.name(), overflowed);
        end
        ev.status[ST_FIFO_OVERFLOW] = 1;
      end

      // Roads, combinations and fits
      if (cut[0]) cut_roads(ev, ev.seen_roads);
      else compare_roads(ev, ev.seen_roads);
      if (compare_combs(ev, ev.seen_combs, 0, cut[1])) keep_seen_combs(ev, ev.seen_combs);
      if (cut[1]) begin
        compared++;
        care[41:32] = '0;
        if (int'(trailer[41:32]) < ev.combs.size() || int'(trailer[41:32]) > ev.granted) begin
          fail($sformatf(
               "%s: %0d combinations in the trailer, %0d sent and %0d to grant",
               ev.name(),
               trailer[41:32],
               ev.combs.size(),
               ev.granted
               ));
        end
      end
      void'(compare_combs(ev, ev.seen_tracks, 1, 0));

      // Kept tracks
      model.deduplicate(ev);
      if (cut[2] && !model.dedup_prefix(ev, out_beats)) begin
        fail({ev.name(), ": records are not the kept list after any prefix of the tracks"});
      end
      if (cut[0] || cut[1] || cut[2]) begin
        $display(
            "%0d: %s cut by stages %b: roads %0d of %0d, combinations %0d of %0d, records %0d of %0d",
            now, ev.name(), {cut[2], cut[1], cut[0]}, ev.roads.size(), full_roads, ev.combs.size(),
            full_combs, out_beats.size() / 2, full_records);
      end
    endfunction

    // The reported roads must be the model's in order; comb then grants to those alone
    function void cut_roads(ref_event ev, stream_item seen[$]);
      int reported[$];
      int next = 0;
      stream_item roads[$];
      logic [5:0] road_care[$];
      int first[$];
      int count[$];
      compared++;
      foreach (seen[i]) begin
        while (next < ev.roads.size() && ev.roads[next].road != seen[i].road) next++;
        if (next == ev.roads.size()) begin
          fail($sformatf(
               "%s: reported road %0d (number %0d) is not among the model's roads in order",
               ev.name(),
               seen[i].road,
               i
               ));
          return;
        end
        if ((seen[i].matched & ev.road_care[next] & ~ev.roads[next].matched) != '0) begin
          fail($sformatf(
               "%s: road %0d matched %b, the model matched %b",
               ev.name(),
               seen[i].road,
               seen[i].matched,
               ev.roads[next].matched
               ));
        end
        reported.push_back(next);
        next++;
      end
      model.grant(ev, reported);
      foreach (reported[n]) begin
        roads.push_back(ev.roads[reported[n]]);
        road_care.push_back(ev.road_care[reported[n]]);
        first.push_back(ev.wanted_first[reported[n]]);
        count.push_back(ev.wanted_count[reported[n]]);
      end
      ev.roads = roads;
      ev.road_care = road_care;
      ev.wanted_first = first;
      ev.wanted_count = count;
    endfunction

    // Keeps the combinations that the lanes sent, in combination order
    function void keep_seen_combs(ref_event ev, stream_item seen[$]);
      int sent[MAX_LANES];
      int taken[MAX_LANES];
      stream_item combs[$];
      foreach (sent[lane]) begin
        sent[lane]  = 0;
        taken[lane] = 0;
      end
      foreach (seen[i]) sent[seen[i].lane]++;
      foreach (ev.combs[i]) begin
        int lane = ev.combs[i].lane;
        if (taken[lane] < sent[lane]) combs.push_back(ev.combs[i]);
        taken[lane]++;
      end
      ev.combs = combs;
    endfunction

    // ------------------------------------------------------------------------
    // SETUP HELPERS
    // ------------------------------------------------------------------------
    function void constant_beats(ref logic [127:0] beats[$], input int style);
      for (int set = 0; set < FIT_SETS; set++) begin
        for (int row = 0; row < FIT_ROWS; row++) begin
          for (int group = 0; group < FIT_GROUPS; group++) begin
            logic [95:0] data = '0;
            if (group == FIT_GROUPS - 1) begin
              longint offset = row < FIT_PARAMS ? $signed(
                  $urandom
              ) <<< 3 : longint'($signed(
                  $urandom % 2_000_001
              )) - 1_000_000;
              data[35:0] = 36'(offset);
            end else begin
              for (int i = 0; i < GROUP_COEFS; i++) begin
                longint coef;
                if (style == 0)
                  coef = row < FIT_PARAMS ? longint'($signed(
                      $urandom % 8193
                  )) - 4096 : longint'($urandom % 7) - 3;
                else if (style == 1) coef = longint'($signed($urandom)) >>> 14;
                else coef = longint'($urandom % 5) - 2;
                data[18*i+:18] = 18'(coef);
              end
            end
            beats.push_back(const_beat(set, row, group, data));
          end
        end
      end
    endfunction

    function void hot_beats(ref logic [127:0] beats[$], int hot_per_layer);
      for (int layer = 0; layer < LAYERS; layer++) begin
        logic [63:0] mask[HOT_WORDS];
        foreach (mask[w]) mask[w] = '0;
        for (int i = 0; i < hot_per_layer; i++) begin
          int ss;
          void'(geometry.random_stub(layer, ss));
          mask[ss/HOT_WORD_W][ss%HOT_WORD_W] = 1'b1;
        end
        for (int w = 0; w < HOT_WORDS; w++) beats.push_back(hot_beat(layer, w, mask[w]));
      end
    endfunction

    // Reset, load maps, hot masks and constants, and set run
    task setup(int modules_per_layer, int hot_per_layer, int constant_style);
      logic [127:0] beats[$];
      reset();
      repeat (4) @(posedge vif.clk);
      geometry.build(modules_per_layer);
      geometry.map_beats(beats);
      hot_beats(beats, hot_per_layer);
      constant_beats(beats, constant_style);
      load(beats);
    endtask

    task set_run(bit run);
      axil_write(REG_CTRL, {31'd0, run});
    endtask

    function int random_road();
      return $urandom % (banks * patterns_per_bank);
    endfunction

    task load_patterns(tb_track tracks[$], ref int roads[$], input int code_mix);
      logic [127:0] beats[$];
      roads.delete();
      foreach (tracks[i]) begin
        int road;
        int code [LAYERS];
        do road = random_road(); while (road_taken.exists(road));
        road_taken[road] = 1;
        foreach (code[layer]) begin
          int pick = $urandom % 100;
          code[layer] = pick < code_mix ? 1 + $urandom % 2 : 0;
        end
        roads.push_back(road);
        beats.push_back(pattern_beat(road, tracks[i].words(code), 1'b1));
      end
      load(beats);
    endtask

    function bit hot(int layer, int ss);
      return tables.hot_strip(layer, ss);
    endfunction

    // Stubs of the tracks on every layer, noise stubs, and no stub in a hot strip
    function tb_event make_event(logic [15:0] id, tb_track tracks[$], int noise, int skew_max);
      tb_event ev = new(id);
      for (int layer = 0; layer < LAYERS; layer++) begin
        foreach (tracks[i]) begin
          if (!hot(layer, tracks[i].ss[layer]))
            ev.layer[layer].stubs.push_back(tracks[i].stub(layer));
        end
        for (int i = 0; i < noise; i++) begin
          int ss;
          logic [31:0] word = geometry.random_stub(layer, ss);
          if (!hot(layer, ss)) ev.layer[layer].stubs.push_back(word);
        end
        ev.skew[layer] = skew_max > 0 ? $urandom % (skew_max + 1) : 0;
      end
      ev.shuffle_stubs();
      return ev;
    endfunction

    // Queues the beats of every layer, starting at start + skew
    function void send(tb_event ev, longint start);
      for (int layer = 0; layer < LAYERS; layer++) begin
        link_beat_t beats[$];
        longint first = start + ev.skew[layer];

        // A silent layer is covered too, though it sends nothing
        if (ev.error[layer] != ERR_NONE) coverage.sample_error(ev.error[layer], layer);
        if (ev.layer[layer] == null) continue;
        if (stub_queue[layer].size() > 0 && stub_queue[layer][$].cycle >= first) begin
          first = stub_queue[layer][$].cycle + 1;
        end
        void'(ev.layer[layer].build(first, beats));
        foreach (beats[i]) stub_queue[layer].push_back(beats[i]);
        if (ev.error[layer] != ERR_NONE) begin
          $display("%0d: ID 0x%04h layer %0d sends %s from cycle %0d", now, ev.id, layer,
                   ev.error[layer].name(), first);
        end
      end
    endfunction

    function bit inputs_idle();
      foreach (stub_queue[layer]) if (stub_queue[layer].size() > 0) return 0;
      return 1;
    endfunction

    task wait_until(longint cycle);
      while (now < cycle) @(posedge vif.clk);
    endtask

    task wait_inputs();
      while (!inputs_idle()) @(posedge vif.clk);
    endtask

    // Waits until the inputs are sent and every accepted event has its trailer
    task drain(int extra = 50);
      int idle = 0;
      wait_inputs();
      while (model.busy.size() > 0) begin
        @(posedge vif.clk);
        if (++idle > 20_000) begin
          fail($sformatf(
               "%0d events never sent their trailer, oldest %s",
               model.busy.size(),
               model.busy[0].name()
               ));
          break;
        end
      end
      repeat (extra) @(posedge vif.clk);
    endtask

    // ------------------------------------------------------------------------
    // COUNTERS
    // ------------------------------------------------------------------------
    task check_counters();
      logic [31:0] value;
      for (int layer = 0; layer < LAYERS; layer++) begin
        for (int c = 0; c < LAYER_CLASSES; c++) begin
          if (model.layer_uncertain[layer][c] || c == LC_OVERFLOW) continue;
          axil_read(REG_LAYER_COUNTERS + 12'(layer) * REG_LAYER_STRIDE + 12'(4 * c), value);
          compared++;
          if (longint'(value) != model.layer_counter[layer][c]) begin
            fail($sformatf(
                 "layer %0d counter %0d is %0d, expected %0d",
                 layer,
                 c,
                 value,
                 model.layer_counter[layer][c]
                 ));
          end
        end
      end
      foreach (model.event_counter[c]) begin
        if (model.event_uncertain[c] || c == EC_LATE) continue;
        if (c >= EC_HIGH_WATER && c != EC_NOT_SCANNED && c != EC_VETOED) continue;
        axil_read(REG_EVENT_COUNTERS + 12'(4 * c), value);
        compared++;
        if (c == EC_NOT_SCANNED) begin
          check_not_scanned(value, "counters");
          continue;
        end
        if (model.event_extra[c] > 0) begin
          if (longint'(value) < model.event_counter[c]
              || longint'(value) > model.event_counter[c] + model.event_extra[c]) begin
            fail($sformatf(
                 "event counter %0d is %0d, expected %0d to %0d",
                 c,
                 value,
                 model.event_counter[c],
                 model.event_counter[c] + model.event_extra[c]
                 ));
          end
          continue;
        end
        if (longint'(value) != model.event_counter[c]) begin
          fail($sformatf("event counter %0d is %0d, expected %0d", c, value, model.event_counter[c]
               ));
        end
      end
    endtask

    // Frozen events are counted exactly, and events that may have been skipped once at most
    function void check_not_scanned(logic [31:0] value, string what);
      coverage.sample_rate(0, longint'(value) > model.event_counter[EC_NOT_SCANNED], 0);
      if (!model.not_scanned_ok(longint'(value))) begin
        fail($sformatf(
             "%s: events not scanned %0d, expected %s", what, value, model.not_scanned_text()));
      end
    endfunction

    // ------------------------------------------------------------------------
    // END OF TEST
    // ------------------------------------------------------------------------
    function void finish();
      foreach (road_obs[slot]) begin
        if (road_obs[slot].size() > 0 || comb_obs[slot].size() > 0 || track_obs[slot].size() > 0)
        begin
          fail($sformatf("slot %0d has stream items of no event", slot));
        end
      end
      if (model.busy.size() > 0) fail($sformatf("%0d events without trailer", model.busy.size()));
      if (stream_sink::assertion_failures > 0) begin
        fail($sformatf("%0d testbench assertions failed", stream_sink::assertion_failures));
      end
      if (!inputs_idle()) fail("stimulus not sent");
      if (reset_starts_checked < resets_driven) begin
        fail($sformatf(
             "%0d resets driven, the first cycle of only %0d checked",
             resets_driven,
             reset_starts_checked
             ));
      end
      $display("%0d reset cycles checked, %0d of them the first cycle of a reset",
               reset_cycles_checked, reset_starts_checked);
      coverage.report();
      $display("%s: %0d items compared, %0d mismatches, %0d late trailers, %0d output cuts",
               test_name, compared, failures, trailers_late, out_cuts);
      if (failures == 0 && compared > 0) begin
        $display("TEST PASSED");
      end else begin
        if (compared == 0) $display("nothing was compared");
        $error("TEST FAILED");
      end
      $finish;
    endfunction
  endclass

endpackage
