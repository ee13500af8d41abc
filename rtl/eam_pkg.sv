// Shared parameters, stream formats and inter-unit types of Etsch-AM.
package eam_pkg;

  // ==========================================================================
  // GEOMETRY AND LIMITS
  // ==========================================================================
  localparam int LAYERS = 6;
  localparam int LAYER_W = 3;
  localparam int SLOTS = 8;
  localparam int SLOT_W = 3;
  localparam int EVENT_ID_W = 16;
  localparam int EVENT_PERIOD = 144;
  localparam int REFUSALS_W = 3;  // refused IDs of one cycle, up to LAYERS

  localparam int STUB_W = 32;
  localparam int MODULE_W = 12;
  localparam int MODULES = 4096;
  localparam int STRIP_W = 10;
  localparam int ZSTRIP_W = 5;
  localparam int BEND_W = 5;
  localparam int MAX_STUBS = 128;  // per layer and event
  localparam int STUB_IDX_W = 7;
  localparam int STUB_COUNT_W = 16;  // trailer count field

  localparam int SS_W = 10;
  localparam int SUPERSTRIPS = 1024;
  localparam int SS_ROW_W = 8;  // four superstrips per head-table row
  localparam int SS_PER_ROW = 4;
  localparam int SS_CAP = 8;  // stubs per superstrip and event
  localparam int SS_COUNT_W = 4;

  localparam int DC_W = 2;
  localparam int PATTERN_WORD_W = SS_W + DC_W;
  localparam int PATTERN_W = LAYERS * PATTERN_WORD_W;
  localparam logic [DC_W-1:0] DC_WILDCARD = 2'd3;
  localparam int MAX_PATTERNS = 16384;
  localparam int ROAD_ID_W = 14;
  localparam int ROADS_PER_CYCLE = 2;

  localparam int ROAD_CAP = 256;
  localparam int ROAD_COUNT_W = 9;
  localparam int ROAD_COMB_CAP = 16;
  localparam int COMB_IDX_W = 4;
  localparam int STUB_USE_CAP = 32;  // usable stubs counted per layer and road
  localparam int COMB_COUNT_W = 10;
  localparam int USAGE_COUNT_W = 16;  // saturating events per pattern
  localparam int TRACK_CAP = 64;
  localparam int TRACK_COUNT_W = 7;

  localparam int BROADCAST_DEPTH = 512;

  // ==========================================================================
  // FIT FORMATS
  // ==========================================================================
  localparam int PHI_COORD_W = 16;  // module phi position (6) then strip (10)
  localparam int Z_COORD_W = 10;  // module z position (5) then z strip (5)
  localparam int PHI_POS_W = 6;
  localparam int Z_POS_W = 5;
  localparam int FIT_COORDS = 12;
  localparam int FIT_PARAMS = 4;
  localparam int FIVE_PARAM_ROW = FIT_PARAMS;  // parameter 4 of a five-parameter set
  localparam int CHI_TERMS = 8;
  localparam int FIT_ROWS = FIT_PARAMS + CHI_TERMS;
  localparam int FIT_SETS = 7;  // set 0 has all layers, set 1 + L misses layer L
  localparam int SET_W = 3;
  localparam int COEF_W = 18;  // signed, COEF_FRAC fraction bits
  localparam int COEF_FRAC = 12;
  localparam int OFFSET_W = 36;  // signed, same scale as the products
  localparam int FIT_ACC_W = 40;
  localparam int FIT_W = 18;  // signed parameters and components, unsigned chi-square
  localparam int FIT_LATENCY = 8;  // fitter pipeline, combination in to track out

  // ==========================================================================
  // FINE FILTER FORMATS
  // ==========================================================================
  // One entry per layer and coordinate, at the fit coordinate's index (2L phi, 2L + 1 z). The
  // seeds' coordinates and gamma are on the scale of the products, like the fit's offset.
  localparam int FILTER_ENTRIES = FIT_COORDS;
  localparam int FILTER_SEED_ENTRY = FILTER_ENTRIES;  // loader entry of the seeds and enable
  localparam int FILTER_ENTRY_W = 4;
  localparam int FILTER_GAMMA_W = OFFSET_W;
  localparam int FILTER_WINDOW_W = FIT_W;  // unsigned
  localparam int FILTER_LATENCY = FIT_LATENCY - 1;  // combination in to verdict at the cut

  typedef struct packed {
    logic [FILTER_WINDOW_W-1:0] window;
    logic [FILTER_GAMMA_W-1:0]  gamma;
    logic [COEF_W-1:0]          beta;
    logic [COEF_W-1:0]          alpha;
  } filter_coef_t;
  localparam int FILTER_COEF_W = $bits(filter_coef_t);

  typedef struct packed {
    logic               enable;
    logic [LAYER_W-1:0] seed_b;
    logic [LAYER_W-1:0] seed_a;
  } filter_seeds_t;

  typedef struct packed {
    filter_seeds_t                     seeds;
    filter_coef_t [FILTER_ENTRIES-1:0] entry;
  } filter_set_t;

  // ==========================================================================
  // LAYER STREAM
  // ==========================================================================
  typedef enum logic [1:0] {
    BEAT_HEADER = 2'd0,
    BEAT_STUB   = 2'd1,
    BEAT_COUNT  = 2'd2,
    BEAT_CRC    = 2'd3
  } beat_type_e;

  typedef struct packed {
    logic [MODULE_W-1:0] module_id;
    logic [STRIP_W-1:0]  strip;
    logic [ZSTRIP_W-1:0] zstrip;
    logic [BEND_W-1:0]   bend;
  } stub_word_t;

  localparam logic [31:0] CRC_POLY = 32'h04C1_1DB7;  // IEEE 802.3, reflected form 0xEDB88320

  // ==========================================================================
  // TRACK STREAM
  // ==========================================================================
  typedef enum logic [1:0] {
    OUT_TRACK_0 = 2'd0,
    OUT_TRACK_1 = 2'd1,
    OUT_TRAILER = 2'd2
  } out_beat_e;

  // Event status bits of the trailer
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
  localparam int STATUS_W = 16;

  typedef struct packed {
    logic [STATUS_W-1:0] status;
    logic [LAYERS-1:0] invalid_layers;
    logic [COMB_COUNT_W-1:0] combs;
    logic [ROAD_COUNT_W-1:0] roads;
    logic [TRACK_COUNT_W-1:0] tracks;
    logic [EVENT_ID_W-1:0] event_id;
  } trailer_word_t;

  typedef struct packed {
    logic [9:0] reserved;
    logic [FIT_W-1:0] param2;
    logic [FIT_W-1:0] param1;
    logic [FIT_W-1:0] param0;
  } track_word0_t;

  typedef struct packed {
    logic [6:0] reserved;
    logic [SET_W-1:0] set;
    logic [COMB_IDX_W-1:0] index;
    logic [ROAD_ID_W-1:0] road;
    logic [FIT_W-1:0] chi2;
    logic [FIT_W-1:0] param3;
  } track_word1_t;

  // Five-parameter record, marked by bit 63 of its first beat
  localparam int ROAD_LOW_W = 10;
  localparam int ROAD_HIGH_W = ROAD_ID_W - ROAD_LOW_W;

  typedef struct packed {
    logic five_param;  // one
    logic set_not_zero;
    logic [COMB_IDX_W-1:0] index;
    logic [ROAD_HIGH_W-1:0] road_high;
    logic [FIT_W-1:0] param2;
    logic [FIT_W-1:0] param1;
    logic [FIT_W-1:0] param0;
  } track5_word0_t;

  typedef struct packed {
    logic [ROAD_LOW_W-1:0] road_low;
    logic [FIT_W-1:0] param4;
    logic [FIT_W-1:0] chi2;
    logic [FIT_W-1:0] param3;
  } track5_word1_t;

  // ==========================================================================
  // LOADER STREAM
  // ==========================================================================
  localparam int LOADER_W = 128;
  localparam int LOADER_ADDR_W = 24;
  localparam int LOADER_DATA_W = 96;

  typedef enum logic [3:0] {
    TGT_PATTERN = 4'd0,
    TGT_MODULE_MAP = 4'd1,
    TGT_HOT_MASK = 4'd2,
    TGT_FIT_CONST = 4'd3,
    TGT_FILTER = 4'd4
  } loader_target_e;

  typedef struct packed {
    logic [3:0] target;
    logic [LOADER_ADDR_W-1:0] addr;
    logic [LOADER_DATA_W-1:0] data;
  } loader_word_t;

  // Module map entry
  typedef struct packed {
    logic in_sector;
    logic [STRIP_W-1:0] phi_low;
    logic [STRIP_W-1:0] phi_high;
    logic [SS_W-1:0] ss_base;
    logic [2:0] phi_shift;
    logic [2:0] z_shift;  // 0 to 5, z bits kept are 5 - z_shift
    logic [PHI_POS_W-1:0] phi_pos;
    logic [Z_POS_W-1:0] z_pos;
  } map_entry_t;
  localparam int MAP_ENTRY_W = $bits(map_entry_t);

  localparam int HOT_WORD_W = 64;
  localparam int HOT_WORDS = SUPERSTRIPS / HOT_WORD_W;

  // Fit constant address: set, row, group (0 to 2 coefficients 4g to 4g + 3, 3 offset)
  localparam int FIT_GROUPS = 4;
  localparam int FIT_GROUP_COEFS = 4;

  // A set's kind bit rides on the offset beat of its row 0
  localparam int FIT_KIND_ROW = 0;
  localparam int FIT_KIND_BIT = OFFSET_W;

  // Loader write and readback, shared by every table owner
  typedef struct packed {
    logic valid;
    logic [3:0] target;
    logic [LOADER_ADDR_W-1:0] addr;
    logic [LOADER_DATA_W-1:0] data;
  } table_write_t;

  typedef struct packed {
    logic valid;
    logic [3:0] target;
    logic [LOADER_ADDR_W-1:0] addr;
  } table_read_t;

  typedef struct packed {
    logic valid;
    logic [LOADER_DATA_W-1:0] data;
  } table_rdata_t;

  // ==========================================================================
  // REGISTER MAP
  // ==========================================================================
  localparam int AXIL_ADDR_W = 12;
  localparam int AXIL_DATA_W = 32;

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
  localparam logic [11:0] REG_READBACK_DATA1 = 12'h040;
  localparam logic [11:0] REG_READBACK_DATA2 = 12'h044;
  localparam logic [11:0] REG_BUILD = 12'h048;
  localparam logic [11:0] REG_VERSION = 12'h04C;
  localparam logic [11:0] REG_LAST_EVENT_ID = 12'h050;
  localparam logic [11:0] REG_USAGE_CTRL = 12'h054;
  localparam logic [11:0] REG_USAGE_ADDR = 12'h058;
  localparam logic [11:0] REG_USAGE_DATA = 12'h05C;
  localparam logic [11:0] REG_CHI2_CUT_5P = 12'h060;
  localparam logic [11:0] REG_FILTER_CTRL = 12'h064;
  localparam logic [11:0] REG_LAYER_COUNTERS = 12'h100;  // layer * 0x80 + class * 4
  localparam logic [11:0] REG_EVENT_COUNTERS = 12'h400;  // index * 4

  localparam int CTRL_RUN = 0;
  localparam int CTRL_FLUSH = 1;
  localparam int CTRL_COUNTER_CLEAR = 2;
  localparam int STATUS_USAGE_SWEEP = 6;
  localparam int USAGE_FREEZE = 0;
  localparam int USAGE_CLEAR = 1;
  localparam int USAGE_DONE = 31;
  localparam int FILTER_ENABLE = 0;

  localparam logic [31:0] VERSION_ID = 32'h0001_0000;

  localparam logic [2:0] RESET_MAJORITY = 3'd5;
  localparam logic [17:0] RESET_CHI2_CUT = 18'h3FFFF;
  localparam logic [17:0] RESET_CHI2_CUT_5P = 18'h3FFFF;
  localparam logic [2:0] RESET_DUP_THRESHOLD = 3'd3;
  localparam logic [9:0] RESET_OUT_LATENCY = 10'd576;
  localparam logic [9:0] RESET_INPUT_DEADLINE = 10'd256;
  localparam logic [9:0] RESET_ENC_DEADLINE = 10'd384;
  localparam logic [9:0] RESET_COMB_DEADLINE = 10'd416;
  localparam logic [9:0] RESET_DUP_DEADLINE = 10'd432;

  // ==========================================================================
  // COUNTERS
  // ==========================================================================
  localparam int LAYER_CLASSES = 32;  // address stride, CLS_COUNT used
  localparam int CLS_CRC = 0;
  localparam int CLS_COUNT = 1;
  localparam int CLS_MISSING_TRAILER = 2;
  localparam int CLS_DUP_HEADER = 3;
  localparam int CLS_STALE_HEADER = 4;
  localparam int CLS_ID_MISMATCH = 5;
  localparam int CLS_REFUSED_HEADER = 6;
  localparam int CLS_OVERLONG = 7;
  localparam int CLS_OUTSIDE_EVENT = 8;
  localparam int CLS_LATE_BEAT = 9;
  localparam int CLS_BAD_BEAT = 10;
  localparam int CLS_DROP_SECTOR = 11;
  localparam int CLS_DROP_HOT = 12;
  localparam int CLS_DROP_DUPLICATE = 13;
  localparam int CLS_DROP_SS_CAP = 14;
  localparam int CLS_FIFO_OVERFLOW = 15;
  localparam int CLS_SKIPPED = 16;
  localparam int CLS_DEAD_HEADER = 17;
  localparam int CLS_COUNT_USED = 18;

  localparam int EV_ACCEPTED = 0;
  localparam int EV_OUTPUT = 1;
  localparam int EV_REFUSED = 2;
  localparam int EV_ROAD_CAP = 3;
  localparam int EV_ROAD_COMB_CAP = 4;
  localparam int EV_COMB_CAP = 5;
  localparam int EV_TRACK_CAP = 6;
  localparam int EV_ENC_DEADLINE = 7;
  localparam int EV_COMB_DEADLINE = 8;
  localparam int EV_DUP_DEADLINE = 9;
  localparam int EV_INPUT_DEADLINE = 10;
  localparam int EV_LATE = 11;
  localparam int EV_FLUSHED = 12;
  localparam int EV_ID_JUMP = 13;
  localparam int EV_UNFITTABLE_ROAD = 14;
  localparam int EV_LOADER_DISCARD = 15;
  localparam int EV_STROBES = 16;  // strobe counters, high-water marks follow
  localparam int HWM_SLOTS = 16;
  localparam int HWM_FIFO = 17;
  localparam int HWM_ROADS = 18;
  localparam int HWM_COMBS = 19;
  localparam int HWM_LATENCY = 20;
  localparam int EV_NOT_SCANNED = 21;  // usage counts frozen, counted apart from the strobes
  localparam int EV_VETOED = 22;  // combinations vetoed by the fine filters, up to LANES a cycle
  localparam int EV_COUNTERS = 23;
  localparam int HWM_COUNT = EV_NOT_SCANNED - EV_STROBES;

  typedef logic [CLS_COUNT_USED-1:0] layer_strobes_t;

  // ==========================================================================
  // CONFIGURATION SNAPSHOT
  // ==========================================================================
  typedef struct packed {
    logic [2:0] majority;
    logic [LAYERS-1:0] dead_layers;
    logic [15:0] bank_enable;
    logic [FIT_W-1:0] chi2_cut;
    logic [FIT_W-1:0] chi2_cut_5p;  // five-parameter sets
    logic [2:0] dup_threshold;
    logic [9:0] out_latency;
    logic [9:0] input_deadline;
    logic [9:0] enc_deadline;
    logic [9:0] comb_deadline;
    logic [9:0] dup_deadline;
    logic count_freeze;
    logic count_clear;
    logic filter_enable;  // fine filter on for the sets that enable it
  } snapshot_t;

  // Threshold registers after reset
  function automatic snapshot_t reset_snapshot(int banks);
    snapshot_t snapshot;
    snapshot = '0;
    snapshot.majority = RESET_MAJORITY;
    snapshot.bank_enable = 16'((33'd1 << banks) - 1);
    snapshot.chi2_cut = RESET_CHI2_CUT;
    snapshot.chi2_cut_5p = RESET_CHI2_CUT_5P;
    snapshot.dup_threshold = RESET_DUP_THRESHOLD;
    snapshot.out_latency = RESET_OUT_LATENCY;
    snapshot.input_deadline = RESET_INPUT_DEADLINE;
    snapshot.enc_deadline = RESET_ENC_DEADLINE;
    snapshot.comb_deadline = RESET_COMB_DEADLINE;
    snapshot.dup_deadline = RESET_DUP_DEADLINE;
    return snapshot;
  endfunction

  // ==========================================================================
  // LINK_RX AND EVT_MGR
  // ==========================================================================
  // Header decisions return a fixed number of cycles after the request
  localparam int HDR_LATENCY = 3;

  // The opening is decided two cycles after the header reaches the port, and out must know two
  // cycles ahead of the due cycle that it may start no more records. The due level therefore
  // rises four cycles ahead of the opening plus the latency, and out presents the trailer once
  // the level has been high for OUT_DUE_DELAY more cycles.
  localparam int OUT_DUE_DELAY = 2;
  localparam int DUE_LEAD = 2 + OUT_DUE_DELAY;

  // A trailer leaves this many cycles after its event's input closes at the earliest, counted at
  // the ports. A stub beat taken in the cycle of the close reaches the slot status 17 cycles
  // later, through link_rx, ssid_map and the data organizer's report, and out loads the trailer
  // from that status for the next cycle.
  localparam int INPUT_SETTLE = 18;

  // Cycles that the encoder and comb keep for the event opened after a late-closed one. The
  // late-closed event's work in a stage ends once the next event is this close to the earlier
  // event's deadline of that stage.
  localparam int ENC_RESERVE = 240;
  localparam int COMB_RESERVE = 212;

  // Bank pipeline, match end in to flag buffer copy
  localparam int BANK_LATENCY = 2;

  typedef struct packed {
    logic valid;
    logic [EVENT_ID_W-1:0] id;
  } hdr_req_t;

  typedef enum logic [1:0] {
    HDR_DROP = 2'd0,  // stale, refused or dead: drop beats until the next header
    HDR_DUPLICATE = 2'd1,  // stay in the current event, drop this beat only
    HDR_ENTER = 2'd2  // leave the current event, if any, and enter slot
  } hdr_action_e;

  typedef struct packed {
    logic valid;
    hdr_action_e action;
    logic [SLOT_W-1:0] slot;
  } hdr_rsp_t;

  // A layer closes its event by a trailer: good when count and CRC are right. The CRC beat can
  // arrive before the headers ahead of it are decided, so the close has a verdict for each frame
  // it may belong to. Frame k (1 and up) was started by the header k cycles before the close,
  // and frame 0 is the one decided before them. The newest of those headers that is not a
  // duplicate picks its frame, and frame 0 applies when there is none. The same message carries
  // the overlong flag, with valid low, one cycle after the first stub past the 128 cap.
  localparam int CLOSE_FRAMES = HDR_LATENCY;

  typedef struct packed {
    logic [CLOSE_FRAMES-1:0] valid;
    logic [CLOSE_FRAMES-1:0] good;
    logic [CLOSE_FRAMES-1:0] overlong;  // first stub past the cap, dropped
  } layer_close_t;

  // ==========================================================================
  // INPUT PATH STREAMS
  // ==========================================================================
  typedef enum logic [1:0] {
    TOKEN_START = 2'd0,
    TOKEN_STUB  = 2'd1,
    TOKEN_END   = 2'd2
  } token_e;

  // A layer sends one token a cycle. An end that falls in the cycle of a start or of a kept stub
  // rides on that token as ends: a START with ends first ends the layer's open event, in the
  // slot of its last START, and a STUB with ends is the last of its event. END carries it low.
  typedef struct packed {
    logic valid;
    token_e kind;
    logic ends;
    logic [SLOT_W-1:0] slot;
    stub_word_t stub;
  } link_token_t;

  typedef struct packed {
    logic [PHI_COORD_W-1:0] phi;
    logic [Z_COORD_W-1:0]   z;
  } coord_t;

  // As link_token_t, with a dropped stub that had ends set turned into an END
  typedef struct packed {
    logic valid;
    token_e kind;
    logic ends;
    logic [SLOT_W-1:0] slot;
    logic [SS_W-1:0] ss;
    coord_t coord;
  } ss_token_t;

  // Head-table entry and stub-store word
  typedef struct packed {
    logic [STUB_IDX_W-1:0] head;
    logic [SS_COUNT_W-1:0] count;  // zero for an empty superstrip
  } head_entry_t;
  typedef head_entry_t [SS_PER_ROW-1:0] head_row_t;

  typedef struct packed {
    coord_t coord;
    logic has_next;
    logic [STUB_IDX_W-1:0] next;
  } stub_entry_t;

  // Data organizer read latencies, request to data. Stub entries come straight from the stub
  // store's RAM wrapper, so that a list step of comb's walkers takes two cycles.
  localparam int HEAD_READ_LATENCY = 2;
  localparam int STUB_READ_LATENCY = 1;

  typedef struct packed {
    logic valid;
    logic [SLOT_W-1:0] slot;
    logic [SS_ROW_W-1:0] row;
  } head_read_t;

  typedef struct packed {
    logic valid;
    logic [SLOT_W-1:0] slot;
    logic [STUB_IDX_W-1:0] index;
  } stub_read_t;

  // Superstrip broadcast to the banks, one event at a time
  typedef struct packed {
    logic valid;
    logic [15:0] bank_enable;  // banks of the beat's event
    logic [SS_W-1:0] ss;
  } bcast_t;

  typedef struct packed {
    logic valid;
    logic [SLOT_W-1:0] slot;
    logic [LAYERS-1:0] enabled;  // not dead and valid for the event
    logic [2:0] majority;
    logic [15:0] bank_enable;
    logic count_freeze;  // the banks leave their usage counts as they are
    logic count_clear;  // usage counts restart with this event
  } match_end_t;

  // ==========================================================================
  // ROADS, COMBINATIONS, TRACKS
  // ==========================================================================
  typedef struct packed {
    logic [ROAD_ID_W-1:0] id;
    logic [LAYERS-1:0] matched;
  } road_t;

  typedef struct packed {
    logic [ROADS_PER_CYCLE-1:0] valid;
    road_t [ROADS_PER_CYCLE-1:0] road;  // road[0] is the lower road ID
    logic last;  // event ends after these roads
    logic [SLOT_W-1:0] slot;
  } road_beat_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [ROAD_ID_W-1:0] road;
    logic [COMB_IDX_W-1:0] index;
    logic [SET_W-1:0] set;
    logic left_out;  // one present layer left out of a full road
    logic [LAYERS-1:0] present;
    logic [LAYERS-1:0][STUB_IDX_W-1:0] stub;
    coord_t [LAYERS-1:0] coord;
  } comb_t;

  // last marks the end of an event, with valid low and comb.slot set
  typedef struct packed {
    logic  valid;
    logic  last;
    comb_t comb;
  } comb_beat_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [ROAD_ID_W-1:0] road;
    logic [COMB_IDX_W-1:0] index;
    logic [SET_W-1:0] set;
    logic left_out;
    logic [LAYERS-1:0] present;
    logic [LAYERS-1:0][STUB_IDX_W-1:0] stub;
    logic [FIT_PARAMS-1:0][FIT_W-1:0] param;
    logic [FIT_W-1:0] chi2;
    logic pass;
    logic five_param;  // fitted by a five-parameter set
    logic [FIT_W-1:0] param4;  // zero in a four-parameter track
  } track_t;

  typedef struct packed {
    logic   valid;
    logic   last;
    track_t track;
  } track_beat_t;

  // ==========================================================================
  // STAGE REPORTS TO EVT_MGR
  // ==========================================================================
  typedef struct packed {
    logic valid;
    logic [SLOT_W-1:0] slot;
    logic [STATUS_W-1:0] status;  // bits to set
    logic [LAYERS-1:0] invalid;  // layers to mark invalid
    logic [COMB_COUNT_W-1:0] count;  // roads, combinations or tracks, by reporter
  } stage_report_t;

  typedef struct packed {
    logic [EVENT_ID_W-1:0] event_id;
    logic [STATUS_W-1:0] status;
    logic [LAYERS-1:0] invalid_layers;
    logic [ROAD_COUNT_W-1:0] roads;
    logic [COMB_COUNT_W-1:0] combs;
  } slot_status_t;

endpackage
