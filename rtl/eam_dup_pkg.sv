// Internal types of duplicate removal.
package eam_dup_pkg;

  import eam_pkg::*;

  localparam int SHARED_W = $clog2(LAYERS + 1);

  typedef struct packed {
    logic [LAYERS-1:0] present;
    logic [LAYERS-1:0][STUB_IDX_W-1:0] stub;
  } stubs_t;

  typedef struct packed {
    logic [ROAD_ID_W-1:0] road;
    logic [COMB_IDX_W-1:0] index;
    logic [SET_W-1:0] set;
    logic left_out;
    stubs_t stubs;
    logic [FIT_PARAMS-1:0][FIT_W-1:0] param;
    logic [FIT_W-1:0] chi2;
    logic five_param;  // carried only, the rules ignore the kind
    logic [FIT_W-1:0] param4;
  } cand_t;

  function automatic logic is_dup(input stubs_t a, input stubs_t b, input logic [2:0] threshold);
    logic [SHARED_W-1:0] shared = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (a.present[layer] && b.present[layer] && a.stub[layer] == b.stub[layer]) begin
        shared = shared + SHARED_W'(1);
      end
    end
    return threshold != '0 && shared >= threshold;
  endfunction

endpackage
