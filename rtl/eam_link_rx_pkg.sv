// Internal types of the layer link receiver.
package eam_link_rx_pkg;

  import eam_pkg::*;

  // ==========================================================================
  // SIZES
  // ==========================================================================
  localparam int CRC_W = 32;
  localparam logic [CRC_W-1:0] CRC_INIT = '1;
  localparam logic [CRC_W-1:0] CRC_XOR_OUT = '1;
  localparam int PENDING = HDR_LATENCY;  // headers waiting for their decision
  localparam int KEPT_W = STUB_IDX_W + 1;  // kept stubs, 0 to MAX_STUBS
  localparam int TOKEN_QUEUE_DEPTH = 1;  // one push and one pop a cycle

  // ==========================================================================
  // FRAMING
  // ==========================================================================
  typedef enum logic [1:0] {
    FRAME_OUTSIDE = 2'd0,
    FRAME_STUBS   = 2'd1,
    FRAME_COUNTED = 2'd2
  } frame_state_e;

  // Framing of one event as seen at arrival
  typedef struct packed {
    frame_state_e state;
    logic [CRC_W-1:0] crc;
    logic [STUB_COUNT_W-1:0] stubs;  // stub beats received, wrapping
    logic overlong;
    logic count_ok;
    logic bad;
  } frame_ctx_t;

  // A CRC beat judged in one frame
  typedef struct packed {
    logic close;  // the beat closes the frame
    logic crc_ok;
    logic count_ok;
  } verdict_t;

  // A beat on its way to the header decision, judged in every frame it may belong to
  typedef struct packed {
    logic valid;
    beat_type_e kind;
    logic last;
    logic [STUB_W-1:0] data;
    verdict_t [CLOSE_FRAMES-1:0] verdict;
  } pipe_beat_t;

  // A beat at the header decision, judged in its own frame
  typedef struct packed {
    logic valid;
    beat_type_e kind;
    logic last;
    logic [STUB_W-1:0] data;
    logic close;  // this CRC beat closed the layer towards evt_mgr
    logic crc_ok;
    logic count_ok;
  } beat_t;

  // Membership of the layer as seen after the header decision
  typedef enum logic [1:0] {
    MODE_IDLE = 2'd0,
    MODE_IN   = 2'd1,
    MODE_DROP = 2'd2,  // header refused or stale: drop until the next header
    MODE_LATE = 2'd3   // aborted: late beats until the next header
  } layer_mode_e;

  typedef struct packed {
    token_e kind;
    logic ends;
    logic [SLOT_W-1:0] slot;
    stub_word_t stub;
  } token_entry_t;

  // A beat fits the frame when it may follow the current framing state
  function automatic logic beat_fits(input frame_state_e state, input beat_type_e kind,
                                     input logic last);
    case (kind)
      BEAT_STUB:  return state == FRAME_STUBS && !last;
      BEAT_COUNT: return state == FRAME_STUBS && !last;
      BEAT_CRC:   return state == FRAME_COUNTED && last;
      default:    return 1'b1;
    endcase
  endfunction

endpackage
