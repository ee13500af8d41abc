// Internal types of the combination builder.
package eam_comb_pkg;

  import eam_pkg::*;

  // ==========================================================================
  // SIZES
  // ==========================================================================
  localparam int FETCH_CAP = ROAD_COMB_CAP;  // stubs fetched per layer and road
  localparam int POS_W = 4;  // stub position within a layer of a road buffer
  localparam int RADIX_W = 5;  // usable stubs per layer, clipped to 16
  localparam int SAT_W = 5;  // counts saturated at 17 for the cap decision
  localparam int GRANT_W = 5;  // combinations per road, 0 to 16
  localparam int SUM_W = 6;  // usable stubs per layer, up to 32

  localparam int POOL_BUFFERS = 64;  // shared road buffers
  localparam int BUFFER_W = 6;
  localparam int LANE_DEPTH = 4;  // roads queued per lane
  localparam int QUEUE_DEPTH = 256;  // granted roads between grant and pool
  localparam int QUEUE_W = 9;  // occupancy, 0 to QUEUE_DEPTH
  localparam int DISPATCH = 4;  // roads taken from the queue per cycle
  localparam int DISPATCH_W = 3;
  localparam int CONTEXTS = DO_READ_LATENCY;  // list walks per lane and layer, one per phase

  // ==========================================================================
  // ROAD DESCRIPTORS
  // ==========================================================================
  typedef struct packed {
    logic present;
    logic [RADIX_W-1:0] radix;
    head_row_t row;  // counts of superstrips outside the pattern word are zero
  } layer_desc_t;

  // One entry of the road queue: a granted road, an event end, or both
  typedef struct packed {
    logic has_road;
    logic last;
    logic [SLOT_W-1:0] slot;
    logic [ROAD_ID_W-1:0] road;
    logic [GRANT_W-1:0] combs;
    logic road_comb_cap;  // event status, valid with last
    logic comb_cap;
    layer_desc_t [LAYERS-1:0] layer;
  } road_desc_t;
  localparam int ROAD_DESC_W = $bits(road_desc_t);

  // Count stage result of one road
  typedef struct packed {
    logic valid;
    logic [ROAD_ID_W-1:0] road;
    logic [GRANT_W-1:0] combs;
    logic truncated;
    logic unfittable;
    layer_desc_t [LAYERS-1:0] layer;
  } counted_road_t;

  typedef struct packed {
    logic valid;  // a beat, possibly with no road
    logic last;
    logic [SLOT_W-1:0] slot;
    counted_road_t [ROADS_PER_CYCLE-1:0] road;
  } counted_beat_t;

  // ==========================================================================
  // LANES AND POOL
  // ==========================================================================
  typedef struct packed {
    logic [BUFFER_W-1:0] buffer;
    logic [SLOT_W-1:0] slot;
    logic [GRANT_W-1:0] combs;
    head_row_t [LAYERS-1:0] row;
  } lane_desc_t;

  typedef struct packed {
    logic [STUB_IDX_W-1:0] index;
    coord_t coord;
  } pool_stub_t;

  typedef struct packed {
    logic valid;
    logic [BUFFER_W-1:0] buffer;
    logic [POS_W-1:0] pos;
    pool_stub_t stub;
  } pool_write_t;

  // Stub positions of one combination of a road
  typedef struct packed {
    logic left_out;
    logic [LAYER_W-1:0] left_layer;
    logic [LAYERS-1:0][POS_W-1:0] pos;
  } comb_entry_t;

  typedef struct packed {
    logic has_road;
    logic last;
    logic [SLOT_W-1:0] slot;
    logic [ROAD_ID_W-1:0] road;
    logic [GRANT_W-1:0] combs;
    logic [LAYERS-1:0] present;
    logic road_comb_cap;
    logic comb_cap;
  } buffer_info_t;

endpackage
