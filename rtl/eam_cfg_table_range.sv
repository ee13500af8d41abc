// Tells whether a loader or readback address names an entry of this build.
module eam_cfg_table_range
  import eam_pkg::*;
#(
    parameter int PATTERNS = MAX_PATTERNS
) (
    input  logic [              3:0] i_target,
    input  logic [LOADER_ADDR_W-1:0] i_addr,
    output logic                     o_in_range
);

  localparam int MAP_LAYER_LSB = 12;
  localparam int CONST_SET_LSB = 6;
  localparam int CONST_ROW_LSB = 2;
  localparam int ROW_W = 4;
  localparam int FILTER_SET_LSB = FILTER_ENTRY_W;
  localparam logic [LOADER_ADDR_W-1:0] PATTERN_LIMIT = LOADER_ADDR_W'(PATTERNS);
  localparam logic [LAYER_W-1:0] LAST_LAYER = LAYER_W'(LAYERS - 1);
  localparam logic [SET_W-1:0] LAST_SET = SET_W'(FIT_SETS - 1);
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(FIT_ROWS - 1);
  localparam logic [FILTER_ENTRY_W-1:0] LAST_ENTRY = FILTER_ENTRY_W'(FILTER_SEED_ENTRY);

  logic [LAYER_W-1:0] layer;
  logic [SET_W-1:0] set;
  logic [ROW_W-1:0] row;
  logic [SET_W-1:0] filter_set;
  logic [FILTER_ENTRY_W-1:0] filter_entry;

  assign layer = i_addr[MAP_LAYER_LSB+:LAYER_W];
  assign set = i_addr[CONST_SET_LSB+:SET_W];
  assign row = i_addr[CONST_ROW_LSB+:ROW_W];
  assign filter_set = i_addr[FILTER_SET_LSB+:SET_W];
  assign filter_entry = i_addr[FILTER_ENTRY_W-1:0];

  always_comb begin
    case (loader_target_e'(i_target))
      TGT_PATTERN:    o_in_range = i_addr < PATTERN_LIMIT;  // the whole field is the road ID
      TGT_MODULE_MAP: o_in_range = layer <= LAST_LAYER;
      TGT_HOT_MASK:   o_in_range = layer <= LAST_LAYER;
      TGT_FIT_CONST:  o_in_range = (set <= LAST_SET) && (row <= LAST_ROW);
      TGT_FILTER:     o_in_range = (filter_set <= LAST_SET) && (filter_entry <= LAST_ENTRY);
      default:        o_in_range = 1'b0;
    endcase
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  if (PATTERNS < 1 || PATTERNS > MAX_PATTERNS) begin : g_bad_patterns
    $error("eam_cfg_table_range: PATTERNS out of range");
  end
`endif

endmodule
