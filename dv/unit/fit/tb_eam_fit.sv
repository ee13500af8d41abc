// Unit test of the fit constant store and one fitter against a wide-integer model.
`timescale 1ns / 1ps

module tb_eam_fit;
  import eam_pkg::*;

  localparam int ROUNDS = 6;
  localparam int BEATS_PER_ROUND = 3000;
  localparam int CUT_BEATS_PER_ROUND = 1000;
  localparam int EDGE_ROUNDS = 3;
  localparam int OFFSET_GROUP = FIT_GROUPS - 1;
  localparam int ZERO_ROWS_ROUND = 4;  // from here sets with a missing layer load rows 10 and 11 as zero
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam longint VALUE_MAX = 131071;
  localparam longint VALUE_MIN = -131072;
  localparam longint CHI2_MAX = 262143;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  table_write_t table_write;
  table_read_t table_read;
  table_rdata_t table_rdata;
  logic [FIT_SETS-1:0][FIT_ROWS-1:0][FIT_COORDS-1:0][COEF_W-1:0] coef;
  logic [FIT_SETS-1:0][FIT_ROWS-1:0][OFFSET_W-1:0] offset;
  logic [FIT_SETS-1:0] set_kind;
  snapshot_t [SLOTS-1:0] snapshot;
  comb_beat_t comb_in;
  track_beat_t track_out;

  always #1.389 clk = ~clk;

  eam_fit_const u_fit_const (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_table_write(table_write),
      .i_table_read(table_read),
      .o_table_rdata(table_rdata),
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
      .i_veto(1'b0),
      .o_track(track_out)
  );

  // ==========================================================================
  // REFERENCE TABLE AND MODEL
  // ==========================================================================
  longint model_coef[FIT_SETS][FIT_ROWS][FIT_COORDS];
  longint model_offset[FIT_SETS][FIT_ROWS];
  bit model_kind[FIT_SETS];  // 1 for a five-parameter set

  int errors = 0;
  int checks = 0;
  int cycle = 0;

  // Coverage of the cases the test must reach
  int hit_set[FIT_SETS];
  int hit_sat_high = 0;
  int hit_sat_low = 0;
  int hit_chi2_sat = 0;
  int hit_pass = 0;
  int hit_fail = 0;
  int hit_pass_at_cut = 0;
  int hit_last = 0;
  int hit_set_kind[FIT_SETS][2];
  int hit_missing[2];
  int hit_left_out[2];
  int hit_at_cut[2];
  int hit_above_cut[2];
  int hit_param4_high = 0;  // saturated, with the chi-square below saturation
  int hit_param4_low = 0;
  int hit_chi2_sat_5p = 0;

  function automatic longint sext(input longint value, input int width);
    longint sign_bit = longint'(1) << (width - 1);
    longint mask = (longint'(1) << width) - 1;
    longint v = value & mask;
    return (v ^ sign_bit) - sign_bit;
  endfunction

  function automatic longint model_row(input int set, input int row, input longint x[FIT_COORDS],
                                       output bit sat_high, output bit sat_low);
    longint acc = model_offset[set][row];
    longint value;
    for (int j = 0; j < FIT_COORDS; j++) begin
      acc += model_coef[set][row][j] * x[j];
    end
    value = (acc + 2048) >>> 12;
    sat_high = value > VALUE_MAX;
    sat_low = value < VALUE_MIN;
    if (sat_high) value = VALUE_MAX;
    if (sat_low) value = VALUE_MIN;
    return value;
  endfunction

  typedef struct {
    bit valid;
    bit last;
    comb_t comb;
    bit five_param;
    longint param[FIT_PARAMS+1];  // parameter 4 is zero in a four-parameter track
    longint chi2;
    longint cut;
    bit pass;
  } expect_t;

  // A five-parameter set reads rows 0 to 4 as parameters and rows 5 to 11 as the chi-square
  // components, a four-parameter set rows 0 to 3 and 4 to 11.
  function automatic expect_t model_values(input comb_beat_t beat, input snapshot_t snap[SLOTS],
                                           input bit count);
    expect_t result;
    longint x[FIT_COORDS];
    longint sum = 0;
    longint value;
    int param_rows;
    bit sat_high;
    bit sat_low;
    bit param4_high = 0;
    bit param4_low = 0;
    result.valid = beat.valid;
    result.last = beat.last;
    result.comb = beat.comb;
    result.five_param = 0;
    result.param = '{default: 0};
    result.chi2 = 0;
    result.cut = 0;
    result.pass = 0;
    if (!beat.valid) return result;
    result.five_param = model_kind[beat.comb.set];
    param_rows = result.five_param ? FIT_PARAMS + 1 : FIT_PARAMS;
    for (int layer = 0; layer < LAYERS; layer++) begin
      x[2*layer]   = beat.comb.present[layer] ? longint'(beat.comb.coord[layer].phi) : 0;
      x[2*layer+1] = beat.comb.present[layer] ? longint'(beat.comb.coord[layer].z) : 0;
    end
    for (int row = 0; row < FIT_ROWS; row++) begin
      value = model_row(beat.comb.set, row, x, sat_high, sat_low);
      if (count && sat_high) hit_sat_high++;
      if (count && sat_low) hit_sat_low++;
      if (row < param_rows) result.param[row] = value;
      else sum += value * value;
      if (row == FIT_PARAMS && result.five_param) begin
        param4_high = sat_high;
        param4_low  = sat_low;
      end
    end
    result.chi2 = sum > CHI2_MAX ? CHI2_MAX : sum;
    result.cut = result.five_param ? longint'(snap[beat.comb.slot].chi2_cut_5p)
        : longint'(snap[beat.comb.slot].chi2_cut);
    result.pass = result.chi2 <= result.cut;
    if (count) begin
      if (sum > CHI2_MAX) hit_chi2_sat++;
      if (sum > CHI2_MAX && result.five_param) hit_chi2_sat_5p++;
      if (param4_high && sum < CHI2_MAX) hit_param4_high++;
      if (param4_low && sum < CHI2_MAX) hit_param4_low++;
      if (result.pass && result.chi2 == result.cut) hit_pass_at_cut++;
      if (result.chi2 < CHI2_MAX && result.chi2 == result.cut) hit_at_cut[result.five_param]++;
      if (result.chi2 < CHI2_MAX && result.chi2 == result.cut + 1) begin
        hit_above_cut[result.five_param]++;
      end
    end
    return result;
  endfunction

  function automatic expect_t model_fit(input comb_beat_t beat, input snapshot_t snap[SLOTS]);
    return model_values(beat, snap, 1'b1);
  endfunction

  // ==========================================================================
  // LOADER ACCESS
  // ==========================================================================
  function automatic logic [LOADER_ADDR_W-1:0] const_addr(input int set, input int row,
                                                          input int group);
    return LOADER_ADDR_W'((set << 6) | (row << 2) | group);
  endfunction

  function automatic logic [LOADER_DATA_W-1:0] group_data(input int set, input int row,
                                                          input int group);
    logic [LOADER_DATA_W-1:0] data = '0;
    if (group == OFFSET_GROUP) begin
      data[OFFSET_W-1:0] = OFFSET_W'(model_offset[set][row]);
      if (row == FIT_KIND_ROW) data[FIT_KIND_BIT] = model_kind[set];
    end else begin
      for (int i = 0; i < FIT_GROUP_COEFS; i++) begin
        data[COEF_W*i+:COEF_W] = COEF_W'(model_coef[set][row][FIT_GROUP_COEFS*group+i]);
      end
    end
    return data;
  endfunction

  task automatic write_word(input logic [LOADER_ADDR_W-1:0] addr,
                            input logic [LOADER_DATA_W-1:0] data, input logic [3:0] target);
    table_write <= '{valid: 1'b1, target: target, addr: addr, data: data};
    @(posedge clk);
  endtask

  // Back-to-back writes keep one assignment per cycle, so the idle word is
  // driven once after the last write.
  task automatic end_writes();
    table_write <= '0;
    @(posedge clk);
  endtask

  // The kind bit position of the offset beats of other rows gets random data, which the store
  // must ignore.
  task automatic write_group(input int set, input int row, input int group);
    logic [LOADER_DATA_W-1:0] data = group_data(set, row, group);
    if (group == OFFSET_GROUP && row != FIT_KIND_ROW) data[FIT_KIND_BIT] = 1'($urandom);
    write_word(const_addr(set, row, group), data, TGT_FIT_CONST);
  endtask

  task automatic check_read(input logic [LOADER_ADDR_W-1:0] addr, input logic [3:0] target,
                            input bit expect_valid, input logic [LOADER_DATA_W-1:0] expected);
    table_read <= '{valid: 1'b1, target: target, addr: addr};
    @(posedge clk);
    table_read <= '0;
    @(posedge clk);
    checks++;
    if (table_rdata.valid !== expect_valid || table_rdata.data !== expected) begin
      errors++;
      $error("readback %h target %0d: got valid %b data %h, expected %b %h", addr, target,
             table_rdata.valid, table_rdata.data, expect_valid, expected);
    end
  endtask

  task automatic check_group(input int set, input int row, input int group);
    check_read(const_addr(set, row, group), TGT_FIT_CONST, 1'b1, group_data(set, row, group));
  endtask

  task automatic check_table();
    for (int set = 0; set < FIT_SETS; set++) begin
      for (int row = 0; row < FIT_ROWS; row++) begin
        for (int group = 0; group < FIT_GROUPS; group++) check_group(set, row, group);
      end
    end
  endtask

  // ==========================================================================
  // STIMULUS
  // ==========================================================================
  typedef enum int {
    PROFILE_TINY,
    PROFILE_SMALL,
    PROFILE_FULL,
    PROFILE_EXTREME,
    PROFILE_ZERO_CHI,
    PROFILE_COUNT
  } profile_e;

  function automatic longint random_signed(input int width);
    return sext(longint'({$urandom, $urandom}), width);
  endfunction

  // param_rows is 4 or 5 by the set's kind, so that the zero chi-square profile keeps
  // parameter 4 of a five-parameter set at full range. Its offsets stay below the products,
  // so that a parameter saturates at both signs within one table.
  function automatic longint random_coef(input profile_e profile, input int row,
                                         input int param_rows);
    case (profile)
      PROFILE_TINY: return longint'($urandom_range(0, 4)) - 2;
      PROFILE_SMALL: return random_signed(9);
      PROFILE_FULL: return random_signed(COEF_W);
      PROFILE_EXTREME: return $urandom_range(0, 1) ? 131071 : -131072;
      default: return row < param_rows ? random_signed(COEF_W) : 0;
    endcase
  endfunction

  function automatic longint random_offset(input profile_e profile, input int row,
                                           input int param_rows);
    case (profile)
      PROFILE_TINY: return random_signed(20);
      PROFILE_SMALL: return random_signed(28);
      PROFILE_FULL: return random_signed(OFFSET_W);
      PROFILE_EXTREME: return $urandom_range(0, 1) ? (longint'(1) << 35) - 1 : -(longint'(1) << 35);
      default: return row < param_rows ? random_signed(OFFSET_W - 4) : 0;
    endcase
  endfunction

  // Kinds alternate over the sets in the first rounds, so every set is fitted as both kinds,
  // and are random after that. The two rounding-edge sets keep their kind while they hold edges.
  function automatic bit round_kind(input int set, input int round);
    if (round < EDGE_ROUNDS && set == FIT_SETS - 1) return 1'b0;
    if (round < EDGE_ROUNDS && set == FIT_SETS - 2) return 1'b1;
    if (round <= EDGE_ROUNDS) return 1'((set + round) % 2);
    return 1'($urandom);
  endfunction

  task automatic load_tables(input int round);
    profile_e profile;
    int param_rows;
    for (int set = 0; set < FIT_SETS; set++) begin
      profile = profile_e'((set + round) % PROFILE_COUNT);
      model_kind[set] = round_kind(set, round);
      param_rows = model_kind[set] ? FIT_PARAMS + 1 : FIT_PARAMS;
      for (int row = 0; row < FIT_ROWS; row++) begin
        for (int j = 0; j < FIT_COORDS; j++) begin
          model_coef[set][row][j] = random_coef(profile, row, param_rows);
        end
        model_offset[set][row] = random_offset(profile, row, param_rows);
      end
      if (round >= ZERO_ROWS_ROUND && set != 0) begin
        for (int row = FIT_ROWS - 2; row < FIT_ROWS; row++) begin
          for (int j = 0; j < FIT_COORDS; j++) model_coef[set][row][j] = 0;
          model_offset[set][row] = 0;
        end
      end
    end
    // Rounding edges in the first rounds: zero coefficients and offsets around
    // the half LSB and the saturation limits, rotated so that every edge lands
    // on a parameter row once, on the four rows of set 6 and the five of set 5.
    if (round < EDGE_ROUNDS) begin
      longint edge_offset[FIT_ROWS] = '{
          2047,
          2048,
          -2048,
          -2049,
          6143,
          6144,
          -6144,
          -6145,
          (longint'(131071) << 12) + 2047,
          (longint'(131071) << 12) + 2048,
          -(longint'(131072) << 12) - 2048,
          -(longint'(131072) << 12) - 2049
      };
      for (int row = 0; row < FIT_ROWS; row++) begin
        for (int j = 0; j < FIT_COORDS; j++) begin
          model_coef[FIT_SETS-1][row][j] = 0;
          model_coef[FIT_SETS-2][row][j] = 0;
        end
        model_offset[FIT_SETS-1][row] = edge_offset[(row+FIT_PARAMS*round)%FIT_ROWS];
        model_offset[FIT_SETS-2][row] = edge_offset[(row+(FIT_PARAMS+1)*round)%FIT_ROWS];
      end
    end
    for (int set = 0; set < FIT_SETS; set++) begin
      for (int row = 0; row < FIT_ROWS; row++) begin
        for (int group = 0; group < FIT_GROUPS; group++) begin
          write_group(set, row, group);
        end
      end
    end
    end_writes();
  endtask

  task automatic write_out_of_range();
    logic [LOADER_DATA_W-1:0] ones = '1;
    // set 7, rows 12 to 15, another target
    for (int group = 0; group < FIT_GROUPS; group++) begin
      write_word(const_addr(FIT_SETS, 0, group), ones, TGT_FIT_CONST);
      for (int row = FIT_ROWS; row < 16; row++) begin
        write_word(const_addr(0, row, group), ones, TGT_FIT_CONST);
      end
      write_word(const_addr(2, 3, group), ones, TGT_PATTERN);
    end
    end_writes();
    check_read(const_addr(FIT_SETS, 0, 0), TGT_FIT_CONST, 1'b1, '0);
    check_read(const_addr(0, FIT_ROWS, 3), TGT_FIT_CONST, 1'b1, '0);
    check_read(const_addr(1, 2, 1), TGT_MODULE_MAP, 1'b0, '0);
  endtask

  // Address bits above the set field are ignored on writes and reads alike
  task automatic write_stray_address_bits();
    logic [LOADER_DATA_W-1:0] ones = '1;
    for (int group = 0; group < FIT_GROUPS; group++) begin
      write_word(const_addr(1, 2, group) | LOADER_ADDR_W'(1 << (9 + group)), ones, TGT_FIT_CONST);
    end
    end_writes();
    check_read(const_addr(1, 2, 1) | LOADER_ADDR_W'(1 << 20), TGT_FIT_CONST, 1'b1,
               LOADER_DATA_W'({(FIT_GROUP_COEFS * COEF_W) {1'b1}}));
    check_read(const_addr(1, 2, 3) | LOADER_ADDR_W'(1 << 23), TGT_FIT_CONST, 1'b1,
               LOADER_DATA_W'({OFFSET_W{1'b1}}));

    // restore
    for (int group = 0; group < FIT_GROUPS; group++) begin
      write_word(const_addr(1, 2, group), group_data(1, 2, group), TGT_FIT_CONST);
    end
    end_writes();
  endtask

  // A read and a write of one word in the same cycle return the old word.
  task automatic check_read_during_write();
    logic [LOADER_DATA_W-1:0] old_data = group_data(3, 5, 1);
    table_read  <= '{valid: 1'b1, target: TGT_FIT_CONST, addr: const_addr(3, 5, 1)};
    table_write <= '{valid: 1'b1, target: TGT_FIT_CONST, addr: const_addr(3, 5, 1), data: '0};
    @(posedge clk);
    table_read  <= '0;
    table_write <= '0;
    for (int i = 0; i < FIT_GROUP_COEFS; i++) model_coef[3][5][4+i] = 0;
    @(posedge clk);
    checks++;
    if (table_rdata.valid !== 1'b1 || table_rdata.data !== old_data) begin
      errors++;
      $error("read during write returned %h, expected the old word %h", table_rdata.data, old_data);
    end
    check_read(const_addr(3, 5, 1), TGT_FIT_CONST, 1'b1, '0);
  endtask

  function automatic logic [FIT_W-1:0] random_cut(input int choice);
    case (choice % 4)
      0: return '1;
      1: return '0;
      2: return FIT_W'($urandom_range(0, 4000));
      default: return FIT_W'($urandom);
    endcase
  endfunction

  // Each set's kind is flipped through its row 0 offset beat and read back. A kind bit on the
  // offset beat of another row, and a change of bit 36 of row 0's first coefficient beat, must
  // leave the kind as it is.
  task automatic check_kind_writes();
    logic [LOADER_DATA_W-1:0] data;
    for (int set = 0; set < FIT_SETS; set++) begin
      model_kind[set] = !model_kind[set];
      write_group(set, FIT_KIND_ROW, OFFSET_GROUP);
      end_writes();
      check_group(set, FIT_KIND_ROW, OFFSET_GROUP);

      data = group_data(set, 7, OFFSET_GROUP);
      data[FIT_KIND_BIT] = !model_kind[set];
      write_word(const_addr(set, 7, OFFSET_GROUP), data, TGT_FIT_CONST);
      model_coef[set][FIT_KIND_ROW][2] ^= 1;
      write_group(set, FIT_KIND_ROW, 0);
      end_writes();
      check_group(set, 7, OFFSET_GROUP);
      check_group(set, FIT_KIND_ROW, 0);
      check_group(set, FIT_KIND_ROW, OFFSET_GROUP);
    end
  endtask

  function automatic snapshot_t random_snapshot(input int slot);
    snapshot_t snap = '0;
    snap.chi2_cut = random_cut(slot);
    snap.chi2_cut_5p = random_cut(slot + 1 + slot / 4);
    snap.dup_threshold = 3'($urandom);
    return snap;
  endfunction

  function automatic comb_beat_t random_beat(input int kind);
    comb_beat_t beat = '0;
    int missing;
    beat.comb.slot = SLOT_W'($urandom);
    if (kind == 0) begin
      beat.last = 1'b1;
      return beat;
    end
    if (kind == 1) begin
      // idle cycle with random payload, which must not leak out as a track
      beat.comb = comb_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      return beat;
    end
    beat.valid = 1'b1;
    beat.comb.road = ROAD_ID_W'($urandom);
    beat.comb.index = COMB_IDX_W'($urandom);
    beat.comb.left_out = 1'($urandom);
    beat.comb.set = SET_W'($urandom_range(0, FIT_SETS - 1));
    missing = int'(beat.comb.set) - 1;
    for (int layer = 0; layer < LAYERS; layer++) begin
      beat.comb.present[layer] = layer != missing;
      beat.comb.stub[layer] = STUB_IDX_W'($urandom);
      case ($urandom_range(
          0, 3
      ))
        0: beat.comb.coord[layer] = '{phi: '1, z: '1};
        1:
        beat.comb.coord[layer] = '{
            phi: PHI_COORD_W'($urandom_range(0, 63)),
            z: 10'($urandom_range(0, 15))
        };
        default: beat.comb.coord[layer] = coord_t'($urandom);
      endcase
    end
    // Missing layers sometimes carry stale coordinates, which must be ignored
    if ($urandom_range(0, 3) == 0) begin
      beat.comb.present = LAYERS'($urandom);
    end
    return beat;
  endfunction

  // ==========================================================================
  // CHECKER
  // ==========================================================================
  expect_t expect_q[$];
  bit checking = 1'b0;

  function automatic void compare(input expect_t exp_beat, input track_beat_t got);
    bit bad = 0;
    longint param4 = sext(longint'(got.track.param4), FIT_W);
    checks++;
    if (got.valid !== exp_beat.valid || got.last !== exp_beat.last) bad = 1;
    if (exp_beat.last && got.track.slot !== exp_beat.comb.slot) bad = 1;
    if (exp_beat.valid) begin
      hit_set[exp_beat.comb.set]++;
      hit_set_kind[exp_beat.comb.set][exp_beat.five_param]++;
      if (exp_beat.comb.set != 0) hit_missing[exp_beat.five_param]++;
      if (exp_beat.comb.left_out) hit_left_out[exp_beat.five_param]++;
      if (exp_beat.pass) hit_pass++;
      else hit_fail++;
      if (got.track.slot !== exp_beat.comb.slot || got.track.road !== exp_beat.comb.road
          || got.track.index !== exp_beat.comb.index || got.track.set !== exp_beat.comb.set
          || got.track.left_out !== exp_beat.comb.left_out
          || got.track.present !== exp_beat.comb.present
          || got.track.stub !== exp_beat.comb.stub) begin
        bad = 1;
      end
      for (int p = 0; p < FIT_PARAMS; p++) begin
        if (sext(longint'(got.track.param[p]), FIT_W) != exp_beat.param[p]) bad = 1;
      end
      if (param4 != exp_beat.param[FIT_PARAMS]) bad = 1;
      if (got.track.five_param !== exp_beat.five_param) bad = 1;
      if (longint'(got.track.chi2) != exp_beat.chi2 || got.track.pass !== exp_beat.pass) bad = 1;
    end
    if (exp_beat.last) hit_last++;
    if (bad) begin
      errors++;
      $error(
          "cycle %0d: fitter output valid %b last %b five %b params %p %0d chi2 %0d pass %b, expected valid %b last %b five %b params %p chi2 %0d cut %0d pass %b (set %0d)",
          cycle, got.valid, got.last, got.track.five_param, got.track.param, param4,
          got.track.chi2, got.track.pass, exp_beat.valid, exp_beat.last, exp_beat.five_param,
          exp_beat.param, exp_beat.chi2, exp_beat.cut, exp_beat.pass, exp_beat.comb.set);
    end
  endfunction

  snapshot_t snap_model[SLOTS];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: test still running after %0d cycles", WATCHDOG_CYCLES);
      $display("TEST FAILED");
      $finish;
    end
    if (checking) begin
      if (expect_q.size() == FIT_LATENCY) begin
        compare(expect_q.pop_front(), track_out);
      end
      expect_q.push_back(model_fit(comb_in, snap_model));
    end
  end

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  task automatic stream(input int beats);
    int kind;
    for (int n = 0; n < beats; n++) begin
      kind = $urandom_range(0, 19);
      comb_in <= random_beat(kind == 0 ? 0 : kind < 3 ? 1 : 2);
      @(posedge clk);
    end
    comb_in <= '0;
    repeat (FIT_LATENCY + 2) @(posedge clk);
  endtask

  // Each combination's slot gets the cut of the combination's kind at its chi-square or one
  // below it, and the other kind's cut on the other side, so that the wrong cut flips the pass
  // bit. The snapshot and its model change on the edge that takes the combination.
  task automatic stream_cut_edges(input int beats);
    comb_beat_t beat;
    expect_t expected;
    snapshot_t snap;
    longint own_cut;
    longint other_cut;
    int kind;
    for (int n = 0; n < beats; n++) begin
      kind = $urandom_range(0, 19);
      beat = random_beat(kind == 0 ? 0 : kind < 3 ? 1 : 2);
      if (beat.valid) begin
        expected = model_values(beat, snap_model, 1'b0);
        if (expected.chi2 > 0 && $urandom_range(0, 1) == 1) begin
          own_cut   = expected.chi2 - 1;
          other_cut = expected.chi2;
        end else begin
          own_cut   = expected.chi2;
          other_cut = expected.chi2 > 0 ? expected.chi2 - 1 : longint'(random_cut($urandom));
        end
        snap = snap_model[beat.comb.slot];
        if (expected.five_param) begin
          snap.chi2_cut_5p = FIT_W'(own_cut);
          snap.chi2_cut = FIT_W'(other_cut);
        end else begin
          snap.chi2_cut = FIT_W'(own_cut);
          snap.chi2_cut_5p = FIT_W'(other_cut);
        end
        snapshot[beat.comb.slot]   <= snap;
        snap_model[beat.comb.slot] <= snap;
      end
      comb_in <= beat;
      @(posedge clk);
    end
    comb_in <= '0;
    repeat (FIT_LATENCY + 2) @(posedge clk);
  endtask

  initial begin
    automatic int seed;
    automatic bit missing_bin = 0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    table_write = '0;
    table_read = '0;
    comb_in = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      snap_model[slot] = random_snapshot(slot);
      snapshot[slot]   = snap_model[slot];
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int round = 0; round < ROUNDS; round++) begin
      load_tables(round);
      if (round == 0) begin
        write_out_of_range();
        write_stray_address_bits();
        check_read_during_write();
      end
      if (round == EDGE_ROUNDS + 1) check_kind_writes();
      check_table();
      checking = 1'b1;
      stream(BEATS_PER_ROUND);
      stream_cut_edges(CUT_BEATS_PER_ROUND);
      checking = 1'b0;
      expect_q.delete();
      for (int slot = 0; slot < SLOTS; slot++) begin
        snap_model[slot] = random_snapshot(slot + round);
        snapshot[slot]   = snap_model[slot];
      end
    end

    // Reset in mid-stream must empty the pipeline: no track may leave after it
    fork
      stream(20);
    join_none
    repeat (5) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    disable fork;
    comb_in <= '0;
    repeat (FIT_LATENCY + 2) begin
      @(posedge clk);
      checks++;
      if (track_out.valid !== 1'b0 || track_out.last !== 1'b0) begin
        errors++;
        $error("track left the fitter after a reset");
      end
    end

    // The constants and kinds are kept through reset
    check_table();
    checking = 1'b1;
    stream(500);
    checking = 1'b0;

    $display("checks %0d, errors %0d", checks, errors);
    $display(
        "sets %p, saturated high %0d low %0d, chi2 saturated %0d, pass %0d fail %0d, at cut %0d, event ends %0d",
        hit_set, hit_sat_high, hit_sat_low, hit_chi2_sat, hit_pass, hit_fail, hit_pass_at_cut,
        hit_last);
    $display(
        "by kind: sets %p, missing layer %p, left out %p, at cut %p, one above %p; five-parameter: param 4 saturated high %0d low %0d, chi2 saturated %0d",
        hit_set_kind, hit_missing, hit_left_out, hit_at_cut, hit_above_cut, hit_param4_high,
        hit_param4_low, hit_chi2_sat_5p);
    for (int set = 0; set < FIT_SETS; set++) begin
      if (hit_set[set] == 0 || hit_set_kind[set][0] == 0 || hit_set_kind[set][1] == 0) begin
        missing_bin = 1;
      end
    end
    for (int k = 0; k < 2; k++) begin
      if (hit_missing[k] == 0 || hit_left_out[k] == 0 || hit_at_cut[k] == 0
          || hit_above_cut[k] == 0) begin
        missing_bin = 1;
      end
    end
    if (hit_sat_high == 0 || hit_sat_low == 0 || hit_chi2_sat == 0 || hit_pass == 0
        || hit_fail == 0 || hit_last == 0 || hit_param4_high == 0 || hit_param4_low == 0
        || hit_chi2_sat_5p == 0) begin
      missing_bin = 1;
    end
    if (missing_bin) begin
      errors++;
      $error("a required case was never reached");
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
