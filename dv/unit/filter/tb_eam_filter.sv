// Unit test of the fine filter, its constant store and a fitter beside it, against the reference model.
`timescale 1ns / 1ps

module tb_eam_filter;
  import eam_pkg::*;
  import eam_tb_pkg::tb_tables;
  import eam_tb_pkg::stream_item;
  import eam_tb_pkg::regs_t;
  import eam_tb_pkg::reset_regs;
  import eam_tb_pkg::loader_beat;
  import eam_tb_pkg::filter_beat;
  import eam_tb_pkg::filter_entry_data;
  import eam_tb_pkg::filter_seed_data;
  import eam_tb_pkg::const_beat;
  import eam_tb_pkg::sign_extend;
  import eam_tb_model_pkg::ref_model;
  import eam_tb_model_pkg::filter_verdict;
  import eam_tb_model_pkg::filter_check;

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int RANDOM_ROUNDS = 5;
  localparam int BEATS_PER_ROUND = 3000;
  localparam int SEED_FIELDS = 8;  // seed values 0 to 7, 6 and 7 name no layer
  localparam int SEED_COMBS = 24;  // combinations per set and seed load
  localparam int ENTRY_BEATS = FILTER_ENTRIES + 1;
  localparam int ADDR_STRAY_LOW = 7;  // address bits from here up are ignored
  localparam int STRAY_W = LOADER_ADDR_W - ADDR_STRAY_LOW;
  localparam longint PHI_MAX = 65535;
  localparam longint Z_MAX = 1023;
  localparam longint WINDOW_MAX = 262143;
  localparam longint RESIDUAL_MAX = 131071;
  localparam longint RESIDUAL_MIN = -131072;
  localparam longint ONE = 4096;  // 1.0 in the coefficient format

  // Edge plans of the sets in the edge phase
  localparam int PLAN_EDGE = 0;
  localparam int PLAN_SAT_HIGH_OK = 1;
  localparam int PLAN_SAT_HIGH_VETO = 2;
  localparam int PLAN_SAT_LOW_OK = 3;
  localparam int PLAN_SAT_LOW_VETO = 4;
  localparam int PLAN_HALF_POSITIVE = 5;
  localparam int PLAN_HALF_NEGATIVE = 6;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  table_write_t table_write;
  table_read_t table_read;
  table_rdata_t filter_rdata;
  table_rdata_t fit_rdata;
  filter_set_t [FIT_SETS-1:0] filter_set;
  logic [FIT_SETS-1:0][FIT_ROWS-1:0][FIT_COORDS-1:0][COEF_W-1:0] coef;
  logic [FIT_SETS-1:0][FIT_ROWS-1:0][OFFSET_W-1:0] offset;
  logic [FIT_SETS-1:0] set_kind;
  snapshot_t [SLOTS-1:0] snapshot;
  comb_beat_t comb_in;
  logic veto;
  track_beat_t track_out;

  always #1.389 clk = ~clk;

  eam_filter_const u_filter_const (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_table_write(table_write),
      .i_table_read(table_read),
      .o_table_rdata(filter_rdata),
      .o_set(filter_set)
  );

  eam_filter u_filter (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_comb(comb_in),
      .i_set(filter_set),
      .i_snapshot(snapshot),
      .o_veto(veto)
  );

  eam_fit_const u_fit_const (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_table_write(table_write),
      .i_table_read(table_read),
      .o_table_rdata(fit_rdata),
      .o_coef(coef),
      .o_offset(offset),
      .o_kind(set_kind)
  );

  eam_fit u_fit (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_comb(comb_in),
      .i_coef(coef),
      .i_offset(offset),
      .i_kind(set_kind),
      .i_snapshot(snapshot),
      .i_veto(veto),
      .o_track(track_out)
  );

  // ==========================================================================
  // MODEL STATE
  // ==========================================================================
  tb_tables tables;
  ref_model model;
  regs_t slot_regs[SLOTS];

  // Constants as loaded, for aiming the stimulus
  longint alpha[FIT_SETS][FILTER_ENTRIES];
  longint beta[FIT_SETS][FILTER_ENTRIES];
  longint gamma[FIT_SETS][FILTER_ENTRIES];
  longint window[FIT_SETS][FILTER_ENTRIES];
  int seed_a[FIT_SETS];
  int seed_b[FIT_SETS];
  bit set_enable[FIT_SETS];

  int errors = 0;
  int checks = 0;
  int veto_checks = 0;
  int track_checks = 0;
  int cycle = 0;

  // Cases the test must reach
  int hit_coord[FILTER_ENTRIES][2];  // filtered and checked: fails, passes
  int hit_edge[FILTER_ENTRIES][4];  // r = w, w + 1, -w, -(w + 1)
  int hit_sat[FILTER_ENTRIES][2];  // saturated high, low
  int hit_sat_low_window[2];  // saturated low with a window of 131,072 and of 131,071
  int hit_sat_high_window[2];  // saturated high with a window of 131,071 and of 131,070
  int hit_half[2];  // a rounding half at a window edge, prediction positive and negative
  int hit_pair[SEED_FIELDS][SEED_FIELDS];
  int hit_unit[2];  // an edge verdict with alpha, beta of -1 and its seed at 4,096 or more
  int hit_enable[2][2];  // a failing coordinate by snapshot bit and set bit
  int hit_unchecked[2];  // a failing unused layer, missing and left out, without a veto
  int hit_cut_veto = 0;  // chi-square within the cut and vetoed
  int hit_cut_fail_pass = 0;  // chi-square above the cut and not vetoed
  int hit_pass = 0;

  function automatic longint random_signed(input int width);
    return sign_extend(64'({$urandom, $urandom}), width);
  endfunction

  function automatic longint random_range(input longint low, input longint high);
    return low + longint'({$urandom, $urandom} % 64'(high - low + 1));
  endfunction

  function automatic snapshot_t to_snapshot(input regs_t regs);
    snapshot_t snap = '0;
    snap.majority = regs.majority;
    snap.dead_layers = regs.dead;
    snap.bank_enable = regs.bank_enable;
    snap.chi2_cut = regs.chi2_cut;
    snap.chi2_cut_5p = regs.chi2_cut_5p;
    snap.dup_threshold = regs.dup_threshold;
    snap.out_latency = regs.out_latency;
    snap.filter_enable = regs.filter_enable;
    return snap;
  endfunction

  task automatic set_slot(input int slot, input bit filter_on, input longint cut,
                          input longint cut_5p);
    slot_regs[slot].filter_enable = filter_on;
    slot_regs[slot].chi2_cut = FIT_W'(cut);
    slot_regs[slot].chi2_cut_5p = FIT_W'(cut_5p);
    snapshot[slot] <= to_snapshot(slot_regs[slot]);
  endtask

  // ==========================================================================
  // LOADER ACCESS
  // ==========================================================================
  task automatic write_beat(input logic [127:0] beat);
    table_write <= '{valid: 1'b1, target: beat[127:124], addr: beat[119:96], data: beat[95:0]};
    void'(tables.write(beat));
    @(posedge clk);
  endtask

  task automatic end_writes();
    table_write <= '0;
    @(posedge clk);
  endtask

  // Ignored data and address bits are random
  function automatic logic [127:0] entry_beat(input int set, input int entry);
    logic [ 95:0] data = {$urandom, $urandom, $urandom};
    logic [127:0] beat;
    if (entry == FILTER_SEED_ENTRY) begin
      data[6:0] = filter_seed_data(seed_a[set], seed_b[set], set_enable[set]) [6:0];
    end else begin
      data[89:0] = filter_entry_data(alpha[set][entry], beta[set][entry], gamma[set][entry],
                                     window[set][entry]) [89:0];
    end
    beat = filter_beat(set, entry, data);
    beat[96+ADDR_STRAY_LOW+:STRAY_W] = STRAY_W'($urandom);
    return beat;
  endfunction

  task automatic load_filter();
    int order[$];
    for (int n = 0; n < FIT_SETS * ENTRY_BEATS; n++) order.push_back(n);
    order.shuffle();
    foreach (order[n]) write_beat(entry_beat(order[n] / ENTRY_BEATS, order[n] % ENTRY_BEATS));
    end_writes();
  endtask

  // Parameter rows random and small, chi-square rows from their offsets alone, so that each
  // set has one chi-square whatever the coordinates
  task automatic load_fit(input int spread);
    for (int set = 0; set < FIT_SETS; set++) begin
      bit five = 1'($urandom);
      int param_rows = five ? FIT_PARAMS + 1 : FIT_PARAMS;
      for (int row = 0; row < FIT_ROWS; row++) begin
        for (int group = 0; group < FIT_GROUPS; group++) begin
          logic [95:0] data = '0;
          if (group == FIT_GROUPS - 1) begin
            longint row_offset = row < param_rows ? random_signed(
                24
            ) : longint'($urandom_range(
                0, spread
            )) <<< 12;
            data[OFFSET_W-1:0] = OFFSET_W'(row_offset);
            if (row == FIT_KIND_ROW) data[FIT_KIND_BIT] = five;
          end else if (row < param_rows) begin
            for (int i = 0; i < FIT_GROUP_COEFS; i++)
            data[COEF_W*i+:COEF_W] = COEF_W'(random_signed(8));
          end
          write_beat(const_beat(set, row, group, data));
        end
      end
    end
    end_writes();
  endtask

  // ==========================================================================
  // READBACK
  // ==========================================================================
  task automatic check_read(input logic [3:0] target, input logic [23:0] address,
                            input bit expect_valid, input logic [95:0] expected, input string what);
    table_read <= '{valid: 1'b1, target: target, addr: address};
    @(posedge clk);
    table_read <= '0;
    @(posedge clk);
    checks++;
    if (filter_rdata.valid !== expect_valid || (expect_valid && filter_rdata.data !== expected)) begin
      errors++;
      $error("%s: readback target %0d address %h is valid %b data %h, expected %b %h", what,
             target, address, filter_rdata.valid, filter_rdata.data, expect_valid, expected);
    end
  endtask

  function automatic logic [23:0] stray_address(input int set, input int entry);
    logic [23:0] address = 24'((set << 4) | entry);
    address[ADDR_STRAY_LOW+:STRAY_W] = STRAY_W'($urandom);
    return address;
  endfunction

  task automatic check_entries(input string what);
    for (int set = 0; set < FIT_SETS; set++) begin
      for (int entry = 0; entry < ENTRY_BEATS; entry++) begin
        logic [95:0] expected;
        if (!tables.readback(int'(TGT_FILTER), (set << 4) | entry, expected)) begin
          errors++;
          $error("%s: model entry %0d of set %0d never loaded", what, entry, set);
        end
        check_read(TGT_FILTER, stray_address(set, entry), 1'b1, expected, what);
      end
    end
  endtask

  // Writes outside the build, of another target and of an unknown one change no entry. Reads
  // outside the build return zero, and reads of another target are not answered.
  task automatic check_foreign_and_range();
    logic [95:0] ones = '1;
    for (int entry = 0; entry < 16; entry++) begin
      write_beat(loader_beat(int'(TGT_FILTER), (FIT_SETS << 4) | entry, ones));
    end
    for (int set = 0; set < FIT_SETS; set++) begin
      for (int entry = ENTRY_BEATS; entry < 16; entry++) begin
        write_beat(loader_beat(int'(TGT_FILTER), (set << 4) | entry, ones));
      end
      write_beat(loader_beat(5 + $urandom_range(0, 10), (set << 4) | $urandom_range(0, 12), ones));
    end
    end_writes();
    check_entries("after writes outside the build");
    for (int entry = 0; entry < 16; entry++) begin
      check_read(TGT_FILTER, 24'((FIT_SETS << 4) | entry), 1'b1, '0, "set 7");
    end
    for (int entry = ENTRY_BEATS; entry < 16; entry++) begin
      check_read(TGT_FILTER, 24'(($urandom_range(0, FIT_SETS - 1) << 4) | entry), 1'b1, '0,
                 "entry above 12");
    end
    check_read(TGT_FIT_CONST, 24'((2 << 4) | 3), 1'b0, '0, "fit constant target");
    check_read(TGT_PATTERN, 24'(5), 1'b0, '0, "pattern target");
  endtask

  // A read and a write of one entry in one cycle return the entry as it was before the write
  task automatic check_read_during_write();
    int set = $urandom_range(0, FIT_SETS - 1);
    int entry = $urandom_range(0, FILTER_ENTRIES - 1);
    logic [95:0] old_data;
    logic [127:0] beat;
    void'(tables.readback(int'(TGT_FILTER), (set << 4) | entry, old_data));
    window[set][entry] = WINDOW_MAX - window[set][entry];
    beat = entry_beat(set, entry);
    table_read  <= '{valid: 1'b1, target: TGT_FILTER, addr: 24'((set << 4) | entry)};
    table_write <= '{valid: 1'b1, target: beat[127:124], addr: beat[119:96], data: beat[95:0]};
    void'(tables.write(beat));
    @(posedge clk);
    table_read  <= '0;
    table_write <= '0;
    @(posedge clk);
    checks++;
    if (filter_rdata.valid !== 1'b1 || filter_rdata.data !== old_data) begin
      errors++;
      $error("read during write of set %0d entry %0d returned %h, expected the old %h", set, entry,
             filter_rdata.data, old_data);
    end
    check_entries("after the read during a write");
  endtask

  // ==========================================================================
  // CHECKER
  // ==========================================================================
  class expectation;
    bit valid;
    bit last;
    int slot;
    stream_item item;
  endclass

  expectation track_q[$];
  bit veto_q[$];
  bit checking = 1'b0;

  function automatic stream_item beat_item(input comb_beat_t beat);
    stream_item item = new();
    item.slot = int'(beat.comb.slot);
    item.road = int'(beat.comb.road);
    item.index = int'(beat.comb.index);
    item.set = int'(beat.comb.set);
    item.left_out = beat.comb.left_out;
    item.present = beat.comb.present;
    for (int layer = 0; layer < LAYERS; layer++) begin
      item.stub[layer] = int'(beat.comb.stub[layer]);
      item.phi[layer] = int'(beat.comb.coord[layer].phi);
      item.z[layer] = int'(beat.comb.coord[layer].z);
    end
    return item;
  endfunction

  // Coordinate of a seed layer for one entry, zero where the layer is missing or not named
  function automatic longint seed_coord(input stream_item item, input int layer, input int entry);
    if (layer >= LAYERS || !item.present[layer]) return 0;
    return entry % 2 == 0 ? item.phi[layer] : item.z[layer];
  endfunction

  // Cover points of one combination, from the model's verdict
  function automatic void sample (input stream_item item, input bit snapshot_on);
    filter_verdict verdict = filter_check(tables, item.set, item.present, item.phi, item.z, 1'b1);
    bit failing = 0;
    bit unused_failing = 0;
    bit used_failing = 0;
    for (int entry = 0; entry < FILTER_ENTRIES; entry++) begin
      longint r = verdict.residual[entry];
      longint w = verdict.window[entry];
      if (!verdict.checked[entry]) begin
        if (!verdict.ok[entry]) unused_failing = 1;
        continue;
      end
      if (!verdict.ok[entry]) used_failing = 1;
      if (!snapshot_on || !set_enable[item.set]) continue;
      hit_coord[entry][verdict.ok[entry]]++;
      if (!verdict.saturated[entry]) begin
        if (r == w) hit_edge[entry][0]++;
        if (r == w + 1) hit_edge[entry][1]++;
        if (r == -w) hit_edge[entry][2]++;
        if (r == -w - 1) hit_edge[entry][3]++;
      end
      if (verdict.saturated[entry]) begin
        hit_sat[entry][r<0]++;
        if (r < 0 && w == -RESIDUAL_MIN) hit_sat_low_window[0]++;
        if (r < 0 && w == -RESIDUAL_MIN - 1) hit_sat_low_window[1]++;
        if (r > 0 && w == RESIDUAL_MAX) hit_sat_high_window[0]++;
        if (r > 0 && w == RESIDUAL_MAX - 1) hit_sat_high_window[1]++;
      end
      if (alpha[item.set][entry] == 0 && beta[item.set][entry] == 0
          && (gamma[item.set][entry] & (ONE - 1)) == ONE / 2 && !verdict.saturated[entry]
          && (r == w || r == w + 1 || r == -w || r == -w - 1)) begin
        hit_half[gamma[item.set][entry]<0]++;
      end
      if (!verdict.saturated[entry] && (r == w || r == w + 1 || r == -w || r == -w - 1)) begin
        if (alpha[item.set][entry] == -1 && seed_coord(item, seed_a[item.set], entry) >= ONE)
          hit_unit[0]++;
        if (beta[item.set][entry] == -1 && seed_coord(item, seed_b[item.set], entry) >= ONE)
          hit_unit[1]++;
      end
    end
    hit_enable[snapshot_on][set_enable[item.set]] += used_failing;
    if (snapshot_on && set_enable[item.set]) begin
      if (unused_failing && !used_failing) hit_unchecked[item.left_out]++;
      if (seed_a[item.set] >= LAYERS || seed_b[item.set] >= LAYERS
          || (item.present[seed_a[item.set]] && item.present[seed_b[item.set]])) begin
        hit_pair[seed_a[item.set]][seed_b[item.set]]++;
      end
    end
  endfunction

  function automatic void compare_track(input expectation expected, input track_beat_t got);
    bit bad = 0;
    stream_item item = expected.item;
    checks++;
    track_checks++;
    if (got.valid !== expected.valid || got.last !== expected.last) bad = 1;
    if (expected.last && got.track.slot !== SLOT_W'(expected.slot)) bad = 1;
    if (expected.valid) begin
      if (int'(got.track.slot) != item.slot || int'(got.track.road) != item.road
          || int'(got.track.index) != item.index || int'(got.track.set) != item.set
          || got.track.present !== item.present || got.track.left_out !== item.left_out) begin
        bad = 1;
      end
      for (int k = 0; k < FIT_PARAMS; k++) begin
        if (sign_extend(64'(got.track.param[k]), FIT_W) != item.param[k]) bad = 1;
      end
      if (sign_extend(64'(got.track.param4), FIT_W) != item.param4) bad = 1;
      if (got.track.five_param !== item.five_param || longint'(got.track.chi2) != item.chi2)
        bad = 1;
      if (got.track.pass !== item.pass) bad = 1;
    end
    if (bad) begin
      errors++;
      $error(
          "cycle %0d: fitter track valid %b last %b chi2 %0d pass %b, expected valid %b last %b: %s",
          cycle, got.valid, got.last, got.track.chi2, got.track.pass, expected.valid,
          expected.last, expected.valid ? item.track_text() : "");
    end
  endfunction

  function automatic expectation expect_beat(input comb_beat_t beat);
    expectation expected = new();
    expected.valid = beat.valid;
    expected.last  = beat.last;
    expected.slot  = int'(beat.comb.slot);
    expected.item  = null;
    if (beat.valid) begin
      regs_t snap = slot_regs[beat.comb.slot];
      expected.item = beat_item(beat);
      model.fit(expected.item, snap);
      while (model.problems.size() > 0) begin
        errors++;
        $error("stimulus: %s", model.problems.pop_front());
      end
      sample (expected.item, snap.filter_enable);
      if (expected.item.veto && expected.item.chi2 <= longint'(expected.item.five_param
          ? snap.chi2_cut_5p : snap.chi2_cut)) begin
        hit_cut_veto++;
      end
      if (!expected.item.veto && expected.item.chi2 > longint'(expected.item.five_param
          ? snap.chi2_cut_5p : snap.chi2_cut)) begin
        hit_cut_fail_pass++;
      end
      hit_pass += expected.item.pass;
    end
    return expected;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: test still running after %0d cycles", WATCHDOG_CYCLES);
      $display("TEST FAILED");
      $finish;
    end
    if (checking) begin
      expectation expected;
      bit veto_expected;
      if (veto_q.size() == FILTER_LATENCY) begin
        veto_expected = veto_q.pop_front();
        checks++;
        veto_checks++;
        if (veto !== veto_expected) begin
          errors++;
          $error("cycle %0d: veto %b, expected %b for the combination %0d cycles earlier", cycle,
                 veto, veto_expected, FILTER_LATENCY);
        end
      end
      if (track_q.size() == FIT_LATENCY) compare_track(track_q.pop_front(), track_out);
      expected = expect_beat(comb_in);
      track_q.push_back(expected);
      veto_q.push_back(expected.valid ? expected.item.veto : 1'b0);
    end
  end

  // Idle cycles ahead of the first beat after reset, so the outputs are checked from then on.
  // The checker starts and stops at a falling edge, apart from the rising edge it samples on.
  task automatic start_checking();
    expectation idle = new();
    idle.valid = 0;
    idle.last  = 0;
    idle.slot  = 0;
    track_q.delete();
    veto_q.delete();
    repeat (FIT_LATENCY) track_q.push_back(idle);
    repeat (FILTER_LATENCY) veto_q.push_back(1'b0);
    checking = 1'b1;
  endtask

  task automatic drain_pipeline();
    comb_in <= '0;
    repeat (FIT_LATENCY + 2) @(posedge clk);
  endtask

  // ==========================================================================
  // STIMULUS
  // ==========================================================================
  function automatic longint coord_max(input int entry);
    return entry % 2 == 0 ? PHI_MAX : Z_MAX;
  endfunction

  // Prediction of an entry from the coordinates, to aim a residual
  function automatic longint predict(input int set, input int entry, input longint x[FIT_COORDS]);
    int coord = entry % 2;
    longint x_a = seed_a[set] < LAYERS ? x[2*seed_a[set]+coord] : 0;
    longint x_b = seed_b[set] < LAYERS ? x[2*seed_b[set]+coord] : 0;
    return (alpha[set][entry] * x_a + beta[set][entry] * x_b + gamma[set][entry] + ONE / 2) >>> 12;
  endfunction

  function automatic comb_beat_t make_beat(input int slot, input int set, input logic [5:0] present,
                                           input bit left_out, input longint x[FIT_COORDS]);
    comb_beat_t beat = '0;
    beat.valid = 1'b1;
    beat.comb.slot = SLOT_W'(slot);
    beat.comb.road = ROAD_ID_W'($urandom);
    beat.comb.index = COMB_IDX_W'($urandom);
    beat.comb.set = SET_W'(set);
    beat.comb.left_out = left_out;
    beat.comb.present = present;
    for (int layer = 0; layer < LAYERS; layer++) begin
      beat.comb.stub[layer] = STUB_IDX_W'($urandom);
      beat.comb.coord[layer].phi = PHI_COORD_W'(x[2*layer]);
      beat.comb.coord[layer].z = Z_COORD_W'(x[2*layer+1]);
    end
    return beat;
  endfunction

  task automatic send(input comb_beat_t beat);
    comb_in <= beat;
    @(posedge clk);
  endtask

  // Idle beats with random payload and event ends between combinations
  task automatic send_gap();
    comb_beat_t beat;
    case ($urandom_range(
        0, 5
    ))
      0: begin
        beat = '0;
        beat.last = 1'b1;
        beat.comb.slot = SLOT_W'($urandom);
        send(beat);
      end
      1: begin
        beat = comb_beat_t'({
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        });
        beat.valid = 1'b0;
        beat.last = 1'b0;
        send(beat);
      end
      default: ;
    endcase
  endtask

  // ------------------------------------------------------------------------
  // EDGE PHASE
  // ------------------------------------------------------------------------
  // Coefficients zero, so that each entry predicts its offset alone. Set 0 has windows of a few
  // hundred, sets 1 to 4 put the residual past the signed range with windows on both sides of
  // its limits, and sets 5 and 6 put the offsets at and next to a rounding half, with the
  // prediction positive and negative.
  task automatic plan_edges();
    longint delta[4] = '{ONE / 2 - 1, ONE / 2, -ONE / 2, -ONE / 2 - 1};
    for (int set = 0; set < FIT_SETS; set++) begin
      seed_a[set] = $urandom_range(0, SEED_FIELDS - 1);
      seed_b[set] = $urandom_range(0, SEED_FIELDS - 1);
      set_enable[set] = 1'b1;
      for (int entry = 0; entry < FILTER_ENTRIES; entry++) begin
        bit phi = entry % 2 == 0;
        longint predicted;
        alpha[set][entry] = 0;
        beta[set][entry]  = 0;
        case (set)
          PLAN_EDGE, PLAN_HALF_POSITIVE: begin
            predicted = phi ? random_range(3000, 60000) : random_range(300, 700);
            window[set][entry] = entry == 3 ? 0 :
                phi ? random_range(0, 2000) : random_range(0, 250);
            gamma[set][entry] = (predicted <<< 12)
                + (set == PLAN_HALF_POSITIVE ? delta[entry%4] : longint'($urandom_range(0, 4095)) -
                2048);
          end
          PLAN_SAT_HIGH_OK, PLAN_SAT_HIGH_VETO: begin
            predicted = phi ? -100000 : -131000;
            window[set][entry] = set == PLAN_SAT_HIGH_OK ? RESIDUAL_MAX : RESIDUAL_MAX - 1;
            gamma[set][entry] = predicted <<< 12;
          end
          PLAN_SAT_LOW_OK, PLAN_SAT_LOW_VETO: begin
            predicted = phi ? 150000 : 131500;
            window[set][entry] = set == PLAN_SAT_LOW_OK ? -RESIDUAL_MIN : -RESIDUAL_MIN - 1;
            gamma[set][entry] = predicted <<< 12;
          end
          default: begin
            predicted = -longint'($urandom_range(1, 30));
            window[set][entry] = random_range(40, 250);
            gamma[set][entry] = (predicted <<< 12) + delta[(entry+1)%4];
          end
        endcase
      end
    end
  endtask

  // Coordinates of the other entries, inside their windows
  function automatic longint inside_value(input int set, input int entry,
                                          input longint x[FIT_COORDS]);
    longint predicted = predict(set, entry, x);
    case (set)
      PLAN_SAT_HIGH_OK, PLAN_SAT_LOW_OK: return random_range(0, coord_max(entry));
      PLAN_SAT_HIGH_VETO: return random_range(0, entry % 2 == 0 ? 31070 : 70);
      PLAN_SAT_LOW_VETO: return random_range(entry % 2 == 0 ? 18929 : 429, coord_max(entry));
      PLAN_HALF_NEGATIVE: return 0;
      default: return predicted;
    endcase
  endfunction

  // Values of the entry under test: at the window edges, or at and past the saturation limits
  function automatic void edge_values(input int set, input int entry, input longint x[FIT_COORDS],
                                      ref longint values[$]);
    longint predicted = predict(set, entry, x);
    longint w = window[set][entry];
    bit phi = entry % 2 == 0;
    values.delete();
    case (set)
      PLAN_SAT_HIGH_OK, PLAN_SAT_HIGH_VETO: begin
        values.push_back(coord_max(entry));
        values.push_back(phi ? 31071 : 71);
        values.push_back(phi ? 31070 : 70);
      end
      PLAN_SAT_LOW_OK, PLAN_SAT_LOW_VETO: begin
        values.push_back(0);
        values.push_back(phi ? 18928 : 428);
        values.push_back(phi ? 18929 : 429);
      end
      PLAN_HALF_NEGATIVE: begin
        values.push_back(predicted + w);
        values.push_back(predicted + w + 1);
      end
      default: begin
        values.push_back(predicted + w);
        values.push_back(predicted + w + 1);
        values.push_back(predicted - w);
        values.push_back(predicted - w - 1);
      end
    endcase
  endfunction

  task automatic edge_phase();
    int slot = 0;
    plan_edges();
    load_filter();
    check_entries("edge constants");
    for (int s = 0; s < SLOTS; s++)
      set_slot(s, 1'b1, $urandom_range(0, 3000), $urandom_range(0, 3000));
    @(posedge clk);
    for (int set = 0; set < FIT_SETS; set++) begin
      for (int entry = 0; entry < FILTER_ENTRIES; entry++) begin
        longint values[$];
        longint x[FIT_COORDS];
        foreach (x[e]) x[e] = 0;
        for (int e = 0; e < FIT_COORDS; e++) x[e] = inside_value(set, e, x);
        edge_values(set, entry, x, values);
        foreach (values[v]) begin
          longint y[FIT_COORDS] = x;
          y[entry] = values[v];
          send(make_beat(slot, set, '1, 1'b0, y));
          slot = (slot + 1) % SLOTS;
          send_gap();

          // The same coordinate on a missing or left-out layer is not checked
          if (v == 1) begin
            logic [5:0] present = '1;
            present[entry/2] = 1'b0;
            send(make_beat(slot, set, present, 1'b0, y));
            send(make_beat(slot, set, present, 1'b1, y));
          end
        end
      end
    end
    drain_pipeline();
  endtask

  // ------------------------------------------------------------------------
  // SEED PHASE
  // ------------------------------------------------------------------------
  // Every pair of seed fields, seven to a load. The seed entries predict the seed coordinate
  // itself, so they pass exactly when the right seeds are used, and the other entries lie on
  // a line through the seeds with one of them at a window edge.
  task automatic plan_seeds(input int first_pair);
    for (int set = 0; set < FIT_SETS; set++) begin
      int pair = (first_pair + set) % (SEED_FIELDS * SEED_FIELDS);
      seed_a[set] = pair / SEED_FIELDS;
      seed_b[set] = pair % SEED_FIELDS;
      set_enable[set] = 1'b1;
      for (int entry = 0; entry < FILTER_ENTRIES; entry++) begin
        int layer = entry / 2;
        bit phi = entry % 2 == 0;
        alpha[set][entry] = random_range(0, ONE);
        beta[set][entry] = random_range(0, ONE);
        gamma[set][entry] = ((phi ? random_range(0, 8000) : random_range(0, 100)) <<< 12) +
            random_range(0, ONE - 1);
        window[set][entry] = phi ? random_range(0, 1000) : random_range(0, 100);
        if (layer == seed_a[set] || layer == seed_b[set]) begin
          alpha[set][entry]  = layer == seed_a[set] ? ONE : 0;
          beta[set][entry]   = layer == seed_b[set] && layer != seed_a[set] ? ONE : 0;
          gamma[set][entry]  = 0;
          window[set][entry] = $urandom_range(0, 1) ? 0 : window[set][entry];
        end
      end
    end
  endtask

  task automatic seed_combinations(input int set, input int slot, input bit far = 0);
    for (int n = 0; n < SEED_COMBS; n++) begin
      longint x[FIT_COORDS];
      logic [5:0] present = '1;
      bit left_out = 0;
      int target;
      int missing = -1;
      if (n % 4 == 3) begin
        missing = $urandom_range(0, LAYERS - 1);
        present[missing] = 1'b0;
        left_out = 1'($urandom);
      end
      for (int e = 0; e < FIT_COORDS; e++) begin
        x[e] = e % 2 == 0 ? random_range(0, 25000) : random_range(0, 400);
        if (far && (e / 2 == seed_a[set] || e / 2 == seed_b[set])) x[e] += coord_max(e) / 2;
        if (!present[e/2]) x[e] = 0;
      end
      do
      target = $urandom_range(0, FIT_COORDS - 1);
      while (target / 2 == seed_a[set] || target / 2 == seed_b[set]);
      for (int e = 0; e < FIT_COORDS; e++) begin
        if (e / 2 == seed_a[set] || e / 2 == seed_b[set] || !present[e/2]) continue;
        x[e] = predict(set, e, x) + random_range(-window[set][e], window[set][e]);
        if (x[e] < 0) x[e] = -x[e];
      end
      begin
        longint predicted = predict(set, target, x);
        longint w = window[set][target];
        longint choice[4] = '{predicted + w, predicted + w + 1, predicted - w, predicted - w - 1};
        longint value = choice[n%4];
        if (value >= 0 && value <= coord_max(target)) x[target] = value;
      end
      if (missing >= 0) begin
        // stale coordinates on the unused layer
        x[2*missing]   = random_range(0, PHI_MAX);
        x[2*missing+1] = random_range(0, Z_MAX);
      end
      send(make_beat(slot, set, present, left_out, x));
      send_gap();
    end
  endtask

  task automatic seed_phase();
    for (int first = 0; first < SEED_FIELDS * SEED_FIELDS; first += FIT_SETS) begin
      plan_seeds(first);
      load_filter();
      check_entries($sformatf("seed load from pair %0d", first));
      for (int s = 0; s < SLOTS; s++)
      set_slot(s, 1'b1, $urandom_range(0, 3000), $urandom_range(0, 3000));
      @(posedge clk);
      for (int set = 0; set < FIT_SETS; set++) seed_combinations(set, $urandom_range(0, SLOTS - 1));
      drain_pipeline();
    end
  endtask

  // ------------------------------------------------------------------------
  // UNIT COEFFICIENT PHASE
  // ------------------------------------------------------------------------
  // Alpha and beta of -1 or +1 in their last place, so a coefficient of -1 is a field of all
  // ones. The seeds lie in the upper half of their range, where one product moves the
  // prediction by up to 16, and the seed layers' own windows are the widest, so that the
  // verdict turns on the other entries alone.
  task automatic plan_units(input int round);
    for (int set = 0; set < FIT_SETS; set++) begin
      seed_a[set] = $urandom_range(0, LAYERS - 1);
      do seed_b[set] = $urandom_range(0, LAYERS - 1); while (seed_b[set] == seed_a[set]);
      set_enable[set] = 1'b1;
      for (int entry = 0; entry < FILTER_ENTRIES; entry++) begin
        int layer = entry / 2;
        bit phi = entry % 2 == 0;
        alpha[set][entry] = (set + round) % 3 == 1 ? 1 : -1;
        beta[set][entry] = (set + round) % 3 == 2 ? 1 : -1;
        gamma[set][entry] = ((phi ? random_range(2000, 30000) : random_range(300, 600)) <<< 12) +
            random_range(0, ONE - 1);
        window[set][entry] = phi ? random_range(0, 1000) : random_range(0, 100);
        if (layer == seed_a[set] || layer == seed_b[set]) window[set][entry] = WINDOW_MAX;
      end
    end
  endtask

  task automatic unit_phase();
    for (int round = 0; round < 3; round++) begin
      plan_units(round);
      load_filter();
      check_entries($sformatf("unit coefficients, load %0d", round));
      for (int s = 0; s < SLOTS; s++)
      set_slot(s, 1'b1, $urandom_range(0, 3000), $urandom_range(0, 3000));
      @(posedge clk);
      for (int set = 0; set < FIT_SETS; set++) begin
        seed_combinations(set, $urandom_range(0, SLOTS - 1), 1'b1);
      end
      drain_pipeline();
    end
  endtask

  // ------------------------------------------------------------------------
  // RANDOM PHASE
  // ------------------------------------------------------------------------
  task automatic random_constants(input int round);
    for (int set = 0; set < FIT_SETS; set++) begin
      int profile = (set + round) % 4;
      seed_a[set] = $urandom_range(0, SEED_FIELDS - 1);
      seed_b[set] = $urandom_range(0, SEED_FIELDS - 1);
      set_enable[set] = 1'($urandom);
      for (int entry = 0; entry < FILTER_ENTRIES; entry++) begin
        case (profile)
          0: begin
            alpha[set][entry]  = random_range(-ONE, ONE);
            beta[set][entry]   = random_range(-ONE, ONE);
            gamma[set][entry]  = random_signed(30);
            window[set][entry] = random_range(0, 70000);
          end
          1: begin
            alpha[set][entry]  = random_signed(COEF_W);
            beta[set][entry]   = random_signed(COEF_W);
            gamma[set][entry]  = random_signed(FILTER_GAMMA_W);
            window[set][entry] = random_range(0, WINDOW_MAX);
          end
          2: begin
            alpha[set][entry]  = random_range(0, ONE);
            beta[set][entry]   = random_range(0, ONE);
            gamma[set][entry]  = random_signed(16);
            window[set][entry] = random_range(0, 20000);
          end
          default: begin
            // Extreme products and offsets, windows at the two saturated magnitudes, so a
            // wrapped prediction turns the verdict
            alpha[set][entry] = $urandom_range(0, 1) ? RESIDUAL_MAX : RESIDUAL_MIN;
            beta[set][entry] = $urandom_range(0, 1) ? RESIDUAL_MAX : RESIDUAL_MIN;
            gamma[set][entry] = $urandom_range(0, 1) ? (longint'(1) <<< (FILTER_GAMMA_W - 1)) - 1 :
                -(longint'(1) <<< (FILTER_GAMMA_W - 1));
            window[set][entry] = $urandom_range(0, 1) ? RESIDUAL_MAX : -RESIDUAL_MIN;
          end
        endcase
      end
    end
  endtask

  function automatic comb_beat_t random_beat();
    comb_beat_t beat = comb_beat_t'({
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    });
    beat.valid = 1'b1;
    beat.last = 1'b0;
    beat.comb.set = SET_W'($urandom_range(0, FIT_SETS - 1));
    case ($urandom_range(
        0, 3
    ))
      0: beat.comb.present = '1;
      1: begin
        beat.comb.present = '1;
        beat.comb.present[$urandom_range(0, LAYERS-1)] = 1'b0;
      end
      default: beat.comb.present = LAYERS'($urandom);
    endcase
    for (int layer = 0; layer < LAYERS; layer++) begin
      case ($urandom_range(
          0, 3
      ))
        0: beat.comb.coord[layer] = '{phi: '1, z: '1};
        1:
        beat.comb.coord[layer] = '{
            phi: PHI_COORD_W'($urandom_range(0, 63)),
            z: Z_COORD_W'($urandom_range(0, 15))
        };
        default: ;
      endcase
    end
    return beat;
  endfunction

  task automatic random_phase(input int round);
    random_constants(round);
    load_filter();
    check_entries($sformatf("random round %0d", round));
    for (int s = 0; s < SLOTS; s++) begin
      set_slot(s, s % 2 == 1 || $urandom_range(0, 2) == 0, $urandom_range(0, 3000), $urandom_range(
               0, 3000));
    end
    @(posedge clk);
    for (int n = 0; n < BEATS_PER_ROUND; n++) begin
      if ($urandom_range(0, 9) < 8) send(random_beat());
      else send_gap();
    end
    drain_pipeline();
  endtask

  // ------------------------------------------------------------------------
  // ENABLE PHASE
  // ------------------------------------------------------------------------
  // Every window zero and every offset far off, so each used coordinate fails, and the veto
  // follows the snapshot bit and the set bit alone
  task automatic enable_phase();
    for (int set = 0; set < FIT_SETS; set++) begin
      set_enable[set] = set % 2 == 0;
      for (int entry = 0; entry < FILTER_ENTRIES; entry++) begin
        alpha[set][entry]  = 0;
        beta[set][entry]   = 0;
        gamma[set][entry]  = longint'(100000) <<< 12;
        window[set][entry] = 0;
      end
    end
    load_filter();
    check_entries("enable constants");
    for (int s = 0; s < SLOTS; s++) set_slot(s, s % 2 == 0, 3000, 3000);
    @(posedge clk);
    for (int n = 0; n < 8 * FIT_SETS * SLOTS; n++) begin
      comb_beat_t beat = random_beat();
      beat.comb.set  = SET_W'(n % FIT_SETS);
      beat.comb.slot = SLOT_W'((n / FIT_SETS) % SLOTS);
      if (beat.comb.present == '0) beat.comb.present[0] = 1'b1;
      send(beat);
    end
    drain_pipeline();
  endtask

  // ------------------------------------------------------------------------
  // RESET
  // ------------------------------------------------------------------------
  // Reset in mid-stream leaves no veto and no track behind, and keeps the constants
  task automatic reset_phase();
    fork
      for (int n = 0; n < 40; n++) send(random_beat());
    join_none
    repeat (12) @(posedge clk);
    @(negedge clk);
    checking = 1'b0;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    disable fork;
    comb_in <= '0;
    rst_n   <= 1'b1;
    @(negedge clk);
    start_checking();
    repeat (FIT_LATENCY + 2) @(posedge clk);
    check_entries("after reset");
    for (int n = 0; n < 500; n++) send(random_beat());
    drain_pipeline();
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  function automatic bit all_hit();
    bit ok = 1;
    for (int entry = 0; entry < FILTER_ENTRIES; entry++) begin
      for (int k = 0; k < 2; k++) if (hit_coord[entry][k] == 0 || hit_sat[entry][k] == 0) ok = 0;
      for (int k = 0; k < 4; k++) if (hit_edge[entry][k] == 0) ok = 0;
    end
    for (int k = 0; k < 2; k++) begin
      if (hit_sat_low_window[k] == 0 || hit_sat_high_window[k] == 0 || hit_half[k] == 0
          || hit_unchecked[k] == 0) begin
        ok = 0;
      end
      for (int j = 0; j < 2; j++) if (hit_enable[k][j] == 0) ok = 0;
    end
    foreach (hit_pair[a, b]) if (hit_pair[a][b] == 0) ok = 0;
    if (hit_unit[0] == 0 || hit_unit[1] == 0) ok = 0;
    if (hit_cut_veto == 0 || hit_cut_fail_pass == 0 || hit_pass == 0) ok = 0;
    return ok;
  endfunction

  initial begin
    automatic int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    tables = new(2, 1024);
    model = new(tables, 2, 1024, 2, 256);
    table_write = '0;
    table_read = '0;
    comb_in = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_regs[slot] = reset_regs(2);
      snapshot[slot]  = to_snapshot(slot_regs[slot]);
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    start_checking();

    load_fit(20);
    edge_phase();
    check_foreign_and_range();
    check_read_during_write();
    seed_phase();
    load_fit(12);
    enable_phase();
    for (int round = 0; round < RANDOM_ROUNDS; round++) begin
      if (round == 2) load_fit(25);
      random_phase(round);
    end
    reset_phase();
    unit_phase();
    @(negedge clk);
    checking = 1'b0;

    $display("checks %0d (vetoes %0d, tracks %0d), errors %0d", checks, veto_checks, track_checks,
             errors);
    $display("verdicts by coordinate (fail, pass) %p", hit_coord);
    $display("edges by coordinate (w, w+1, -w, -w-1) %p", hit_edge);
    $display(
        "saturated by coordinate (high, low) %p, low at windows 131072/131071 %p, high at 131071/131070 %p",
        hit_sat, hit_sat_low_window, hit_sat_high_window);
    $display(
        "halves at an edge (positive, negative) %p, unused layers failing (missing, left out) %p",
        hit_half, hit_unchecked);
    $display("failing coordinates by snapshot and set bit %p", hit_enable);
    $display("seed pairs %p", hit_pair);
    $display("edge verdicts with a coefficient of -1 (alpha, beta) %p", hit_unit);
    $display("within the cut and vetoed %0d, above the cut and not vetoed %0d, passed %0d",
             hit_cut_veto, hit_cut_fail_pass, hit_pass);
    if (!all_hit()) begin
      errors++;
      $error("a required case was never reached");
    end
    if (veto_checks == 0 || track_checks == 0) begin
      errors++;
      $error("the veto or the track was never compared");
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
