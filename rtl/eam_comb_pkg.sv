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

  localparam int QUEUE_DEPTH = 256;  // granted roads between grant and deal
  localparam int QUEUE_W = 9;  // occupancy, 0 to QUEUE_DEPTH
  localparam int DISPATCH = 4;  // queue entries visible to the deal per cycle
  localparam int DISPATCH_W = 3;

  localparam int MAX_LANES = 4;
  localparam int LANE_BUFFERS = 32;  // road buffers per lane
  localparam int LANE_BUFFER_W = 5;
  localparam int LANE_CANDIDATES = 32;  // combinations of a lane waiting for their stubs
  localparam int LANE_CANDIDATE_W = 5;
  localparam int PENDING_W = 10;  // combinations still to issue in a lane, up to 512

  // A list step is the request register, the read and the returned pointer, so each layer of
  // a lane interleaves that many walks to keep its read port busy
  localparam int CONTEXTS = STUB_READ_LATENCY + 1;

  // A pattern readback that has waited READBACK_WAIT cycles for a cycle without a road takes
  // the next road cycle from the road port. Its data reach o_table_rdata READBACK_LATENCY cycles
  // after the serve (the copy's two cycles and the output register).
  localparam int READBACK_WAIT = 32;
  localparam int READBACK_WAIT_W = 6;
  localparam int READBACK_LATENCY = 3;

  localparam int END_DEPTH = SLOTS;  // event ends between the deal and the merge, one per slot

  // Combinations are numbered on across events, and each event starts at the group after the
  // previous event's last, so that window rows never alias between events
  localparam int INDEX_W = 12;
  localparam int WINDOW_DEPTH = 32;  // groups held in each lane's window

  // ==========================================================================
  // ROAD DESCRIPTORS
  // ==========================================================================
  typedef struct packed {
    logic present;
    logic [RADIX_W-1:0] radix;
    head_row_t row;  // counts of superstrips outside the pattern word are zero
  } layer_desc_t;

  // One entry of the granted-road queue: a granted road, an event end, or both
  typedef struct packed {
    logic has_road;
    logic last;
    logic [SLOT_W-1:0] slot;
    logic [ROAD_ID_W-1:0] road;
    logic [GRANT_W-1:0] combs;
    logic [INDEX_W-1:0] first;  // running index of the road's first combination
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
  // DEAL AND LANES
  // ==========================================================================
  // A road handed to a lane
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [ROAD_ID_W-1:0] road;
    logic [GRANT_W-1:0] combs;  // 1 to 16
    logic [INDEX_W-1:0] first;  // running index of the road's first combination
    layer_desc_t [LAYERS-1:0] layer;
  } lane_road_t;

  // What a lane keeps of a road. A layer's radix and presence follow from its row counts.
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [ROAD_ID_W-1:0] road;
    logic [GRANT_W-1:0] combs;
    logic [INDEX_W-1:0] first;
    head_row_t [LAYERS-1:0] row;
  } lane_buffer_t;

  // Usable stubs of a layer, clipped to the fetch cap, zero for a missing layer
  function automatic logic [RADIX_W-1:0] row_radix(input head_row_t row);
    logic [SUM_W-1:0] sum;
    sum = '0;
    for (int list = 0; list < SS_PER_ROW; list++) begin
      sum += SUM_W'(row[list].count);
    end
    return sum > SUM_W'(FETCH_CAP) ? RADIX_W'(FETCH_CAP) : RADIX_W'(sum);
  endfunction

  // A combination of a held road, enumerated ahead of its stubs
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [LANE_BUFFER_W-1:0] buffer;
    logic [COMB_IDX_W-1:0] index;  // within the road
    logic left_out;
    logic [LAYERS-1:0] present;  // layers that take a stub
    logic [LAYERS-1:0][POS_W-1:0] position;  // stub position per layer in the road buffer
  } lane_candidate_t;

  // First set bit of the candidate ring from its head
  typedef struct packed {
    logic found;
    logic [LANE_CANDIDATE_W-1:0] spot;
  } spot_search_t;

  // ==========================================================================
  // MERGE
  // ==========================================================================
  typedef logic [SLOT_W-1:0] slot_t;  // slot of a window entry, kept beside its RAM word

  // An event end, written by the deal behind the event's last dealt road
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [INDEX_W-1:0] stop;  // running index after the event's last combination
    logic [INDEX_W-1:0] next;  // next event's first index, stop rounded up to a group
    logic road_comb_cap;
    logic comb_cap;
  } end_entry_t;

endpackage
