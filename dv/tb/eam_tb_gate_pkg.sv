// Top-level tests of the banks' clock gates, and the gate monitor's record and checks.
package eam_tb_gate_pkg;
  import eam_tb_pkg::*;
  import eam_tb_model_pkg::*;
  import eam_tb_env_pkg::*;
  import eam_tb_probe_pkg::*;
  import eam_tb_tests_pkg::*;
  import eam_tb_sweep_pkg::*;
  import eam_tb_rate_pkg::*;

  // ==========================================================================
  // GATES
  // ==========================================================================
  typedef enum int {
    GATE_PATTERN,
    GATE_COPY,
    GATE_LATCH,
    GATE_FLAG,
    GATE_SCAN,
    GATE_OTHER
  } gate_kind_e;

  localparam int GATE_KINDS = 5;  // the kinds of the specification, GATE_OTHER left out
  localparam int GROUP_PATTERNS = 64;
  localparam int BUS_SS_W = 10;
  localparam int LATCH_FLOPS = LAYERS;  // per pattern
  localparam int FLAG_FLOPS = LAYERS + 1;  // road flag and matched-layer mask

  function automatic string gate_name(int kind);
    case (kind)
      GATE_PATTERN: return "u_gate_pattern";
      GATE_COPY: return "u_gate_copy";
      GATE_LATCH: return "u_gate_latch";
      GATE_FLAG: return "u_gate_flag";
      GATE_SCAN: return "u_gate_scan";
      default: return "unknown";
    endcase
  endfunction

  // Every gate instance with its counts. Edges with reset low or test mode high are counted
  // apart, and the open edges among the reset edges too.
  class gate_log;
    static string path[$];
    static int bank[$];
    static int group[$];
    static gate_kind_e kind[$];
    static longint opens[$];
    static longint edges[$];
    static longint reset_edges[$];
    static longint reset_opens[$];
    static longint last_open[$];  // time of the latest open edge outside reset and test mode
    static longint test_edges = 0;  // edges with test mode high and reset high, seen by gate 0
    static longint last_edge = -1;  // time of the latest edge, seen by gate 0
    static bit power_up = 1;  // first edge of the first reset, from state not yet reset
    static bit keep_times = 0;
    static longint copy_times[int][$];  // by bank, open edges of group 0's copy gate
    static longint flag_times[int][$];  // by bank, open edges of group 0's flag gate

    // Reads the bank, group and kind from the instance path
    static function int number_after(string text, string key);
      int value = -1;
      for (int i = 0; i + key.len() <= text.len(); i++) begin
        if (text.substr(i, i + key.len() - 1) != key) continue;
        value = 0;
        for (int k = i + key.len(); k < text.len() && text[k] >= "0" && text[k] <= "9"; k++) begin
          value = value * 10 + int'(text[k] - "0");
        end
        return value;
      end
      return value;
    endfunction

    static function bit contains(string text, string key);
      for (int i = 0; i + key.len() <= text.len(); i++) begin
        if (text.substr(i, i + key.len() - 1) == key) return 1;
      end
      return 0;
    endfunction

    static function int add(string where);
      gate_kind_e found = GATE_OTHER;
      for (int k = 0; k < GATE_KINDS; k++) begin
        if (contains(where, {".", gate_name(k), "."})) found = gate_kind_e'(k);
      end
      path.push_back(where);
      bank.push_back(number_after(where, "g_bank["));
      group.push_back(found == GATE_SCAN ? 0 : number_after(where, "g_group["));
      kind.push_back(found);
      opens.push_back(0);
      edges.push_back(0);
      reset_edges.push_back(0);
      reset_opens.push_back(0);
      last_open.push_back(-1);
      return path.size() - 1;
    endfunction

    static function void sample (int index, bit open, bit rst_n, bit test_mode);
      if (index == 0) begin
        if (last_edge >= 0) power_up = 0;
        last_edge = $time;
      end
      if (!rst_n) begin
        if (power_up) return;
        reset_edges[index]++;
        if (open) reset_opens[index]++;
        return;
      end
      if (test_mode) begin
        if (index == 0) test_edges++;
        return;
      end
      edges[index]++;
      if (!open) return;
      opens[index]++;
      last_open[index] = $time;
      if (keep_times && group[index] == 0) begin
        if (kind[index] == GATE_COPY) copy_times[bank[index]].push_back($time);
        if (kind[index] == GATE_FLAG) flag_times[bank[index]].push_back($time);
      end
    endfunction

    static function void clear_times();
      copy_times.delete();
      flag_times.delete();
    endfunction
  endclass

  // ==========================================================================
  // COVERAGE
  // ==========================================================================
  class gate_coverage;
    int kind;
    int open;
    int change;  // 1 a bank leaves, 2 it joins
    int mask_kind;  // 0 no bank, 1 every bank, 2 some
    int group;
    int test_mode;
    int beat_offset;  // edges from a copy to the next event's first beat at the bank

    covergroup gate_state_cg;
      gate_kind: coverpoint kind {bins kinds[] = {[GATE_PATTERN : GATE_SCAN]};}
      state: coverpoint open {bins closed = {0}; bins open = {1};}
      kind_by_state: cross gate_kind, state;
    endgroup

    covergroup mask_change_cg;
      coverpoint change {bins leaves = {1}; bins joins = {2};}
      coverpoint mask_kind {bins no_bank = {0}; bins every_bank = {1}; bins some = {2};}
    endgroup

    covergroup pattern_group_cg;
      coverpoint group {bins groups[] = {[0 : 15]};}
    endgroup

    covergroup test_mode_cg;
      coverpoint test_mode {bins high = {1};}
    endgroup

    covergroup copy_beat_cg;
      coverpoint beat_offset {bins taken_at_copy = {0};}
    endgroup

    function new();
      gate_state_cg = new();
      mask_change_cg = new();
      pattern_group_cg = new();
      test_mode_cg = new();
      copy_beat_cg = new();
    endfunction

    function void sample_state(int kind, bit open);
      this.kind = kind;
      this.open = open;
      gate_state_cg.sample();
    endfunction

    function void sample_mask(int change, int mask_kind);
      this.change = change;
      this.mask_kind = mask_kind;
      mask_change_cg.sample();
    endfunction

    function void sample_group(int group);
      this.group = group;
      pattern_group_cg.sample();
    endfunction

    function void sample_test_mode();
      test_mode = 1;
      test_mode_cg.sample();
    endfunction

    function void sample_copy_beat(int offset);
      beat_offset = offset;
      copy_beat_cg.sample();
    endfunction
  endclass

  // ==========================================================================
  // FLOOR CHECKS
  // ==========================================================================
  // The edge checks run at every negative edge for the positive edge before it. A bank is quiet
  // at an edge when no event that was busy two edges before enables it, since an event's beats
  // reach the banks some cycles after its opening and its copy comes before its trailer is
  // taken.
  // The count checks compare the open edges since the last check with the events accepted
  // and the pattern writes of the model.
  class gate_checker;
    tb_env env;
    gate_coverage coverage;
    int groups;
    int group_size;
    int index[][][GATE_KINDS];  // by bank, group and kind, -1 when absent
    bit armed;
    bit quiet[];
    bit quiet_at_edge[];
    longint base_opens[$];
    longint base_reset_edges[$];
    longint base_reset_opens[$];
    longint base_test_edges;
    int base_serial;
    int base_frozen;
    int base_writes[int];
    longint share_edges[$];
    longint share_opens[$];
    int copy_violations;
    int latch_violations;
    int edges_checked;
    int quiet_edges;
    bit reset_cut;  // events may have been cut by a reset since the last count check
    int cut_low;  // events surely copied before the reset, and events accepted by then
    int cut_high;

    function new(tb_env env);
      this.env = env;
      coverage = new();
      group_size = env.patterns_per_bank < GROUP_PATTERNS ? env.patterns_per_bank : GROUP_PATTERNS;
      groups = env.patterns_per_bank / group_size;
      quiet = new[env.banks];
      quiet_at_edge = new[env.banks];
      foreach (quiet[b]) begin
        quiet[b] = 0;
        quiet_at_edge[b] = 0;
      end
      armed = 0;
      copy_violations = 0;
      latch_violations = 0;
      edges_checked = 0;
      quiet_edges = 0;
      reset_cut = 0;
    endfunction

    function int flops(int gate);
      case (gate_log::kind[gate])
        GATE_PATTERN: return group_size * PATTERN_W;
        GATE_COPY: return LAYERS * BUS_SS_W;
        GATE_LATCH: return group_size * LATCH_FLOPS;
        GATE_FLAG: return group_size * FLAG_FLOPS;
        GATE_SCAN: return env.patterns_per_bank;
        default: return 0;
      endcase
    endfunction

    // Every bank has the gates of the specification's table, once each, and no other
    function bit inventory();
      int found = 0;
      int missing = 0;
      if (gate_log::path.size() == 0) begin
        env.fail("no clock gate found in the block");
        return 0;
      end
      index = new[env.banks];
      foreach (index[b]) begin
        index[b] = new[groups];
        foreach (index[b][g]) foreach (index[b][g][k]) index[b][g][k] = -1;
      end
      foreach (gate_log::path[i]) begin
        int b = gate_log::bank[i];
        int g = gate_log::group[i];
        gate_kind_e k = gate_log::kind[i];
        if (k == GATE_OTHER || b < 0 || b >= env.banks || g < 0 || g >= groups) begin
          env.fail({"clock gate outside the specification's table: ", gate_log::path[i]});
          continue;
        end
        if (index[b][g][k] >= 0) begin
          env.fail({"clock gate found twice: ", gate_log::path[i]});
          continue;
        end
        index[b][g][k] = i;
        found++;
      end
      for (int b = 0; b < env.banks; b++) begin
        for (int g = 0; g < groups; g++) begin
          for (int k = 0; k < GATE_KINDS; k++) begin
            if (k == GATE_SCAN && g > 0) continue;
            if (index[b][g][k] < 0) begin
              missing++;
              env.fail($sformatf("no %s in group %0d of bank %0d", gate_name(k), g, b));
            end
          end
        end
      end
      $display("%0d clock gates in %0d banks of %0d groups", found, env.banks, groups);
      return found > 0 && missing == 0;
    endfunction

    // Takes the counts as they stand as the start of the next count check
    function void baseline();
      base_opens = gate_log::opens;
      base_reset_edges = gate_log::reset_edges;
      base_reset_opens = gate_log::reset_opens;
      base_test_edges = gate_log::test_edges;
      base_serial = env.model.serial;
      base_frozen = frozen_events();
      base_writes = env.tables.group_writes;
      reset_cut = 0;
    endfunction

    function int frozen_events();
      int count = 0;
      foreach (env.model.all_events[k]) if (env.model.all_events[k].snap.usage_freeze) count++;
      return count;
    endfunction

    // The monitors register themselves at time zero, so the list is read an edge later
    task start();
      @(posedge env.vif.clk);
      armed = inventory();
      baseline();
      fork
        run();
      join_none
    endtask

    task run();
      longint edge_time;
      forever begin
        @(posedge env.vif.clk);
        edge_time = $time;
        @(negedge env.vif.clk);
        check_edge(edge_time);
        foreach (quiet[b]) quiet[b] = 1;
        foreach (env.model.busy[i]) begin
          for (int b = 0; b < env.banks; b++) begin
            if (env.model.busy[i].snap.bank_enable[b]) quiet[b] = 0;
          end
        end
      end
    endtask

    // In a quiet bank the copy gates stay closed, and the latch gates open exactly at the
    // flag gates' edges, which are the copies
    function void check_edge(longint edge_time);
      if (!armed || gate_log::last_edge != edge_time) return;
      edges_checked++;
      for (int b = 0; b < env.banks; b++) begin
        bit quiet_now = quiet_at_edge[b];
        quiet_at_edge[b] = quiet[b];
        if (!quiet_now) continue;
        quiet_edges++;
        for (int g = 0; g < groups; g++) begin
          bit copy_open = gate_log::last_open[index[b][g][GATE_COPY]] == edge_time;
          bit latch_open = gate_log::last_open[index[b][g][GATE_LATCH]] == edge_time;
          bit flag_open = gate_log::last_open[index[b][g][GATE_FLAG]] == edge_time;
          if (copy_open) begin
            copy_violations++;
            env.fail(
                $sformatf(
                "copy gate of group %0d of bank %0d open while no busy event enables the bank", g, b
                ));
          end
          if (latch_open != flag_open) begin
            latch_violations++;
            env.fail($sformatf(
                     "latch gate of group %0d of bank %0d %s while the flag gate %s, and no busy event enables the bank",
                     g,
                     b,
                     latch_open ? "open" : "closed",
                     flag_open ? "opens" : "stays closed"
                     ));
          end
        end
      end
    endfunction

    // Called just before a reset in mid-traffic: the busy events may or may not have reached
    // their copy
    function void before_reset();
      int accepted = env.model.serial - base_serial;
      if (!reset_cut) cut_low = accepted - env.model.busy.size();
      else cut_low += accepted - env.model.busy.size() - cut_high;
      cut_high  = accepted;
      reset_cut = 1;
    endfunction

    function void count_check(string what);
      int accepted = env.model.serial - base_serial;
      int frozen = frozen_events() - base_frozen;
      int low = accepted;
      int high = accepted;
      bit test_mode = gate_log::test_edges != base_test_edges;
      bit enabled[] = new[env.banks];
      int problems = 0;
      if (!armed) begin
        env.fail({what, ": the gates differ from the specification's table, so none is checked"});
        return;
      end
      if (reset_cut) begin
        low  = cut_low + (accepted - cut_high);
        high = accepted;
      end
      foreach (enabled[b]) enabled[b] = 0;
      foreach (env.model.all_events[k]) begin
        ref_event ev = env.model.all_events[k];
        if (ev.serial < base_serial) continue;
        for (int b = 0; b < env.banks; b++) if (ev.snap.bank_enable[b]) enabled[b] = 1;
      end
      if (test_mode) low = 0;
      for (int b = 0; b < env.banks; b++) begin
        for (int g = 0; g < groups; g++) begin
          int pattern_gate = index[b][g][GATE_PATTERN];
          int copy_gate = index[b][g][GATE_COPY];
          int latch_gate = index[b][g][GATE_LATCH];
          int flag_gate = index[b][g][GATE_FLAG];
          int key = b * groups + g;
          longint writes = (env.tables.group_writes.exists(
              key
          ) ? env.tables.group_writes[key] : 0) - (base_writes.exists(
              key
          ) ? base_writes[key] : 0);
          longint pattern_opens = gate_log::opens[pattern_gate] - base_opens[pattern_gate];
          longint copy_opens = gate_log::opens[copy_gate] - base_opens[copy_gate];
          longint latch_opens = gate_log::opens[latch_gate] - base_opens[latch_gate];
          longint flag_opens = gate_log::opens[flag_gate] - base_opens[flag_gate];
          if (pattern_opens > writes || (!test_mode && pattern_opens != writes)) begin
            problems++;
            env.fail($sformatf(
                     "%s: pattern gate of group %0d of bank %0d open at %0d edges, %0d loader writes into the group",
                     what,
                     g,
                     b,
                     pattern_opens,
                     writes
                     ));
          end
          if (flag_opens < low || flag_opens > high) begin
            problems++;
            env.fail($sformatf(
                     "%s: flag gate of group %0d of bank %0d open at %0d edges, %0d events accepted%s",
                     what,
                     g,
                     b,
                     flag_opens,
                     accepted,
                     low != high ? $sformatf(
                         " (%0d to %0d copied)", low, high
                     ) : ""
                     ));
          end
          if (latch_opens < flag_opens && !test_mode) begin
            problems++;
            env.fail($sformatf(
                     "%s: latch gate of group %0d of bank %0d open at %0d edges, fewer than the %0d copies",
                     what,
                     g,
                     b,
                     latch_opens,
                     flag_opens
                     ));
          end
          if (!enabled[b] && (copy_opens != 0 || (!test_mode && latch_opens != flag_opens))) begin
            problems++;
            env.fail($sformatf(
                     "%s: bank %0d outside every event's mask: copy gate of group %0d open at %0d edges, latch gate at %0d, flag gate at %0d",
                     what,
                     b,
                     g,
                     copy_opens,
                     latch_opens,
                     flag_opens
                     ));
          end
        end
        begin
          int scan_gate = index[b][0][GATE_SCAN];
          longint scan_opens = gate_log::opens[scan_gate] - base_opens[scan_gate];
          if (scan_opens > high - frozen) begin
            problems++;
            env.fail($sformatf(
                     "%s: scan gate of bank %0d open at %0d edges, %0d events accepted and %0d frozen",
                     what,
                     b,
                     scan_opens,
                     accepted,
                     frozen
                     ));
          end
          if (b == 0) begin
            $display(
                "%0d: %s: scan gate of bank 0 open at %0d edges, %0d events accepted, %0d frozen",
                env.now, what, scan_opens, accepted, frozen);
          end
        end
      end

      // Every gate open at every reset edge
      foreach (gate_log::path[i]) begin
        longint reset_edges = gate_log::reset_edges[i] - base_reset_edges[i];
        longint reset_opens = gate_log::reset_opens[i] - base_reset_opens[i];
        if (reset_opens != reset_edges) begin
          problems++;
          env.fail($sformatf(
                   "%s: %s open at %0d of %0d reset edges",
                   what,
                   gate_log::path[i],
                   reset_opens,
                   reset_edges
                   ));
        end
      end
      env.compared++;
      $display(
          "%0d: %s: gate counts checked for %0d events%s, %0d problems, %0d quiet bank edges so far",
          env.now, what, accepted, test_mode ? " (test mode high meanwhile)" : "", problems,
          quiet_edges);
      baseline();
    endfunction

    // Share of the gated flops' clock edges that the gates removed, over a marked stretch
    function void share_mark();
      share_edges = gate_log::edges;
      share_opens = gate_log::opens;
    endfunction

    function void share_report(string label);
      real removed = 0.0;
      real total = 0.0;
      real kind_removed[GATE_KINDS];
      real kind_total[GATE_KINDS];
      longint cycles = 0;
      string text = "";
      foreach (kind_total[k]) begin
        kind_removed[k] = 0.0;
        kind_total[k]   = 0.0;
      end
      foreach (gate_log::path[i]) begin
        longint edges = gate_log::edges[i] - share_edges[i];
        longint opens = gate_log::opens[i] - share_opens[i];
        int k = int'(gate_log::kind[i]);
        if (k >= GATE_KINDS) continue;
        removed += real'(flops(i)) * real'(edges - opens);
        total += real'(flops(i)) * real'(edges);
        kind_removed[k] += real'(flops(i)) * real'(edges - opens);
        kind_total[k] += real'(flops(i)) * real'(edges);
        if (edges > cycles) cycles = edges;
      end
      for (int k = 0; k < GATE_KINDS; k++) begin
        string name = gate_name(k);
        real   share = kind_total[k] > 0 ? 100.0 * kind_removed[k] / kind_total[k] : 0.0;
        text = {text, $sformatf(" %s %0.1f%%", name.substr(7, name.len() - 1), share)};
      end
      $display(
          "GATED CLOCK SHARE %s: %0.1f%% of the gated flops' clock edges removed over %0d cycles, by gate:%s",
          label, total > 0 ? 100.0 * removed / total : 0.0, cycles, text);
      if (total == 0) env.fail({label, ": no gated clock edge counted"});
    endfunction

    // Cover points of the gates' states and of the bank masks of consecutive events
    function void sample_coverage();
      bit seen_open[GATE_KINDS];
      bit seen_closed[GATE_KINDS];
      int all = (1 << env.banks) - 1;
      ref_event previous = null;
      foreach (seen_open[k]) begin
        seen_open[k]   = 0;
        seen_closed[k] = 0;
      end
      foreach (gate_log::path[i]) begin
        int k = int'(gate_log::kind[i]);
        if (k >= GATE_KINDS) continue;
        if (gate_log::opens[i] > 0) seen_open[k] = 1;
        if (gate_log::edges[i] > gate_log::opens[i]) seen_closed[k] = 1;
      end
      for (int k = 0; k < GATE_KINDS; k++) begin
        if (seen_open[k]) coverage.sample_state(k, 1);
        if (seen_closed[k]) coverage.sample_state(k, 0);
      end
      foreach (env.model.all_events[k]) begin
        ref_event ev = env.model.all_events[k];
        int mask = int'(ev.snap.bank_enable);
        if (previous != null) begin
          int earlier = int'(previous.snap.bank_enable);
          int kind = mask == 0 ? 0 : mask == all ? 1 : 2;
          if ((earlier & ~mask) != 0) coverage.sample_mask(1, kind);
          if ((mask & ~earlier) != 0) coverage.sample_mask(2, kind);
        end
        previous = ev;
      end
      foreach (env.tables.group_writes[key]) coverage.sample_group(key % groups);
      if (gate_log::test_edges > 0) coverage.sample_test_mode();
    endfunction

    function void finish();
      count_check("end of test");
      sample_coverage();
      $display(
          "%0d gate edges checked, %0d of them with a quiet bank, %0d copy gate and %0d latch gate faults",
          edges_checked, quiet_edges, copy_violations, latch_violations);
    endfunction
  endclass

  // ==========================================================================
  // TESTS
  // ==========================================================================
  class tb_gate_tests extends tb_rate_tests;
    localparam int SHARE_EVENTS_SMALL = 10;
    localparam int SHARE_EVENTS_LARGE = 6;
    localparam int GATE_RESET_LENGTH = 16;
    localparam int SPARSE_TRACKS = 3;

    gate_checker gates;
    int all_banks;

    function new(tb_env env);
      super.new(env);
      gates = new(env);
      all_banks = (1 << env.banks) - 1;
    endfunction

    task run(string name);
      gates.start();
      case (name)
        "top_gate_mask_edges": mask_edges(env.banks > 2 ? 14 : 20);
        "top_gate_copy_overlap": copy_overlap(env.banks > 2 ? 10 : 16);
        "top_gate_sparse": sparse_events(env.banks > 2 ? 14 : 24);
        "top_gate_load_groups": load_groups(env.banks > 2 ? 2 : 0);
        "top_gate_load_groups_full": load_groups(0);
        "top_gate_usage": usage_gated();
        "top_gate_skip_clear": skip_clear_masked();
        "top_gate_reset": reset_gated();
        "top_gate_test_mode": test_mode_streams(env.banks > 2 ? 6 : 12);
        "top_gate_share": share_stream(all_banks);
        "top_gate_share_half": share_stream(all_banks & 32'h00FF);
        default: begin
          env.fail({"unknown test ", name});
          env.finish();
          return;
        end
      endcase
      gates.finish();
      foreach (env.model.scanned[i])
        env.coverage.sample_usage_scan(env.model.scanned[i], env.banks);
      env.finish();
    endtask

    // ------------------------------------------------------------------------
    // HELPERS
    // ------------------------------------------------------------------------
    function int mask_kind(int mask);
      return mask == 0 ? 0 : mask == all_banks ? 1 : 2;
    endfunction

    // Bank masks for a stream, each different from the one before. Runs of masks leave one
    // part of the banks out for several events, so that those banks stay outside every busy
    // event's mask for a while, and no bank and every bank come in every run.
    function void plan_masks(int events, ref int masks[$]);
      int low = env.banks > 2 ? 32'h00FF : 1;
      int high = all_banks & ~low;
      masks.delete();
      while (masks.size() < events) begin
        int phase = masks.size() / 6 % 3;
        int mask;
        case (phase)
          0: mask = masks.size() % 2 == 0 ? 0 : low & (1 + $urandom % low);
          1: mask = masks.size() % 2 == 0 ? all_banks : high & ~(1 << ($urandom % env.banks));
          default: mask = $urandom % (all_banks + 1);
        endcase
        if (masks.size() > 0 && mask == masks[$]) mask = masks[$] ^ (1 << ($urandom % env.banks));
        masks.push_back(mask);
      end
    endfunction

    // Expected count of each bank's all-wildcard pattern from the events' snapshots, since
    // the counts were last zero
    function int wildcard_expected(int bank, int first);
      int expected = 0;
      foreach (env.model.all_events[k]) begin
        ref_event ev = env.model.all_events[k];
        if (ev.serial < first || ev.snap.usage_freeze) continue;
        if (ev.snap.usage_clear) expected = 0;
        if (ev.snap.bank_enable[bank] && $countones(ev.valid_mask) >= int'(ev.snap.majority))
          expected++;
      end
      return expected;
    endfunction

    task check_wildcards(int first, string what);
      foreach (wildcards[b]) begin
        expect_usage(wildcards[b], wildcard_expected(b, first), $sformatf(
                     "%s: wildcard of bank %0d", what, b));
      end
    endtask

    // Lead of the opening over the send with no skew, and of a setting's effect over the
    // start of its write, from one event
    task measure_leads(tb_track tracks[$], output longint open_lead, output longint write_lead);
      longint   start = env.now + LEAD_IN;
      longint   effect;
      ref_event ev;
      env.send(tracks_event(tracks, 4, 0, 0), start);
      env.wait_until(start + MIDWAY);
      ev = env.model.all_events[$];
      open_lead = ev.t_open - start;
      setting_write(REG_BANK_ENABLE, 32'(all_banks), effect);
      write_lead = effect - (start + MIDWAY);
      env.drain();
      $display("opening %0d cycles after the send, write effect %0d cycles after its start",
               open_lead, write_lead);
    endtask

    function void check_snapshot(ref_event ev, int expected);
      if (int'(ev.snap.bank_enable) != expected) begin
        env.fail($sformatf(
                 "stimulus: %s took bank enable %b, planned %b",
                 ev.name(),
                 ev.snap.bank_enable,
                 16'(expected)
                 ));
      end
    endfunction

    // Each track's exact pattern in every bank
    task load_everywhere(tb_track tracks[$], ref int roads[$]);
      logic [127:0] beats[$];
      int code[LAYERS];
      foreach (code[layer]) code[layer] = 0;
      foreach (tracks[t]) begin
        for (int b = 0; b < env.banks; b++) begin
          int road;
          do
          road = b * env.patterns_per_bank + $urandom % env.patterns_per_bank;
          while (env.road_taken.exists(
              road
          ));
          env.road_taken[road] = 1;
          roads.push_back(road);
          beats.push_back(pattern_beat(road, tracks[t].words(code), 1'b1));
        end
      end
      env.load(beats);
    endtask

    // For each track and layer, in every bank, a pattern of that layer's superstrip and five
    // wildcards, which at majority 6 flags when the layer's stub comes
    task load_one_layer(tb_track tracks[$]);
      logic [127:0] beats[$];
      foreach (tracks[t]) begin
        for (int layer = 0; layer < LAYERS; layer++) begin
          logic [71:0] words;
          for (int l = 0; l < LAYERS; l++) words[12*l+:12] = {2'd3, 10'($urandom)};
          words[12*layer+:12] = {2'd0, 10'(tracks[t].ss[layer])};
          for (int b = 0; b < env.banks; b++) begin
            int road;
            do
            road = b * env.patterns_per_bank + $urandom % env.patterns_per_bank;
            while (env.road_taken.exists(
                road
            ));
            env.road_taken[road] = 1;
            beats.push_back(pattern_beat(road, words, 1'b1));
          end
        end
      end
      env.load(beats);
    endtask

    // An event whose layers send empty frames, with the given stubs on one layer
    function tb_event one_layer_event(int layer, logic [31:0] stubs[$]);
      tb_event ev = empty_event(0);
      ev.layer[layer].stubs = stubs;
      return ev;
    endfunction

    // Sends an event with the stubs of one layer spaced: header, then each stub a given number
    // of cycles after the one before, then count and CRC beats back to back
    function void send_spaced(tb_event ev, int layer, int spacing, longint start);
      link_event spaced = ev.layer[layer];
      link_beat_t beats[$];
      longint first = start;
      longint cycle;
      ev.layer[layer] = null;
      env.send(ev, start);
      ev.layer[layer] = spaced;
      if (env.stub_queue[layer].size() > 0 && env.stub_queue[layer][$].cycle >= first)
        first = env.stub_queue[layer][$].cycle + 1;
      void'(spaced.build(first, beats));
      cycle = first;
      foreach (beats[i]) begin
        beats[i].cycle = cycle;
        cycle += beats[i].kind == BEAT_STUB && i + 1 < beats.size()
            && beats[i+1].kind == BEAT_STUB ? spacing : 1;
        env.stub_queue[layer].push_back(beats[i]);
      end
    endfunction

    function bit same_words(logic [63:0] a[$], logic [63:0] b[$]);
      if (a.size() != b.size()) return 0;
      foreach (a[i]) if (a[i] !== b[i]) return 0;
      return 1;
    endfunction

    task write_mask(int mask);
      longint effect;
      setting_write(REG_BANK_ENABLE, 32'(mask), effect);
      $display("%0d: BANK_ENABLE %b", effect, 16'(mask));
    endtask

    // ------------------------------------------------------------------------
    // BANK ENABLE AT THE OPENING EDGE
    // ------------------------------------------------------------------------
    // A stream at one event per 144 cycles whose bank mask changes at every event, written with
    // effect one cycle before, in or one cycle after the opening. An event takes the new mask
    // only from the write before its opening. Every record and trailer is checked against the
    // model, and the wildcards count the events that enabled their bank.
    task mask_edges(int events);
      tb_track tracks[$];
      int roads[$];
      int masks[$];
      int offsets[$];
      int taken[$];
      longint open_lead;
      longint write_lead;
      longint start;
      int first;
      int mask = all_banks;
      count_setup(tracks, roads);
      measure_leads(tracks, open_lead, write_lead);
      plan_masks(events, masks);
      for (int i = 0; i < events; i++) offsets.push_back(i % 3 - 1);
      offsets.shuffle();

      first = env.model.serial;
      start = env.now + LEAD_IN;
      for (int i = 0; i < events; i++)
        env.send(tracks_event(tracks, 3 + $urandom % 4, 6, 0), start + i * PERIOD);
      for (int i = 0; i < events; i++) begin
        longint target = start + i * PERIOD + open_lead + offsets[i];
        longint effect;
        env.wait_until(target - write_lead);
        setting_write(REG_BANK_ENABLE, 32'(masks[i]), effect);
        if (effect != target) begin
          env.fail($sformatf(
                   "stimulus: bank enable of event %0d took effect at %0d, planned %0d",
                   i,
                   effect,
                   target
                   ));
        end
        taken.push_back(offsets[i] < 0 ? masks[i] : mask);
        mask = masks[i];
        $display("%0d: BANK_ENABLE %b, %0d from the opening", effect, 16'(masks[i]), offsets[i]);
      end
      env.drain();
      check_value("events of the stream", env.model.serial - first, events);
      foreach (env.model.all_events[k]) begin
        ref_event ev = env.model.all_events[k];
        if (ev.serial >= first && ev.serial - first < taken.size())
          check_snapshot(ev, taken[ev.serial-first]);
      end
      check_one_trailer_each(first);
      check_wildcards(0, "after the edge writes");
      check_all_usage("after the edge writes");
      gates.count_check("mask edges");
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // FIRST BEAT IN THE COPY CYCLE
    // ------------------------------------------------------------------------
    // Pairs of events in which the second's beats follow the first's trailers on every link,
    // with a gap swept from pair to pair, and the bank mask changed between the two openings.
    // In two pairs of three the first event's layer 0 is longer, so the second event opens on
    // the other layers while the first still waits for layer 0, and its beats queue behind the
    // first's in the broadcast.
    // The n-th open edge of a bank's flag gate is the copy of the n-th event, so the first
    // open edge of the copy gate after the copy before tells where the second event's first
    // beat reached a bank that the first event leaves out. A pair lands when the bank's bus
    // copy takes that beat at the first event's copy edge. The pairs are spaced by the event
    // period, and the counts are checked against the model.
    task copy_overlap(int pairs);
      localparam int GAP_FIRST = -2;
      localparam int GAP_LAST = 9;
      localparam int FIRST_STUBS = 10;
      tb_track tracks[$];
      tb_track chosen[$];
      int roads[$];
      int masks[$];
      int gaps[$];
      longint open_lead;
      longint write_lead;
      longint send_at;
      int first;
      int landed = 0;
      int histogram[int];
      start(8, 0, 0);
      random_tracks(4, tracks);
      load_everywhere(tracks, roads);
      load_wildcards();
      env.axil_write(REG_MAJORITY, 32'd6);
      env.set_run(1);
      measure_leads(tracks, open_lead, write_lead);
      for (int p = 0; p < pairs; p++) gaps.push_back(GAP_FIRST + p % (GAP_LAST - GAP_FIRST + 1));
      gaps.shuffle();

      gates.count_check("before the pairs");
      gate_log::clear_times();
      gate_log::keep_times = 1;
      first = env.model.serial;
      allow_cuts(2 * pairs);
      for (int p = 0; p < pairs; p++) begin
        tb_event leading = empty_event(0);
        tb_event trailing;
        int lead_mask;
        int trail_mask;
        longint lead_start;
        int bank = $urandom % env.banks;

        // The first leaves one bank out and the second enables it, or the other way round
        lead_mask = $urandom % (all_banks + 1);
        if (p % 2 == 0) begin
          lead_mask &= ~(1 << bank);
          trail_mask = lead_mask | (1 << bank) | ($urandom % (all_banks + 1));
        end else begin
          lead_mask |= 1 << bank;
          trail_mask = lead_mask & ~(1 << bank) & ($urandom % (all_banks + 1));
        end
        write_mask(lead_mask);
        for (int layer = 0; layer < LAYERS; layer++) begin
          int wanted = FIRST_STUBS + (layer == 0 && p % 3 != 0 ? 2 + p * 7 % 9 : 0);
          while (leading.layer[layer].stubs.size() < wanted) begin
            int ss;
            logic [31:0] word = env.geometry.random_stub(layer, ss);
            if (!env.hot(layer, ss)) leading.layer[layer].stubs.push_back(word);
          end
        end
        chosen   = '{tracks[p%tracks.size()], tracks[(p+1)%tracks.size()]};
        trailing = env.make_event(next_id, chosen, 0, 0);
        next_id++;
        lead_start = env.now + LEAD_IN;
        env.send(leading, lead_start);
        env.send(trailing, lead_start + FIRST_STUBS + 3 + gaps[p]);
        env.wait_until(lead_start + open_lead + 2 - write_lead);
        write_mask(trail_mask);
        masks.push_back(lead_mask);
        masks.push_back(trail_mask);
        env.drain();
        env.wait_until(env.now + PERIOD);
      end
      check_value("events of the pairs", env.model.serial - first, 2 * pairs);
      foreach (env.model.all_events[k]) begin
        ref_event ev = env.model.all_events[k];
        if (ev.serial >= first && ev.serial - first < masks.size())
          check_snapshot(ev, masks[ev.serial-first]);
      end

      // First beat of the second event against the first's copy, in banks that the first
      // leaves out and the second enables
      for (int b = 0; b < env.banks; b++) begin
        longint period = 2;
        if (gate_log::flag_times[b].size() != 2 * pairs) begin
          env.fail($sformatf(
                   "flag gate of bank %0d open at %0d edges in %0d events",
                   b,
                   gate_log::flag_times[b].size(),
                   2 * pairs
                   ));
          continue;
        end
        for (int p = 0; p < pairs; p++) begin
          longint copy_edge = gate_log::flag_times[b][2*p];
          longint earlier = p > 0 ? gate_log::flag_times[b][2*p-1] : -1;
          longint first_beat = -1;
          int offset;
          if (masks[2*p][b] || !masks[2*p+1][b]) continue;
          foreach (gate_log::copy_times[b][i]) begin
            if (gate_log::copy_times[b][i] > earlier) begin
              first_beat = gate_log::copy_times[b][i];
              break;
            end
          end
          if (first_beat < 0) begin
            env.fail($sformatf("copy gate of bank %0d never open for event %0d", b, 2 * p + 1));
            continue;
          end
          offset = int'((first_beat - copy_edge) / period);
          histogram[offset] = histogram.exists(offset) ? histogram[offset] + 1 : 1;
          if (offset == 0) begin
            gates.coverage.sample_copy_beat(offset);
            landed++;
          end
        end
      end
      foreach (histogram[offset])
        $display("first beat %0d edges from the copy before: %0d times", offset, histogram[offset]);
      if (landed == 0) env.fail("stimulus: no first beat reached a bank in the copy cycle");
      gate_log::keep_times = 0;
      check_one_trailer_each(first);
      check_wildcards(0, "after the pairs");
      check_all_usage("after the pairs");
      gates.count_check("pairs");
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // EMPTY, ONE-LAYER AND SPACED EVENTS
    // ------------------------------------------------------------------------
    // At majority 6, one-layer patterns in every bank flag only on their layer's stub, so a beat
    // that a bank misses or takes twice changes the roads. The events are empty, carry stubs on
    // one layer only, or carry single stubs on one layer spaced one, two or three cycles apart,
    // and the bank mask changes between every two of them.
    task sparse_events(int events);
      tb_track tracks[$];
      int masks[$];
      longint send_at;
      int first;
      start(8, 0, 0);
      random_tracks(SPARSE_TRACKS, tracks);
      load_one_layer(tracks);
      load_wildcards();
      env.axil_write(REG_MAJORITY, 32'd6);
      env.set_run(1);
      plan_masks(events, masks);

      first   = env.model.serial;
      send_at = env.now + LEAD_IN;
      for (int i = 0; i < events; i++) begin
        int layer = $urandom % LAYERS;
        int kind = i % 4;
        logic [31:0] stubs[$];
        tb_event ev;
        foreach (tracks[t])
        if (!env.hot(layer, tracks[t].ss[layer])) stubs.push_back(tracks[t].stub(layer));
        stubs.push_back(env.geometry.sector_stub(layer));
        stubs.shuffle();
        case (kind)
          0: begin
            ev = empty_event(0);
            env.send(ev, send_at + i * PERIOD);
            $display("event %0d empty", i);
          end
          1: begin
            ev = one_layer_event(layer, stubs);
            env.send(ev, send_at + i * PERIOD);
            $display("event %0d: %0d stubs on layer %0d", i, stubs.size(), layer);
          end
          default: begin
            int spacing = 1 + (i / 4) % 3;
            ev = one_layer_event(layer, stubs);
            send_spaced(ev, layer, spacing, send_at + i * PERIOD);
            $display("event %0d: %0d stubs on layer %0d, %0d cycles apart", i, stubs.size(), layer,
                     spacing);
          end
        endcase
        env.wait_until(send_at + i * PERIOD + MIDWAY);
        write_mask(masks[i]);
      end
      env.drain();
      check_value("events of the stream", env.model.serial - first, events);
      check_one_trailer_each(first);
      check_wildcards(first, "after the sparse events");
      check_all_usage("after the sparse events");
      gates.count_check("sparse events");
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // LOADS INTO EVERY PATTERN GROUP
    // ------------------------------------------------------------------------
    // Random words into every pattern of every group of every bank (or a given number of
    // patterns per group), with beats sent while running among them, which are discarded. Each
    // group's pattern gate opens once per write into it. Every loaded pattern is read back.
    // Then a pattern loaded into a bank that the last events left out matches from the next
    // event that enables the bank.
    task load_groups(int per_group);
      logic [127:0] beats[$];
      logic [127:0] running[$];
      tb_track tracks[$];
      int loaded[$];
      int roads[$];
      int groups = gates.groups;
      int discards;
      longint started;
      int first;
      int target_bank;
      int road;
      start(8, 0, 0);
      for (int b = 0; b < env.banks; b++) begin
        for (int g = 0; g < groups; g++) begin
          int base = b * env.patterns_per_bank + g * gates.group_size;
          int count = per_group == 0 ? gates.group_size : per_group;
          for (int i = 0; i < count; i++) begin
            int address = per_group == 0 ? base + i : base + $urandom % gates.group_size;
            logic [95:0] data = {24'($urandom), $urandom, $urandom, $urandom};
            data[72] = ($urandom % 4) != 0;
            beats.push_back(loader_beat(TARGET_PATTERN, address, data));
            loaded.push_back(address);
          end
        end
      end
      beats.shuffle();
      started = env.now;
      env.watchdog_limit = env.now + 40 * beats.size() + 200_000;
      env.load(beats);
      $display("%0d pattern beats written in %0d cycles", beats.size(), env.now - started);
      gates.count_check("pattern loads");

      // Discarded while running
      env.set_run(1);
      for (int i = 0; i < 2 * env.banks; i++) begin
        logic [95:0] data = {24'($urandom), $urandom, $urandom, $urandom};
        running.push_back(loader_beat(TARGET_PATTERN, loaded[$urandom%loaded.size()], data));
      end
      discards = env.model.event_counter[EC_LOADER_DISCARD];
      env.load(running);
      check_value("pattern beats discarded while running",
                  env.model.event_counter[EC_LOADER_DISCARD] - discards, running.size());
      env.set_run(0);
      gates.count_check("pattern beats while running");

      // Readback of every loaded pattern
      started = env.now;
      env.watchdog_limit = env.now + 200 * loaded.size() + 200_000;
      foreach (loaded[i]) readback_check(TARGET_PATTERN, loaded[i]);
      $display("%0d: %0d patterns read back in %0d cycles", env.now, loaded.size(),
               env.now - started);

      // A track's pattern written over one of a bank that the events before left out
      random_tracks(4, tracks);
      target_bank = $urandom % env.banks;
      env.axil_write(REG_MAJORITY, 32'd6);
      write_mask(all_banks & ~(1 << target_bank));
      env.set_run(1);
      first = env.model.serial;
      env.send(env.make_event(next_id++, tracks, 4, 2), env.now + LEAD_IN);
      env.drain();
      env.set_run(0);
      road = target_bank * env.patterns_per_bank + $urandom % env.patterns_per_bank;
      begin
        int code[LAYERS];
        foreach (code[layer]) code[layer] = 0;
        env.load('{pattern_beat(road, tracks[0].words(code), 1'b1)});
      end
      readback_check(TARGET_PATTERN, road);
      env.set_run(1);
      env.send(env.make_event(next_id++, tracks, 4, 2), env.now + LEAD_IN);
      env.drain();
      write_mask(all_banks);
      env.send(env.make_event(next_id++, tracks, 4, 2), env.now + LEAD_IN);
      env.drain();
      foreach (env.model.all_events[k]) begin
        ref_event ev = env.model.all_events[k];
        if (ev.serial < first) continue;
        check_value($sformatf("%s: new pattern flagged", ev.name()), road inside {ev.flagged},
                    ev.serial == first + 2);
      end
      check_one_trailer_each(first);
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // USAGE COUNTS OF GATED BANKS
    // ------------------------------------------------------------------------
    // Bank 1 (or the upper half) counts, then an event that leaves it out carries the clear,
    // so its counts read zero after it. Events that leave it out are frozen or counted while
    // its counts are read, then a clear sweep runs with the mask still leaving it out, and at
    // last the bank joins again. Every count is checked against the model, the wildcards
    // exactly.
    task usage_gated();
      tb_track tracks[$];
      int roads[$];
      int resting = env.banks > 2 ? all_banks & ~32'h00FF : 2;
      int first;
      longint start;
      longint effect;
      int pool[$];
      count_setup(tracks, roads);
      pool = wildcards;
      foreach (roads[i]) pool.push_back(roads[i]);

      // Every bank counts
      first = env.model.serial;
      start = env.now + LEAD_IN;
      for (int i = 0; i < 3; i++) env.send(tracks_event(tracks, 6, 6, 2), start + i * PERIOD);
      env.drain();
      check_wildcards(first, "every bank counts");

      // The clear on an event that leaves the resting banks out
      write_mask(all_banks & ~resting);
      usage_settings(0, 1);
      env.send(tracks_event(tracks, 6, 6, 2), env.now + LEAD_IN);
      env.wait_until(env.now + LEAD_IN + MIDWAY);
      usage_settings(0, 0);
      env.drain();
      first = env.model.serial - 1;
      check_wildcards(first, "clear on an event that leaves banks out");
      foreach (roads[i]) begin
        if ((resting >> (roads[i] / env.patterns_per_bank)) & 1) begin
          expect_usage(roads[i], 0, "pattern of a left-out bank after the clear");
        end
      end
      check_all_usage("after the clear on a masked event");

      // Frozen and counted events that leave the resting banks out, with reads of their counts
      start = env.now + LEAD_IN;
      for (int i = 0; i < 6; i++) env.send(tracks_event(tracks, 6, 6, 2), start + i * PERIOD);
      for (int i = 0; i < 6; i++) begin
        env.wait_until(start + i * PERIOD + MIDWAY);
        usage_settings(i % 3 == 1, 0);
        check_usage(pool[$urandom%pool.size()], "read of a gated bank during the stream");
      end
      usage_settings(0, 0);
      env.drain();
      check_wildcards(first, "frozen and counted events with banks left out");
      check_not_scanned("frozen events with banks left out");

      // A clear sweep while the resting banks are still left out
      env.set_run(0);
      setting_write(REG_USAGE_CTRL, 32'd1 << USAGE_CLEAR, effect);
      $display("%0d: clear written while stopped", effect);
      usage_settings(0, 0);
      foreach (wildcards[b]) expect_usage(wildcards[b], 0, "wildcard after the sweep");
      check_all_usage("after the sweep");
      env.set_run(1);

      // The resting banks join again
      write_mask(all_banks);
      first = env.model.serial;
      start = env.now + LEAD_IN;
      for (int i = 0; i < 3; i++) env.send(tracks_event(tracks, 6, 6, 2), start + i * PERIOD);
      env.drain();
      check_wildcards(first, "after the banks joined");
      check_all_usage("after the banks joined");
      gates.count_check("usage of gated banks");
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // A SKIPPED CLEAR PASSED TO AN EVENT THAT LEAVES A BANK OUT
    // ------------------------------------------------------------------------
    // Two whole events count every pattern twice. Then three small events open a few cycles
    // apart: the second carries the clear and is skipped when the third's copy comes, and the
    // third leaves one bank out. The clear passes to the third, so the counts restart with it:
    // every pattern of the left-out bank reads 0, the third's flags elsewhere 1 and the rest 0.
    task skip_clear_masked();
      localparam int APART = 16;
      tb_track sets[3][$];
      tb_event ev;
      int expected[int];
      int value;
      int left_out;
      longint effect;
      longint at;
      logic [31:0] not_scanned;
      int first;
      rate_setup(12, 5, 3);
      for (int k = 0; k < 3; k++) for (int t = 0; t < 4; t++) sets[k].push_back(pool[4*k+t]);
      left_out = $urandom % env.banks;

      // Counts of two
      at = env.now + LEAD_IN;
      for (int i = 0; i < 2; i++) begin
        ev = env.make_event(next_id, pool, 0, 2);
        next_id++;
        env.send(ev, at + i * PERIOD);
      end
      env.drain();

      // The fast triple: the clear and the mask written from the first opening to the second,
      // the clear taken back from the second to the third
      first = env.model.serial;
      at = env.now + LEAD_IN;
      for (int k = 0; k < 3; k++) begin
        ev = env.make_event(next_id, sets[k], 0, 0);
        next_id++;
        env.send(ev, at + k * APART);
      end
      env.wait_until(at + 1);
      setting_write(REG_USAGE_CTRL, 32'd1 << USAGE_CLEAR, effect);
      setting_write(REG_BANK_ENABLE, 32'(all_banks & ~(1 << left_out)), effect);
      env.wait_until(at + APART + 1);
      setting_write(REG_USAGE_CTRL, 32'd0, effect);
      env.drain(300);
      check_value("events of the triple", env.model.serial - first, 3);
      for (int k = 0; k < 3; k++) begin
        ref_event e = find_event(first + k);
        if (e == null) continue;
        check_value($sformatf("clear bit of event %0d of the triple", k), e.snap.usage_clear,
                    k == 1);
        check_value($sformatf("bank %0d in the mask of event %0d of the triple", left_out, k),
                    e.snap.bank_enable[left_out], k == 0);
      end

      // Every pattern against the restart at the third event
      foreach (env.tables.pattern[road]) expected[road] = 0;
      expected[wild_road] = wild_road / env.patterns_per_bank != left_out;
      begin
        ref_event third = find_event(first + 2);
        if (third != null) foreach (third.flagged[i]) expected[third.flagged[i]] = 1;
      end
      foreach (expected[road]) begin
        if (road / env.patterns_per_bank == left_out && expected[road] != 0)
          env.fail($sformatf("model: pattern %0d of the left-out bank flagged", road));
      end
      env.axil_read(REG_EVENT_COUNTERS + 12'(4 * EC_NOT_SCANNED), not_scanned);
      env.compared++;
      env.coverage.sample_rate(0, longint'(not_scanned) > not_scanned_before, 0);
      check_value("events not scanned after the triple", longint'(not_scanned) - not_scanned_before,
                  1);
      foreach (expected[road]) begin
        read_usage(road, value);
        check_value($sformatf(
                    "usage count of pattern %0d (bank %0d) after the skipped clear",
                    road,
                    road / env.patterns_per_bank
                    ), value, expected[road]);
      end
      check_all_usage("after the skipped clear");
      gates.count_check("skipped clear");
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // RESET WITH GATES CLOSED
    // ------------------------------------------------------------------------
    // The upper banks (bank 1 in the small build) are left out of a stream, and reset comes in
    // its middle, while their gates are closed. In the first cycle after reset a loader beat, a
    // usage read and its address write move. Then the patterns are loaded again, every bank
    // takes part, and the counts and streams match the model.
    task reset_gated();
      tb_track tracks[$];
      int roads[$];
      logic [127:0] beats[$];
      int resting = env.banks > 2 ? all_banks & ~32'h00FF : 2;
      int restored;
      int value;
      int cycles;
      longint start;
      longint effect;
      int first;
      count_setup(tracks, roads);
      write_mask(all_banks & ~resting);
      start = env.now + LEAD_IN;
      for (int i = 0; i < 5; i++) env.send(tracks_event(tracks, 5, 8, 4), start + i * PERIOD);
      env.wait_until(start + 3 * PERIOD + PERIOD / 2 + $urandom % (PERIOD / 2));
      if (env.model.busy.size() < 3) begin
        env.fail($sformatf("stimulus: %0d events busy as reset starts", env.model.busy.size()));
      end
      $display("%0d: reset with %0d events busy", env.now, env.model.busy.size());
      for (int b = 0; b < env.banks; b++) begin
        if ((resting >> b) & 1 && !gates.quiet[b])
          env.fail($sformatf("stimulus: bank %0d enabled by a busy event as reset starts", b));
      end
      gates.before_reset();
      env.reset_in_traffic(GATE_RESET_LENGTH);
      restored = wildcards[wildcards.size()-1];
      env.loader_queue.push_back(pattern_beat(restored, env.tables.pattern[restored][71:0], 1'b1));
      first_cycle_read(restored, effect);
      wait_usage(restored, effect, value, cycles);
      env.coverage.sample_usage_read(USAGE_READ_RESET, value, cycles);
      check_value("usage count read in the first cycle after reset", value, 0);
      env.wait_inputs();
      repeat (8) @(posedge env.vif.clk);
      env.expect_read(REG_BANK_ENABLE, 32'(all_banks), "bank enable after reset");
      gates.count_check("reset with gates closed");

      // Loaded bits again, then a stream with every bank
      foreach (env.tables.pattern[road]) begin
        if (road != restored)
          beats.push_back(pattern_beat(road, env.tables.pattern[road][71:0], 1'b1));
      end
      env.load(beats);
      env.set_run(1);
      first = env.model.serial;
      start = env.now + LEAD_IN;
      for (int i = 0; i < 4; i++) env.send(tracks_event(tracks, 5, 8, 4), start + i * PERIOD);
      env.drain();
      check_one_trailer_each(first);
      check_wildcards(first, "after reset");
      check_all_usage("after reset");
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // TEST MODE
    // ------------------------------------------------------------------------
    // One random stream sent three times, with test mode low, high, and toggled at random
    // cycles. Its events differ only in their IDs from run to run, with the same bank masks.
    // Each run is checked against the model, and the records and trailers of the runs are
    // compared with each other, the event ID aside.
    task test_mode_streams(int events);
      localparam int RUNS = 3;
      tb_track tracks[$];
      int roads[$];
      int masks[$];
      tb_event stream[$];
      int first[RUNS];
      longint start;
      count_setup(tracks, roads);
      plan_masks(events, masks);
      for (int i = 0; i < events; i++) stream.push_back(tracks_event(tracks, $urandom % 7, 10, 4));

      for (int run = 0; run < RUNS; run++) begin
        bit toggling = run == 2;
        env.vif.test_mode = run == 1;
        first[run] = env.model.serial;
        start = env.now + LEAD_IN;
        foreach (stream[i]) begin
          stream[i].id = next_id;
          foreach (stream[i].layer[layer]) stream[i].layer[layer].id = next_id;
          next_id++;
          env.send(stream[i], start + i * PERIOD);
        end
        fork
          begin
            foreach (stream[i]) begin
              env.wait_until(start + i * PERIOD + MIDWAY);
              write_mask(masks[i]);
            end
          end
          begin
            while (toggling && !env.inputs_idle()) begin
              repeat (1 + $urandom % 40) @(negedge env.vif.clk);
              env.vif.test_mode = !env.vif.test_mode;
            end
          end
        join
        env.drain();
        @(negedge env.vif.clk);
        env.vif.test_mode = 1'b0;
        write_mask(all_banks);
        check_one_trailer_each(first[run]);
        check_wildcards(first[0], $sformatf("after run %0d", run));
        check_all_usage($sformatf("after run %0d", run));
        gates.count_check($sformatf("run %0d", run));
      end

      // The same output in every run
      for (int i = 0; i < events; i++) begin
        ref_event low = find_event(first[0] + i);
        if (low == null) continue;
        for (int run = 1; run < RUNS; run++) begin
          ref_event other = find_event(first[run] + i);
          if (other == null) continue;
          env.compared++;
          if (!same_words(
                  other.seen_records, low.seen_records
              ) || other.seen_trailer[63:16] != low.seen_trailer[63:16]) begin
            env.fail($sformatf(
                     "event %0d of run %0d: %0d records and trailer 0x%016h, run 0 %0d and 0x%016h",
                     i,
                     run,
                     other.seen_records.size(),
                     other.seen_trailer,
                     low.seen_records.size(),
                     low.seen_trailer
                     ));
          end
        end
      end
      env.check_counters();
    endtask

    // ------------------------------------------------------------------------
    // SHARE OF CLOCK EDGES REMOVED
    // ------------------------------------------------------------------------
    // One event per 144 cycles at every cap, measured over whole periods from the second
    // event's send to the last's
    task share_stream(int mask);
      tb_track tracks[$];
      int roads[$];
      int events = env.banks > 2 ? SHARE_EVENTS_LARGE : SHARE_EVENTS_SMALL;
      longint open;
      int first;
      start(16, 0, 0);
      random_tracks(60, tracks);
      env.load_patterns(tracks, roads, 10);
      load_flood(300);
      env.axil_write(REG_DUP_THRESHOLD, 32'd0);
      if (mask != all_banks) write_mask(mask);
      env.set_run(1);
      first = env.model.serial;
      open  = env.now + LEAD_IN;
      for (int i = 0; i < events; i++) env.send(capped_event(tracks, 0), open + i * PERIOD);
      env.wait_until(open + PERIOD);
      gates.share_mark();
      env.wait_until(open + (events - 1) * PERIOD);
      gates.share_report(
          $sformatf(
          "%0d banks of %0d patterns, bank enable 0x%04h", env.banks, env.patterns_per_bank, mask));
      env.drain();
      check_one_trailer_each(first);
      gates.count_check("capped stream");
    endtask
  endclass

endpackage
