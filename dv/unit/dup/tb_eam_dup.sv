// Unit test of duplicate removal against a sequential model of the keep rules.
`timescale 1ns / 1ps

module tb_eam_dup;
  import eam_pkg::*;

  localparam int LANES = 4;
  localparam int EVENTS = 120;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int COMB_CAP_TB = 512;
  localparam int FLOOD_EVENTS = 16;
  localparam int FLOOD_LATENCY = 12;  // first track in to report, beyond one cycle per group
  localparam int KIND_PAIRS = 24;
  localparam logic [FIT_W-1:0] PARAM_MAX = 18'h1FFFF;  // sat18 limits
  localparam logic [FIT_W-1:0] PARAM_MIN = 18'h20000;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  track_beat_t [LANES-1:0] track_in;
  logic comb_ready;
  snapshot_t [SLOTS-1:0] snapshot;
  logic [SLOTS-1:0] abort;
  track_beat_t kept;
  logic kept_ready;
  stage_report_t report;
  logic [EV_STROBES-1:0] event_strobe;

  always #1.389 clk = ~clk;

  eam_dup #(
      .LANES(LANES)
  ) u_dup (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_track(track_in),
      .o_comb_ready(comb_ready),
      .i_snapshot(snapshot),
      .i_abort(abort),
      .o_track(kept),
      .i_track_ready(kept_ready),
      .i_discard_valid(1'b0),
      .i_discard_slot('0),
      .o_report(report),
      .o_event_strobe(event_strobe)
  );

  // ==========================================================================
  // MODEL
  // ==========================================================================
  typedef track_t track_list_t[$];

  typedef struct {
    int slot;
    int count;
    bit cap;
    bit abort;
  } report_t;

  int errors = 0;
  int checks = 0;
  int cycle = 0;
  int hit_cap = 0;
  int hit_left_out_dropped = 0;
  int hit_left_out_kept = 0;
  int hit_removed = 0;
  int hit_tie = 0;
  int hit_threshold_off = 0;
  int hit_abort = 0;
  int hit_multiple = 0;  // tracks that removed two or more kept tracks
  int hit_cap_track = 0;
  int hit_same_group = 0;  // flood tracks that replace a track of their own group
  int discarded = 0;  // events cut by the reset in traffic
  int hit_kind_kept[2];  // [kind of the kept track]: it had the lower chi-square against the other kind
  int hit_kind_replaced[2];  // [kind of the new track]: it replaced a track of the other kind
  int hit_kind_tie[2];  // [kind of the kept track]: equal chi-square against the other kind
  int hit_param4_max = 0;
  int hit_param4_min = 0;

  function automatic int shared(input track_t a, input track_t b);
    int count = 0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (a.present[layer] && b.present[layer] && a.stub[layer] == b.stub[layer]) count++;
    end
    return count;
  endfunction

  // One passing track against the keep list
  function automatic void model_keep(inout track_t list[$], input track_t track,
                                     input int threshold, inout bit cap);
    int removed = 0;
    if (threshold != 0) begin
      foreach (list[k]) begin
        if (shared(list[k], track) >= threshold && list[k].chi2 <= track.chi2) begin
          if (list[k].chi2 == track.chi2) hit_tie++;
          if (list[k].five_param != track.five_param) begin
            if (list[k].chi2 == track.chi2) hit_kind_tie[list[k].five_param]++;
            else hit_kind_kept[list[k].five_param]++;
          end
          return;
        end
      end
      for (int k = list.size() - 1; k >= 0; k--) begin
        if (shared(list[k], track) >= threshold) begin
          if (list[k].five_param != track.five_param) hit_kind_replaced[track.five_param]++;
          list.delete(k);
          removed++;
        end
      end
      hit_removed += removed;
      if (removed > 1) hit_multiple++;
    end
    if (list.size() == TRACK_CAP) begin
      cap = 1;
      hit_cap_track++;
      return;
    end
    list.push_back(track);
  endfunction

  function automatic track_list_t model_event(input track_t tracks[$], input int threshold,
                                              output bit cap);
    track_t list[$];
    int road = -1;
    bit road_full = 0;
    cap = 0;
    foreach (tracks[i]) begin
      track_t track = tracks[i];
      if (int'(track.road) != road) begin
        road = int'(track.road);
        road_full = 0;
      end
      if (!track.pass) continue;
      if (track.left_out && road_full) begin
        hit_left_out_dropped++;
        continue;
      end
      if (track.left_out) hit_left_out_kept++;
      if (!track.left_out) road_full = 1;
      model_keep(list, track, threshold, cap);
    end
    return list;
  endfunction

  // ==========================================================================
  // STIMULUS
  // ==========================================================================
  typedef track_beat_t [LANES-1:0] lanes_t;

  lanes_t issue_q[$];
  track_beat_t expect_kept[$];
  report_t expect_report[$];
  bit event_aborted[SLOTS];
  int event_groups[SLOTS];

  // A five-parameter track takes a limit for parameter 4 now and then, a four-parameter
  // track has zero there
  function automatic void random_kind(inout track_t track);
    int pick = $urandom_range(0, 7);
    track.five_param = $urandom_range(0, 1);
    track.param4 = '0;
    if (track.five_param) begin
      track.param4 = pick == 0 ? PARAM_MAX : pick == 1 ? PARAM_MIN : FIT_W'($urandom);
    end
  endfunction

  function automatic track_t random_track(input int slot, input int road, input int index,
                                          input bit left_out, input int missing, input int spread,
                                          input track_t base);
    track_t track = '0;
    track.slot = SLOT_W'(slot);
    track.road = ROAD_ID_W'(road);
    track.index = COMB_IDX_W'(index);
    track.left_out = left_out;
    track.set = SET_W'(missing + 1);
    for (int layer = 0; layer < LAYERS; layer++) begin
      track.present[layer] = layer != missing;
      track.stub[layer] = $urandom_range(0, 3) == 0 ? STUB_IDX_W'($urandom_range(0, spread)) :
          base.stub[layer];
      if (!track.present[layer]) track.stub[layer] = '0;
    end
    for (int p = 0; p < FIT_PARAMS; p++) track.param[p] = FIT_W'($urandom);
    track.chi2 = FIT_W'($urandom_range(0, 40));
    track.pass = $urandom_range(0, 9) < 8;
    random_kind(track);
    return track;
  endfunction

  task automatic build_event(input int event_number, input int slot);
    track_t tracks[$];
    track_t base;
    int roads = $urandom_range(0, 40);
    int threshold = $urandom_range(0, 5);
    int spread = $urandom_range(0, 1) ? 3 : 127;
    bit aborted = event_number % 17 == 5;

    if (event_number % 9 == 3) begin
      // A flood of distinct tracks that reaches the cap
      roads = 60;
      spread = 127;
      threshold = event_number % 2 == 0 ? 0 : 6;
    end
    if (threshold == 0) hit_threshold_off++;
    for (int road = 0; road < roads; road++) begin
      int full = $urandom_range(1, 6);
      int left = $urandom_range(0, 1) ? $urandom_range(0, 10) : 0;
      for (int layer = 0; layer < LAYERS; layer++)
      base.stub[layer] = STUB_IDX_W'($urandom_range(0, spread));
      for (int c = 0; c < full && c < ROAD_COMB_CAP; c++) begin
        tracks.push_back(random_track(slot, road * 3, c, 0, -1, spread, base));
      end
      for (int c = 0; c < left && full + c < ROAD_COMB_CAP; c++) begin
        tracks.push_back(random_track(slot, road * 3, full + c, 1, c % LAYERS, spread, base));
      end
    end
    while (tracks.size() > COMB_CAP_TB) void'(tracks.pop_back());
    if (aborted) hit_abort++;
    queue_event(tracks, slot, threshold, aborted, 0);
  endtask

  // Issues the tracks in cycles of up to four consecutive combinations, lane g mod LANES, and
  // queues the model's kept list and report. A packed event fills every lane of every cycle.
  task automatic queue_event(input track_t tracks[$], input int slot, input int threshold,
                             input bit aborted, input bit packed_lanes);
    track_t list[$];
    int combs = tracks.size();
    int g = 0;
    int groups = 0;
    bit cap;
    lanes_t beat;

    snapshot[slot].dup_threshold = 3'(threshold);
    while (g < combs) begin
      int n = packed_lanes ? LANES : $urandom_range(0, LANES);
      beat = '0;
      for (int k = 0; k < n && g < combs; k++) begin
        beat[g%LANES].valid = 1'b1;
        beat[g%LANES].track = tracks[g];
        g++;
      end
      if (n > 0) groups++;
      issue_q.push_back(beat);
    end
    beat = '0;
    beat[0].last = 1'b1;
    beat[0].track.slot = SLOT_W'(slot);
    issue_q.push_back(beat);
    event_groups[slot]  = groups;

    event_aborted[slot] = aborted;
    if (aborted) begin
      list.delete();
      cap = 0;
    end else begin
      list = model_event(tracks, threshold, cap);
    end
    if (cap) hit_cap++;
    foreach (list[k]) begin
      track_beat_t out_beat;
      out_beat.valid = 1'b1;
      out_beat.last  = 1'b0;
      out_beat.track = list[k];
      expect_kept.push_back(out_beat);
    end
    begin
      track_beat_t end_beat = '0;
      end_beat.last = 1'b1;
      end_beat.track.slot = SLOT_W'(slot);
      expect_kept.push_back(end_beat);
    end
    expect_report.push_back('{slot: slot, count: list.size(), cap: cap, abort: aborted});
  endtask

  // ==========================================================================
  // KINDS: A FOUR- AND A FIVE-PARAMETER TRACK THAT SHARE STUBS
  // ==========================================================================
  // Each pair shares all six stubs, and pairs share none, so every pair is decided on its own
  // chi-squares. The pairs cycle through six cases: the four- or the five-parameter track
  // first, with the first track lower, higher or equal. Every other variant sends all first
  // tracks before the second ones, so that a second track meets its first in the keep list
  // rather than in its own group.
  function automatic track_t kind_track(input int slot, input int pair, input int index,
                                        input bit five_param, input int chi2);
    track_t track = '0;
    track.slot = SLOT_W'(slot);
    track.road = ROAD_ID_W'(pair);
    track.index = COMB_IDX_W'(index);
    track.present = '1;
    for (int layer = 0; layer < LAYERS; layer++) track.stub[layer] = STUB_IDX_W'(pair);
    for (int p = 0; p < FIT_PARAMS; p++) track.param[p] = FIT_W'($urandom);
    track.chi2 = FIT_W'(chi2);
    track.pass = 1'b1;
    track.five_param = five_param;
    if (five_param) begin
      track.param4 = pair % 3 == 0 ? PARAM_MAX : pair % 3 == 1 ? PARAM_MIN : FIT_W'($urandom);
    end
    return track;
  endfunction

  task automatic build_kind_event(input int variant, input int slot);
    track_t first[$];
    track_t second[$];
    track_t tracks[$];
    int threshold = $urandom_range(1, LAYERS);
    for (int pair = 0; pair < KIND_PAIRS; pair++) begin
      int low = $urandom_range(0, 200_000);
      bit five_first = pair % 2 == 1;
      int order = (pair / 2) % 3;  // first track lower, higher, equal
      int first_chi2 = order == 1 ? low + $urandom_range(1, 1000) : low;
      int second_chi2 = order == 0 ? low + $urandom_range(1, 1000) : low;
      first.push_back(kind_track(slot, pair, 0, five_first, first_chi2));
      second.push_back(kind_track(slot, pair, 1, !five_first, second_chi2));
    end
    if (variant % 2 == 1) begin
      tracks = {first, second};
    end else begin
      foreach (first[pair]) begin
        tracks.push_back(first[pair]);
        tracks.push_back(second[pair]);
      end
    end
    queue_event(tracks, slot, threshold, 0, variant % 4 == 0);
  endtask

  // ==========================================================================
  // FLOOD: EVERY TRACK REPLACES KEPT ONES AT A FULL OR NEARLY FULL LIST
  // ==========================================================================
  // Kinds by event number mod 4:
  // 0: threshold 5, 64 distinct tracks, then tracks that differ from a kept one in one layer
  // 1: as 0, but 58 to 63 distinct tracks first
  // 2: threshold 3, as 0, and while more than 57 are kept a quarter of the tracks take three
  //    layers from each of two kept tracks and so replace both
  // 3: threshold 3, a mix of new tracks, single and double replacements and dropped
  //    duplicates, so that the cap is decided after removals in the same cycle
  // Chi-square falls from track to track, so a replacement is never dropped.
  function automatic track_t flood_track(input int slot, input int number, input int chi2);
    track_t track = '0;
    track.slot = SLOT_W'(slot);
    track.road = ROAD_ID_W'(number / ROAD_COMB_CAP);
    track.index = COMB_IDX_W'(number % ROAD_COMB_CAP);
    track.present = '1;
    for (int p = 0; p < FIT_PARAMS; p++) track.param[p] = FIT_W'($urandom);
    track.chi2 = FIT_W'(chi2);
    track.pass = 1'b1;
    random_kind(track);
    return track;
  endfunction

  task automatic build_flood_event(input int event_number, input int slot);
    track_t tracks[$];
    track_t list[$];
    int kind = event_number % 4;
    int threshold = kind < 2 ? 5 : 3;
    int fill = kind == 1 ? 58 + $urandom_range(0, 5) : TRACK_CAP;
    int chi2 = 200_000;
    int group_chi2 = 0;
    bit cap = 0;

    for (int number = 0; number < COMB_CAP_TB; number++) begin
      track_t track = flood_track(slot, number, chi2--);
      int pick = $urandom_range(0, 99);
      if (number % LANES == 0) group_chi2 = int'(track.chi2);
      if (number < fill) begin
        for (int layer = 0; layer < LAYERS; layer++) track.stub[layer] = STUB_IDX_W'(number);
      end else if (kind == 3 && pick < 30) begin
        for (int layer = 0; layer < LAYERS; layer++) track.stub[layer] = STUB_IDX_W'($urandom);
      end else begin
        int first = $urandom_range(0, list.size() - 1);
        int layer = $urandom_range(0, LAYERS - 1);
        track.stub = list[first].stub;
        if ((kind == 2 && list.size() > TRACK_CAP - 2 * LANES && pick < 25)
            || (kind == 3 && pick >= 30 && pick < 50)) begin
          int second = (first + $urandom_range(1, list.size() - 1)) % list.size();
          for (int l = LAYERS / 2; l < LAYERS; l++) track.stub[l] = list[second].stub[l];
        end else if (kind == 3 && pick >= 90) begin
          track.chi2 = FIT_W'(250_000);
        end else begin
          track.stub[layer] = STUB_IDX_W'($urandom);
          if (track.stub[layer] == list[first].stub[layer]) track.stub[layer] += 1'b1;
        end
        if (int'(list[first].chi2) <= group_chi2) hit_same_group++;
      end
      model_keep(list, track, threshold, cap);
      tracks.push_back(track);
    end
    queue_event(tracks, slot, threshold, 0, 1);
  endtask

  // ==========================================================================
  // DRIVER: COMB ISSUES WHILE READY, THE FITTER DELAYS BY FIT_LATENCY
  // ==========================================================================
  lanes_t fitter_line[$];
  bit driving = 1'b0;
  bit flood = 1'b0;

  always @(posedge clk) begin
    automatic lanes_t next_beat = '0;
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: test still running after %0d cycles", WATCHDOG_CYCLES);
      $display("TEST FAILED");
      $finish;
    end
    if (driving && comb_ready && issue_q.size() > 0 && (flood || $urandom_range(0, 9) != 0)) begin
      next_beat = issue_q.pop_front();
    end
    fitter_line.push_back(next_beat);
    if (fitter_line.size() > FIT_LATENCY) begin
      track_in <= fitter_line.pop_front();
    end else begin
      track_in <= '0;
    end
    kept_ready <= $urandom_range(0, 9) < 7;
  end

  // Abort stays high for a marked slot until its report
  always @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      abort[slot] <= event_aborted[slot];
    end
  end

  // ==========================================================================
  // CHECKERS
  // ==========================================================================
  int events_done = 0;
  int first_in[SLOTS];
  bit started[SLOTS];
  int flood_groups = 0;
  int flood_cycles = 0;

  // Cycles from an event's first track at the input to its report
  always @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (rst_n && track_in[lane].valid && !started[track_in[lane].track.slot]) begin
        started[track_in[lane].track.slot]  = 1'b1;
        first_in[track_in[lane].track.slot] = cycle;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && report.valid) started[report.slot] = 1'b0;
    if (rst_n && report.valid && flood) begin
      automatic int span = cycle - first_in[report.slot];
      automatic int groups = event_groups[report.slot];
      flood_groups += groups;
      flood_cycles += span;
      checks++;
      if (span > groups + FLOOD_LATENCY) begin
        errors++;
        $error("slot %0d: %0d groups of four took %0d cycles, more than one a group", report.slot,
               groups, span);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && (kept.valid || kept.last) && kept_ready) begin
      track_beat_t exp_beat;
      checks++;
      if (expect_kept.size() == 0) begin
        errors++;
        $error("cycle %0d: unexpected kept beat", cycle);
      end else begin
        exp_beat = expect_kept.pop_front();
        if (kept.valid !== exp_beat.valid || kept.last !== exp_beat.last
            || kept.track.slot !== exp_beat.track.slot
            || (exp_beat.valid && (kept.track.road !== exp_beat.track.road
            || kept.track.index !== exp_beat.track.index
            || kept.track.chi2 !== exp_beat.track.chi2
            || kept.track.param !== exp_beat.track.param
            || kept.track.stub !== exp_beat.track.stub
            || kept.track.present !== exp_beat.track.present
            || kept.track.set !== exp_beat.track.set
            || kept.track.left_out !== exp_beat.track.left_out
            || kept.track.five_param !== exp_beat.track.five_param
            || kept.track.param4 !== exp_beat.track.param4))) begin
          errors++;
          $error(
              "cycle %0d: kept valid %b last %b slot %0d road %0d index %0d chi2 %0d five %b param4 %h, expected valid %b last %b slot %0d road %0d index %0d chi2 %0d five %b param4 %h",
              cycle, kept.valid, kept.last, kept.track.slot, kept.track.road, kept.track.index,
              kept.track.chi2, kept.track.five_param, kept.track.param4, exp_beat.valid,
              exp_beat.last, exp_beat.track.slot, exp_beat.track.road, exp_beat.track.index,
              exp_beat.track.chi2, exp_beat.track.five_param, exp_beat.track.param4);
        end else if (exp_beat.valid && exp_beat.track.five_param) begin
          if (exp_beat.track.param4 == PARAM_MAX) hit_param4_max++;
          if (exp_beat.track.param4 == PARAM_MIN) hit_param4_min++;
        end
        if (exp_beat.last) events_done++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && report.valid) begin
      report_t exp_report;
      checks++;
      if (expect_report.size() == 0) begin
        errors++;
        $error("unexpected report");
      end else begin
        exp_report = expect_report.pop_front();
        event_aborted[exp_report.slot] = 0;
        if (int'(report.slot) != exp_report.slot || int'(report.count) != exp_report.count
            || report.status[ST_TRACK_CAP] !== exp_report.cap
            || report.status[ST_DUP_DEADLINE] !== exp_report.abort
            || event_strobe[EV_TRACK_CAP] !== exp_report.cap) begin
          errors++;
          $error("report slot %0d count %0d status %h, expected slot %0d count %0d cap %b abort %b",
                 report.slot, report.count, report.status, exp_report.slot, exp_report.count,
                 exp_report.cap, exp_report.abort);
        end
      end
    end
  end

  // ==========================================================================
  // RESET IN TRAFFIC
  // ==========================================================================
  // Reset falls while a kept list drains and tracks are still queued. The events in flight
  // are dropped from the model, and the first beat of the next event reaches the unit in
  // the first cycle after reset, ahead of the fitter's latency, which the empty track FIFO
  // allows.
  task automatic reset_in_traffic(input int event_number);
    lanes_t first;
    int waited = 0;
    while (!(kept.valid && kept_ready && expect_kept.size() > 1 && issue_q.size() > 0)) begin
      @(posedge clk);
      if (++waited > 20_000) begin
        errors++;
        $error("reset in traffic: no draining list with tracks queued");
        return;
      end
    end
    @(negedge clk);
    rst_n   = 1'b0;
    driving = 1'b0;
    foreach (expect_kept[k]) discarded += int'(expect_kept[k].last);
    issue_q.delete();
    fitter_line.delete();
    expect_kept.delete();
    expect_report.delete();
    foreach (event_aborted[slot]) event_aborted[slot] = 0;
    foreach (started[slot]) started[slot] = 1'b0;
    repeat (3) @(posedge clk);

    @(negedge clk);
    build_event(event_number, event_number % SLOTS);
    first = issue_q.pop_front();
    repeat (FIT_LATENCY) fitter_line.push_back('0);
    track_in = first;
    rst_n = 1'b1;
    driving = 1'b1;
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    automatic int seed;
    automatic string test = "random";
    // The simulator's own seed drives $urandom unless +seed= names another
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("TEST=%s", test));
    flood = test == "flood";
    track_in = '0;
    abort = '0;
    kept_ready = 1'b0;
    snapshot = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    driving = 1'b1;

    // Events are generated in slot order; a slot is reused only after its
    // report, as evt_mgr guarantees.
    for (int event_number = 0; event_number < (flood ? FLOOD_EVENTS : EVENTS); event_number++) begin
      automatic int slot = event_number % SLOTS;
      while (expect_report.size() >= SLOTS - 1) @(posedge clk);
      if (!flood && event_number == EVENTS / 2) begin
        reset_in_traffic(event_number);
        continue;
      end
      if (flood) build_flood_event(event_number, slot);
      else if (event_number % 10 == 7) build_kind_event(event_number / 10, slot);
      else build_event(event_number, slot);
    end
    while (expect_kept.size() > 0 || expect_report.size() > 0) @(posedge clk);
    repeat (20) @(posedge clk);

    $display("checks %0d, errors %0d, events %0d, cut by reset %0d", checks, errors, events_done,
             discarded);
    if (flood) begin
      $display("flood: %0d groups in %0d cycles, %0.3f cycles per group", flood_groups,
               flood_cycles, real'(flood_cycles) / real'(flood_groups));
      $display("removed %0d, multiple %0d, same group %0d, cap tracks %0d, cap events %0d",
               hit_removed, hit_multiple, hit_same_group, hit_cap_track, hit_cap);
      if (hit_multiple == 0 || hit_same_group == 0 || hit_cap == 0 || flood_groups == 0
          || events_done != FLOOD_EVENTS) begin
        errors++;
        $error("a required case was never reached");
      end
    end else begin
      $display(
          "cap %0d, left-out dropped %0d kept %0d, removed %0d, ties %0d, threshold off %0d, aborted %0d",
          hit_cap, hit_left_out_dropped, hit_left_out_kept, hit_removed, hit_tie,
          hit_threshold_off, hit_abort);
      if (hit_cap == 0 || hit_left_out_dropped == 0 || hit_left_out_kept == 0 || hit_removed == 0
          || hit_tie == 0 || hit_threshold_off == 0 || hit_abort == 0 || discarded == 0
          || events_done != EVENTS - discarded) begin
        errors++;
        $error("a required case was never reached");
      end
      $display(
          "four against five kept lower %0d, five against four kept lower %0d, four replaced five %0d, five replaced four %0d, ties kept four %0d, ties kept five %0d",
          hit_kind_kept[0], hit_kind_kept[1], hit_kind_replaced[0], hit_kind_replaced[1],
          hit_kind_tie[0], hit_kind_tie[1]);
      if (hit_kind_kept[0] == 0 || hit_kind_kept[1] == 0 || hit_kind_replaced[0] == 0
          || hit_kind_replaced[1] == 0 || hit_kind_tie[0] == 0 || hit_kind_tie[1] == 0) begin
        errors++;
        $error("a pair of kinds was never decided both ways");
      end
    end
    $display("kept parameter 4 at its upper limit %0d, at its lower limit %0d", hit_param4_max,
             hit_param4_min);
    if (hit_param4_max == 0 || hit_param4_min == 0) begin
      errors++;
      $error("parameter 4 never passed at a limit");
    end
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
