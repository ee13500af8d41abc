// Port formats, link and loader transactions and table images of the top-level testbench.
package eam_tb_pkg;

  // ==========================================================================
  // DIMENSIONS AND LIMITS
  // ==========================================================================
  localparam int LAYERS = 6;
  localparam int SLOTS = 8;
  localparam int ID_W = 16;
  localparam int ID_MOD = 65536;
  localparam int STUB_W = 32;
  localparam int OUT_W = 64;
  localparam int LOADER_W = 128;
  localparam int AXIL_ADDR_W = 12;
  localparam int AXIL_DATA_W = 32;
  localparam int MAX_LANES = 4;

  localparam int MODULES = 4096;
  localparam int SUPERSTRIPS = 1024;
  localparam int SS_MAX = 1023;
  localparam int HOT_WORDS = 16;
  localparam int HOT_WORD_W = 64;
  localparam int MAP_ENTRY_W = 48;
  localparam int PATTERN_WORD_W = 12;
  localparam int PATTERN_W = 73;  // six words and the loaded bit

  localparam int MAX_STUBS = 128;
  localparam int SS_CAP = 8;
  localparam int ROAD_CAP = 256;
  localparam int ROAD_COMB_CAP = 16;
  localparam int USABLE_STUBS = 16;
  localparam int COUNTED_STUBS = 32;
  localparam int TRACK_CAP = 64;

  localparam int FIT_SETS = 7;
  localparam int FIT_ROWS = 12;
  localparam int FIT_COORDS = 12;
  localparam int FIT_PARAMS = 4;
  localparam int CHI_TERMS = 8;
  localparam int FIVE_PARAMS = 5;
  localparam int FIVE_CHI_TERMS = 7;
  localparam int FIT_GROUPS = 4;
  localparam int GROUP_COEFS = 4;
  localparam int COEF_W = 18;
  localparam int OFFSET_W = 36;
  localparam int FIT_W = 18;
  localparam int FIT_ROUND = 2048;
  localparam int FIT_SHIFT = 12;
  localparam longint FIT_MAX = 131071;
  localparam longint FIT_MIN = -131072;
  localparam longint CHI2_MAX = 262143;
  localparam int KIND_ROW = 0;
  localparam int KIND_BIT = 36;  // in the offset beat of row 0
  localparam int ROAD_LOW_W = 10;

  // Fine filter, one entry per fit coordinate and one of seeds and enable
  localparam int FILTER_ENTRIES = FIT_COORDS;
  localparam int FILTER_SEED_ENTRY = FIT_COORDS;
  localparam int GAMMA_W = 36;
  localparam int WINDOW_W = 18;

  localparam int STALE_WINDOW = 144;
  localparam int NEXT_GUARD = 100;
  localparam int STALE_DEPTH = 8;
  localparam int EVENT_PERIOD = 144;
  localparam int LATENCY_BOUND = 600;

  // ==========================================================================
  // BEAT TYPES
  // ==========================================================================
  localparam logic [1:0] BEAT_HEADER = 2'd0;
  localparam logic [1:0] BEAT_STUB = 2'd1;
  localparam logic [1:0] BEAT_COUNT = 2'd2;
  localparam logic [1:0] BEAT_CRC = 2'd3;

  localparam logic [1:0] OUT_FIRST = 2'd0;
  localparam logic [1:0] OUT_SECOND = 2'd1;
  localparam logic [1:0] OUT_TRAILER = 2'd2;

  // ==========================================================================
  // STATUS BITS
  // ==========================================================================
  localparam int STATUS_W = 16;
  localparam int ST_FLUSHED = 0;
  localparam int ST_LATE = 1;
  localparam int ST_ID_JUMP = 2;
  localparam int ST_ID_MISMATCH = 3;
  localparam int ST_INPUT_DEADLINE = 4;
  localparam int ST_OVERLONG = 5;
  localparam int ST_SS_CAP = 6;
  localparam int ST_ROAD_CAP = 7;
  localparam int ST_ROAD_COMB_CAP = 8;
  localparam int ST_COMB_CAP = 9;
  localparam int ST_TRACK_CAP = 10;
  localparam int ST_ENC_DEADLINE = 11;
  localparam int ST_COMB_DEADLINE = 12;
  localparam int ST_DUP_DEADLINE = 13;
  localparam int ST_FIFO_OVERFLOW = 14;
  localparam int ST_LINK_ERROR = 15;

  // ==========================================================================
  // REGISTERS
  // ==========================================================================
  localparam logic [11:0] REG_CTRL = 12'h000;
  localparam logic [11:0] REG_STATUS = 12'h004;
  localparam logic [11:0] REG_MAJORITY = 12'h008;
  localparam logic [11:0] REG_DEAD_LAYERS = 12'h00C;
  localparam logic [11:0] REG_BANK_ENABLE = 12'h010;
  localparam logic [11:0] REG_CHI2_CUT = 12'h014;
  localparam logic [11:0] REG_DUP_THRESHOLD = 12'h018;
  localparam logic [11:0] REG_OUT_LATENCY = 12'h01C;
  localparam logic [11:0] REG_INPUT_DEADLINE = 12'h020;
  localparam logic [11:0] REG_ENC_DEADLINE = 12'h024;
  localparam logic [11:0] REG_COMB_DEADLINE = 12'h028;
  localparam logic [11:0] REG_DUP_DEADLINE = 12'h02C;
  localparam logic [11:0] REG_LOADER_STATUS = 12'h030;
  localparam logic [11:0] REG_READBACK_ADDR = 12'h034;
  localparam logic [11:0] REG_READBACK_STATUS = 12'h038;
  localparam logic [11:0] REG_READBACK_DATA0 = 12'h03C;
  localparam logic [11:0] REG_BUILD = 12'h048;
  localparam logic [11:0] REG_VERSION = 12'h04C;
  localparam logic [11:0] REG_LAST_EVENT_ID = 12'h050;
  localparam logic [11:0] REG_USAGE_CTRL = 12'h054;
  localparam logic [11:0] REG_USAGE_ADDR = 12'h058;
  localparam logic [11:0] REG_USAGE_DATA = 12'h05C;
  localparam logic [11:0] REG_CHI2_CUT_5P = 12'h060;
  localparam logic [11:0] REG_FILTER_CTRL = 12'h064;
  localparam logic [11:0] REG_LAYER_COUNTERS = 12'h100;
  localparam logic [11:0] REG_LAYER_STRIDE = 12'h080;
  localparam logic [11:0] REG_EVENT_COUNTERS = 12'h400;

  localparam int CTRL_RUN = 0;
  localparam int CTRL_FLUSH = 1;
  localparam int CTRL_CLEAR = 2;
  localparam int STATUS_SWEEP = 6;
  localparam int USAGE_FREEZE = 0;
  localparam int USAGE_CLEAR = 1;
  localparam int USAGE_DONE = 31;
  localparam int FILTER_ENABLE = 0;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // Layer counter classes
  localparam int LC_CRC = 0;
  localparam int LC_COUNT = 1;
  localparam int LC_MISSING_TRAILER = 2;
  localparam int LC_DUP_HEADER = 3;
  localparam int LC_STALE = 4;
  localparam int LC_ID_MISMATCH = 5;
  localparam int LC_REFUSED = 6;
  localparam int LC_OVERLONG = 7;
  localparam int LC_OUTSIDE = 8;
  localparam int LC_LATE_BEAT = 9;
  localparam int LC_BAD_BEAT = 10;
  localparam int LC_SECTOR = 11;
  localparam int LC_HOT = 12;
  localparam int LC_DUP_STUB = 13;
  localparam int LC_SS_CAP = 14;
  localparam int LC_OVERFLOW = 15;
  localparam int LC_SKIPPED = 16;
  localparam int LC_DEAD_HEADER = 17;
  localparam int LAYER_CLASSES = 18;

  // Event counters
  localparam int EC_ACCEPTED = 0;
  localparam int EC_TRAILERS = 1;
  localparam int EC_REFUSED = 2;
  localparam int EC_ROAD_CAP = 3;
  localparam int EC_ROAD_COMB_CAP = 4;
  localparam int EC_COMB_CAP = 5;
  localparam int EC_TRACK_CAP = 6;
  localparam int EC_ENC_DEADLINE = 7;
  localparam int EC_COMB_DEADLINE = 8;
  localparam int EC_DUP_DEADLINE = 9;
  localparam int EC_INPUT_DEADLINE = 10;
  localparam int EC_LATE = 11;
  localparam int EC_FLUSHED = 12;
  localparam int EC_ID_JUMP = 13;
  localparam int EC_UNFITTABLE = 14;
  localparam int EC_LOADER_DISCARD = 15;
  localparam int EC_HIGH_WATER = 16;  // first of the high-water marks
  localparam int EC_NOT_SCANNED = 21;
  localparam int EC_VETOED = 22;
  localparam int EVENT_CLASSES = 23;

  // Usage counts
  localparam int USAGE_MAX = 65535;
  localparam int USAGE_READ_BOUND = 140;  // cycles from the USAGE_ADDR write to the done bit
  localparam int SWEEP_BOUND = 140;  // cycles from a clear while stopped to STATUS bit 6 low
  localparam int SWEEP_LENGTH = 128;  // cycles of a sweep once it starts
  localparam int USAGE_ADDR_W = 14;

  // Loader targets
  localparam int TARGET_PATTERN = 0;
  localparam int TARGET_MAP = 1;
  localparam int TARGET_HOT = 2;
  localparam int TARGET_CONST = 3;
  localparam int TARGET_FILTER = 4;

  // ==========================================================================
  // THRESHOLD REGISTERS
  // ==========================================================================
  typedef struct packed {
    logic        run;
    logic [2:0]  majority;
    logic [5:0]  dead;
    logic [15:0] bank_enable;
    logic [17:0] chi2_cut;
    logic [17:0] chi2_cut_5p;
    logic [2:0]  dup_threshold;
    logic [9:0]  out_latency;
    logic [9:0]  input_deadline;
    logic [9:0]  enc_deadline;
    logic [9:0]  comb_deadline;
    logic [9:0]  dup_deadline;
    logic        usage_freeze;
    logic        usage_clear;
    logic        filter_enable;
  } regs_t;

  function automatic regs_t reset_regs(int banks);
    regs_t regs;
    regs.run = 1'b0;
    regs.majority = 3'd5;
    regs.dead = '0;
    regs.bank_enable = 16'((32'd1 << banks) - 1);
    regs.chi2_cut = 18'h3FFFF;
    regs.chi2_cut_5p = 18'h3FFFF;
    regs.dup_threshold = 3'd3;
    regs.out_latency = 10'd576;
    regs.input_deadline = 10'd256;
    regs.enc_deadline = 10'd384;
    regs.comb_deadline = 10'd416;
    regs.dup_deadline = 10'd432;
    regs.usage_freeze = 1'b0;
    regs.usage_clear = 1'b0;
    regs.filter_enable = 1'b0;
    return regs;
  endfunction

  // ==========================================================================
  // CRC-32
  // ==========================================================================
  localparam logic [31:0] CRC_REFLECTED_POLY = 32'hEDB8_8320;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;

  // Bytes enter least significant first, one bit at a time
  function automatic logic [31:0] crc_update(logic [31:0] crc, logic [31:0] word);
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      crc ^= {24'd0, word[8*byte_index+:8]};
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = crc[0] ? ((crc >> 1) ^ CRC_REFLECTED_POLY) : (crc >> 1);
      end
    end
    return crc;
  endfunction

  function automatic logic [31:0] crc_final(logic [31:0] crc);
    return crc ^ 32'hFFFF_FFFF;
  endfunction

  // ==========================================================================
  // STUB WORDS AND MODULE MAPS
  // ==========================================================================
  function automatic logic [31:0] stub_word(int module_id, int strip, int zstrip, int bend);
    return {12'(module_id), 10'(strip), 5'(zstrip), 5'(bend)};
  endfunction

  function automatic logic [47:0] map_entry(bit in_sector, int phi_low, int phi_high, int ss_base,
                                            int phi_shift, int z_shift, int phi_pos, int z_pos);
    return {
      in_sector,
      10'(phi_low),
      10'(phi_high),
      10'(ss_base),
      3'(phi_shift),
      3'(z_shift),
      6'(phi_pos),
      5'(z_pos)
    };
  endfunction

  // Superstrip and fit coordinates of a stub; returns 0 for a sector discard
  function automatic bit map_stub(logic [47:0] entry, logic [31:0] word, output int ss,
                                  output int phi, output int z);
    int strip = int'(word[19:10]);
    int zstrip = int'(word[9:5]);
    int phi_low = int'(entry[46:37]);
    int phi_high = int'(entry[36:27]);
    int ss_base = int'(entry[26:17]);
    int phi_shift = int'(entry[16:14]);
    int z_shift = int'(entry[13:11]);
    int zbits;
    if (z_shift > 5) z_shift = 5;
    zbits = 5 - z_shift;
    phi = {entry[10:5], word[19:10]};
    z = {entry[4:0], word[9:5]};
    ss = 0;
    if (!entry[47] || strip < phi_low || strip > phi_high) return 0;
    ss = ss_base + ((((strip - phi_low) >> phi_shift) << zbits) | (zstrip >> z_shift));
    return ss <= SS_MAX;
  endfunction

  // Pattern word matching
  function automatic bit word_matches(logic [11:0] word, int ss);
    case (word[11:10])
      2'd0: return ss == int'(word[9:0]);
      2'd1: return (ss >> 1) == int'(word[9:1]);
      2'd2: return (ss >> 2) == int'(word[9:2]);
      default: return 1'b1;
    endcase
  endfunction

  // ==========================================================================
  // LOADER BEATS
  // ==========================================================================
  function automatic logic [127:0] loader_beat(int target, int address, logic [95:0] data);
    return {4'(target), 4'd0, 24'(address), data};
  endfunction

  function automatic logic [127:0] pattern_beat(int road, logic [71:0] words, bit loaded);
    return loader_beat(TARGET_PATTERN, road, {23'd0, loaded, words});
  endfunction

  function automatic logic [127:0] map_beat(int layer, int module_id, logic [47:0] entry);
    return loader_beat(TARGET_MAP, (layer << 12) | module_id, {48'd0, entry});
  endfunction

  function automatic logic [127:0] hot_beat(int layer, int word, logic [63:0] mask);
    return loader_beat(TARGET_HOT, (layer << 12) | word, {32'd0, mask});
  endfunction

  function automatic logic [127:0] const_beat(int set, int row, int group, logic [95:0] data);
    return loader_beat(TARGET_CONST, (set << 6) | (row << 2) | group, data);
  endfunction

  // Offset beat of a row, with the set's kind bit in row 0
  function automatic logic [95:0] offset_data(longint offset, bit five_param = 0);
    logic [95:0] data = '0;
    data[OFFSET_W-1:0] = OFFSET_W'(offset);
    data[KIND_BIT] = five_param;
    return data;
  endfunction

  function automatic logic [127:0] filter_beat(int set, int entry, logic [95:0] data);
    return loader_beat(TARGET_FILTER, (set << 4) | entry, data);
  endfunction

  function automatic logic [95:0] filter_entry_data(longint alpha, longint beta, longint gamma,
                                                    longint window);
    return {6'd0, 18'(window), 36'(gamma), 18'(beta), 18'(alpha)};
  endfunction

  function automatic logic [95:0] filter_seed_data(int seed_a, int seed_b, bit enable);
    return {89'd0, enable, 3'(seed_b), 3'(seed_a)};
  endfunction

  function automatic longint sign_extend(logic [63:0] value, int width);
    longint result = longint'(value) & ((longint'(1) << width) - 1);
    if (result[width-1]) result -= longint'(1) << width;
    return result;
  endfunction

  // ==========================================================================
  // TABLE IMAGES
  // ==========================================================================
  class tb_tables;
    int banks;
    int patterns_per_bank;
    logic [72:0] pattern[int];  // bit 72 is the bank's loaded bit, which reset clears
    bit pattern_loaded_written[int];  // loaded bit as last written, which readback shows
    logic [47:0] module_map[int];  // key: layer * MODULES + module
    logic [63:0] hot[LAYERS][HOT_WORDS];
    bit hot_known[LAYERS][HOT_WORDS];
    longint coef[FIT_SETS][FIT_ROWS][FIT_COORDS];
    longint offset[FIT_SETS][FIT_ROWS];
    bit const_known[FIT_SETS][FIT_ROWS][FIT_GROUPS];
    bit five_param[FIT_SETS];  // kind bit of each set
    longint filter_alpha[FIT_SETS][FILTER_ENTRIES];
    longint filter_beta[FIT_SETS][FILTER_ENTRIES];
    longint filter_gamma[FIT_SETS][FILTER_ENTRIES];
    longint filter_window[FIT_SETS][FILTER_ENTRIES];
    int filter_seed_a[FIT_SETS];  // raw fields, 6 and 7 included
    int filter_seed_b[FIT_SETS];
    bit filter_enable[FIT_SETS];
    bit filter_known[FIT_SETS][FILTER_ENTRIES+1];
    int beats_written;
    int group_writes[int];  // pattern writes by group of 64 patterns (fewer in a smaller bank)

    function new(int banks, int patterns_per_bank);
      this.banks = banks;
      this.patterns_per_bank = patterns_per_bank;
      beats_written = 0;
    endfunction

    // Reset clears the loaded bits only
    function void reset();
      foreach (pattern[road]) pattern[road][72] = 1'b0;
      beats_written = 0;
    endfunction

    function bit address_ok(logic [127:0] beat);
      int target = int'(beat[127:124]);
      logic [23:0] address = beat[119:96];
      case (target)
        TARGET_PATTERN: return int'(address) < banks * patterns_per_bank;
        TARGET_MAP, TARGET_HOT: return address[14:12] < 3'(LAYERS);
        TARGET_CONST: return address[8:6] < 3'(FIT_SETS) && address[5:2] < 4'(FIT_ROWS);
        TARGET_FILTER: return address[6:4] < 3'(FIT_SETS) && address[3:0] <= 4'(FILTER_SEED_ENTRY);
        default: return 1'b0;
      endcase
    endfunction

    // Returns 0 when the beat is discarded for its address
    function bit write(logic [127:0] beat);
      int target = int'(beat[127:124]);
      logic [23:0] address = beat[119:96];
      logic [95:0] data = beat[95:0];
      int layer = int'(address[14:12]);
      if (!address_ok(beat)) return 0;
      beats_written++;
      case (target)
        TARGET_PATTERN: begin
          int group = int'(address) / (patterns_per_bank < 64 ? patterns_per_bank : 64);
          pattern[int'(address)] = data[72:0];
          pattern_loaded_written[int'(address)] = data[72];
          group_writes[group] = group_writes.exists(group) ? group_writes[group] + 1 : 1;
        end
        TARGET_MAP: module_map[layer*MODULES+int'(address[11:0])] = data[47:0];
        TARGET_HOT: begin
          hot[layer][address[3:0]] = data[63:0];
          hot_known[layer][address[3:0]] = 1'b1;
        end
        TARGET_FILTER: begin
          int set = int'(address[6:4]);
          int entry = int'(address[3:0]);
          filter_known[set][entry] = 1'b1;
          if (entry == FILTER_SEED_ENTRY) begin
            filter_seed_a[set] = int'(data[2:0]);
            filter_seed_b[set] = int'(data[5:3]);
            filter_enable[set] = data[6];
          end else begin
            filter_alpha[set][entry]  = sign_extend(64'(data[17:0]), COEF_W);
            filter_beta[set][entry]   = sign_extend(64'(data[35:18]), COEF_W);
            filter_gamma[set][entry]  = sign_extend(64'(data[71:36]), GAMMA_W);
            filter_window[set][entry] = longint'(data[89:72]);
          end
        end
        default: begin
          int set = int'(address[8:6]);
          int row = int'(address[5:2]);
          int group = int'(address[1:0]);
          const_known[set][row][group] = 1'b1;
          if (group == FIT_GROUPS - 1) begin
            offset[set][row] = sign_extend(64'(data[35:0]), OFFSET_W);
            if (row == KIND_ROW) five_param[set] = data[KIND_BIT];
          end else begin
            for (int i = 0; i < GROUP_COEFS; i++) begin
              coef[set][row][GROUP_COEFS*group+i] = sign_extend(64'(data[18*i+:18]), COEF_W);
            end
          end
        end
      endcase
      return 1;
    endfunction

    // Readback image of one entry, zero where it was never written
    function logic [95:0] image(int target, int address);
      logic [95:0] data;
      void'(readback(target, address, data));
      return data;
    endfunction

    // Readback image of one entry, or 0 when the entry was never written
    function bit readback(int target, int address, output logic [95:0] data);
      int layer = (address >> 12) & 7;
      data = '0;
      case (target)
        TARGET_PATTERN: begin
          if (!pattern.exists(address)) return 0;
          data[72:0] = pattern[address];
          data[72]   = pattern_loaded_written[address];
        end
        TARGET_MAP: begin
          if (!module_map.exists(layer * MODULES + (address & 12'hFFF))) return 0;
          data[47:0] = module_map[layer*MODULES+(address&12'hFFF)];
        end
        TARGET_HOT: begin
          if (!hot_known[layer][address&15]) return 0;
          data[63:0] = hot[layer][address&15];
        end
        TARGET_CONST: begin
          int set = (address >> 6) & 7;
          int row = (address >> 2) & 15;
          int group = address & 3;
          if (!const_known[set][row][group]) return 0;
          if (group == FIT_GROUPS - 1) begin
            data[35:0] = 36'(offset[set][row]);
            if (row == KIND_ROW) data[KIND_BIT] = five_param[set];
          end else begin
            for (int i = 0; i < GROUP_COEFS; i++) begin
              data[18*i+:18] = 18'(coef[set][row][GROUP_COEFS*group+i]);
            end
          end
        end
        TARGET_FILTER: begin
          int set = (address >> 4) & 7;
          int entry = address & 15;
          if (set >= FIT_SETS || entry > FILTER_SEED_ENTRY) return 1;
          if (!filter_known[set][entry]) return 0;
          if (entry == FILTER_SEED_ENTRY) begin
            data = filter_seed_data(filter_seed_a[set], filter_seed_b[set], filter_enable[set]);
          end else begin
            data = filter_entry_data(
                filter_alpha[set][entry],
                filter_beta[set][entry],
                filter_gamma[set][entry],
                filter_window[set][entry]
            );
          end
        end
        default: return 0;
      endcase
      return 1;
    endfunction

    function bit hot_strip(int layer, int ss);
      return hot_known[layer][ss/HOT_WORD_W] && hot[layer][ss/HOT_WORD_W][ss%HOT_WORD_W];
    endfunction
  endclass

  // ==========================================================================
  // LINK TRANSACTIONS
  // ==========================================================================
  typedef struct {
    logic [1:0]  kind;
    logic [31:0] data;
    logic        last;
    longint      cycle;  // earliest cycle the beat may be presented
  } link_beat_t;

  typedef enum int {
    BAD_NONE,
    BAD_STUB_AFTER_COUNT,
    BAD_SECOND_COUNT,
    BAD_CRC_NO_LAST,
    BAD_LAST_ON_STUB,
    BAD_CRC_BEFORE_COUNT
  } bad_beat_e;

  typedef enum int {
    ERR_NONE,
    ERR_BAD_CRC,
    ERR_WRONG_COUNT,
    ERR_MISSING_TRAILER,
    ERR_DUP_HEADER,
    ERR_CORRUPT_ID,
    ERR_ID_JUMP,
    ERR_OVERLONG,
    ERR_BAD_BEAT,
    ERR_OUTSIDE,
    ERR_SILENT,
    ERR_DEAD,
    ERR_HOT,
    ERR_DUP_STUB,
    ERR_SECTOR,
    ERR_RESEND
  } error_e;

  // One event as one layer sends it
  class link_event;
    logic [15:0] id;
    logic [15:0] upper;
    logic [31:0] stubs[$];
    bit bad_crc;
    bit wrong_count;
    int trailer_loss;  // 1 drops the CRC beat, 2 drops the count beat too
    bit dup_header;
    bad_beat_e bad_beat;
    int outside_beats;
    int gap_percent;
    int max_gap;

    function new(logic [15:0] id);
      this.id = id;
      upper = 16'($urandom);
      bad_crc = 0;
      wrong_count = 0;
      trailer_loss = 0;
      dup_header = 0;
      bad_beat = BAD_NONE;
      outside_beats = 0;
      gap_percent = 0;
      max_gap = 0;
    endfunction

    function int beats_needed();
      return stubs.size() + 3 + (dup_header ? 1 : 0) + (bad_beat != BAD_NONE ? 1 : 0)
          + outside_beats;
    endfunction

    local function void push(ref link_beat_t beats[$], ref longint cycle, input logic [1:0] kind,
                             input logic [31:0] data, input logic last);
      link_beat_t beat;
      if (gap_percent > 0 && max_gap > 0 && beats.size() > 0
          && ($urandom % 100) < gap_percent) begin
        cycle += 1 + ($urandom % max_gap);
      end
      beat.kind  = kind;
      beat.data  = data;
      beat.last  = last;
      beat.cycle = cycle;
      beats.push_back(beat);
      cycle++;
    endfunction

    // Appends the beats from the given start cycle and returns the cycle after the last beat
    function longint build(longint start, ref link_beat_t beats[$]);
      longint cycle = start;
      logic [31:0] crc = CRC_INIT;
      logic [31:0] header = {upper, id};
      logic [31:0] count;
      int count_value = stubs.size() + (wrong_count ? 1 : 0);
      count = {16'($urandom), 16'(count_value)};
      push(beats, cycle, BEAT_HEADER, header, 1'b0);
      crc = crc_update(crc, header);
      if (dup_header) push(beats, cycle, BEAT_HEADER, {16'($urandom), id}, 1'b0);
      if (bad_beat == BAD_CRC_BEFORE_COUNT && stubs.size() == 0) begin
        push(beats, cycle, BEAT_CRC, 32'($urandom), 1'b1);
      end
      foreach (stubs[i]) begin
        if (bad_beat == BAD_LAST_ON_STUB && i == stubs.size() / 2) begin
          push(beats, cycle, BEAT_STUB, 32'($urandom), 1'b1);
        end
        if (bad_beat == BAD_CRC_BEFORE_COUNT && i == stubs.size() / 2) begin
          push(beats, cycle, BEAT_CRC, 32'($urandom), 1'b1);
        end
        push(beats, cycle, BEAT_STUB, stubs[i], 1'b0);
        crc = crc_update(crc, stubs[i]);
      end
      if (bad_beat == BAD_LAST_ON_STUB && stubs.size() == 0) begin
        push(beats, cycle, BEAT_STUB, 32'($urandom), 1'b1);
      end
      if (trailer_loss < 2) begin
        push(beats, cycle, BEAT_COUNT, count, 1'b0);
        crc = crc_update(crc, count);
        if (bad_beat == BAD_STUB_AFTER_COUNT) push(beats, cycle, BEAT_STUB, 32'($urandom), 1'b0);
        if (bad_beat == BAD_SECOND_COUNT) push(beats, cycle, BEAT_COUNT, count, 1'b0);
        if (bad_beat == BAD_CRC_NO_LAST) push(beats, cycle, BEAT_CRC, crc_final(crc), 1'b0);
      end
      if (trailer_loss == 0) begin
        push(beats, cycle, BEAT_CRC, crc_final(crc) ^ (bad_crc ? 32'h0000_0100 : 32'h0), 1'b1);
      end
      for (int i = 0; i < outside_beats; i++) begin
        push(beats, cycle, 2'(1 + ($urandom % 3)), 32'($urandom), 1'($urandom % 2));
      end
      return cycle;
    endfunction
  endclass

  // ==========================================================================
  // INTERNAL STREAM ITEMS
  // ==========================================================================
  // A road, combination or fitted track seen on an internal stream or expected by the model
  class stream_item;
    int slot;
    int lane;
    bit last;
    int road;
    logic [5:0] matched;
    int index;
    int set;
    bit left_out;
    logic [5:0] present;
    int stub[LAYERS];
    int phi[LAYERS];
    int z[LAYERS];
    longint param[FIT_PARAMS];
    longint chi2;
    bit pass;
    bit filtered;  // fine filter on for the combination
    bit veto;
    bit five_param;
    longint param4;  // zero in a four-parameter track
    longint cycle;

    function string combo_text();
      string text;
      text = $sformatf(
          "road %0d index %0d set %0d left_out %0d present %b stubs",
          road,
          index,
          set,
          left_out,
          present
      );
      for (int layer = 0; layer < LAYERS; layer++) begin
        if (present[layer]) text = {text, $sformatf(" L%0d:%0d", layer, stub[layer])};
      end
      return text;
    endfunction

    function string track_text();
      string text = $sformatf(
          "%s params %0d %0d %0d %0d", combo_text(), param[0], param[1], param[2], param[3]
      );
      if (five_param) text = {text, $sformatf(" %0d (five)", param4)};
      if (filtered) text = {text, $sformatf(" filtered, veto %0d", veto)};
      return {text, $sformatf(" chi2 %0d pass %0d", chi2, pass)};
    endfunction
  endclass

  // Collects what the bound monitors see, the environment drains it every cycle
  class stream_sink;
    static stream_item roads[$];
    static stream_item combs[$];
    static stream_item tracks[$];
    static stream_item verdicts[$];  // combinations with their filter veto
    static int assertion_failures = 0;
  endclass

endpackage
