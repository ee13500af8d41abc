// Linearized track fitter: one combination per cycle at a fixed latency.
module eam_fit
  import eam_pkg::*;
(
    input  logic                                                                 i_clk,
    input  logic                                                                 i_rst_n,
    input  comb_beat_t                                                           i_comb,
    input  logic        [FIT_SETS-1:0][FIT_ROWS-1:0][FIT_COORDS-1:0][COEF_W-1:0] i_coef,
    input  logic        [FIT_SETS-1:0][FIT_ROWS-1:0][  OFFSET_W-1:0]             i_offset,
    input  logic        [FIT_SETS-1:0]                                           i_kind,
    input  snapshot_t   [   SLOTS-1:0]                                           i_snapshot,
    input  logic                                                                 i_veto,
    output track_beat_t                                                          o_track
);

  localparam int X_W = PHI_COORD_W;
  localparam int HALF_X_W = X_W / 2;
  localparam int HALF_PROD_W = COEF_W + HALF_X_W;
  localparam int Z_PROD_W = COEF_W + Z_COORD_W;
  localparam int ROW_TERMS = 3 * LAYERS + 1;  // two phi halves and z per layer, and the offset
  localparam int ROUND_W = FIT_ACC_W - COEF_FRAC;
  localparam int SQUARE_W = 2 * FIT_W - 1;
  localparam int SQUARE_PARTIALS = 2;  // sum and carry word
  localparam int SQUARE_SUM_W = SQUARE_W + 3;
  localparam logic signed [FIT_W-1:0] VALUE_MAX = {1'b0, {(FIT_W - 1) {1'b1}}};
  localparam logic signed [FIT_W-1:0] VALUE_MIN = {1'b1, {(FIT_W - 1) {1'b0}}};
  localparam logic [FIT_W-1:0] CHI2_MAX = '1;
  localparam logic signed [FIT_ACC_W-1:0] ROUND_HALF = FIT_ACC_W'(1) <<< (COEF_FRAC - 1);

  // Pipeline stage numbers, 1 is the input register
  localparam int ST_SELECT = 1;
  localparam int ST_PRODUCT = 2;
  localparam int ST_SAVE = 3;
  localparam int ST_ACC = 4;
  localparam int ST_VALUE = 5;
  localparam int ST_SQUARE = 6;
  localparam int ST_SQUARE_SUM = 7;
  localparam int ST_CHI2 = 8;
  localparam int STAGES = ST_CHI2;

  typedef logic [ROW_TERMS-1:0][FIT_ACC_W-1:0] save_words_t;

  // Carry-save reduction of the first count words to two words with the same total. Each
  // level turns every three words into a sum word and a carry word.
  function automatic logic [1:0][FIT_ACC_W-1:0] carry_save(input save_words_t terms,
                                                           input int count);
    save_words_t words = terms;
    save_words_t next;
    int left = count;
    for (int level = 0; level < ROW_TERMS; level++) begin
      if (left > 2) begin
        next = '0;
        for (int triple = 0; triple < ROW_TERMS / 3; triple++) begin
          if (triple < left / 3) begin
            next[2*triple] = words[3*triple] ^ words[3*triple+1] ^ words[3*triple+2];
            next[2*triple+1] = (words[3*triple] & words[3*triple+1]
                | words[3*triple] & words[3*triple+2]
                | words[3*triple+1] & words[3*triple+2]) << 1;
          end
        end
        for (int rest = 0; rest < 2; rest++) begin
          if (rest < left % 3) begin
            next[2*(left/3)+rest] = words[3*(left/3)+rest];
          end
        end
        words = next;
        left -= left / 3;
      end
    end
    return words[1:0];
  endfunction

  typedef struct packed {
    logic valid;
    logic last;
  } ctrl_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [ROAD_ID_W-1:0] road;
    logic [COMB_IDX_W-1:0] index;
    logic [SET_W-1:0] set;
    logic left_out;
    logic five_param;
    logic [LAYERS-1:0] present;
    logic [LAYERS-1:0][STUB_IDX_W-1:0] stub;
  } meta_t;

  // ==========================================================================
  // CONTROL AND PASS-THROUGH FIELDS
  // ==========================================================================
  ctrl_t ctrl_in;
  meta_t meta_in;
  ctrl_t [STAGES:1] ctrl_r;
  meta_t [STAGES:1] meta_r;
  logic [STAGES:1] carry;  // stage holds a track or an event end
  logic five_param_nxt;

  assign ctrl_in = '{valid: i_comb.valid, last: i_comb.last};
  assign meta_in = '{
          slot: i_comb.comb.slot,
          road: i_comb.comb.road,
          index: i_comb.comb.index,
          set: i_comb.comb.set,
          left_out: i_comb.comb.left_out,
          five_param: five_param_nxt,
          present: i_comb.comb.present,
          stub: i_comb.comb.stub
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r <= '0;
    end else begin
      ctrl_r <= {ctrl_r[STAGES-1:1], ctrl_in};
    end
  end

  always_comb begin
    for (int stage = 1; stage <= STAGES; stage++) begin
      carry[stage] = ctrl_r[stage].valid || ctrl_r[stage].last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_comb.valid || i_comb.last) begin
      meta_r[1] <= meta_in;
    end
    for (int stage = 2; stage <= STAGES; stage++) begin
      if (carry[stage-1]) begin
        meta_r[stage] <= meta_r[stage-1];
      end
    end
  end

  // ==========================================================================
  // SET SELECT AND COORDINATES
  // ==========================================================================
  logic [FIT_ROWS-1:0][FIT_COORDS-1:0][COEF_W-1:0] coef_nxt;
  logic [FIT_ROWS-1:0][OFFSET_W-1:0] offset_nxt;
  logic [FIT_ROWS-1:0][LAYERS-1:0][X_W-1:0] phi_nxt;
  logic [FIT_ROWS-1:0][LAYERS-1:0][Z_COORD_W-1:0] z_nxt;
  logic [FIT_ROWS-1:0][FIT_COORDS-1:0][COEF_W-1:0] coef_r;
  logic [FIT_ROWS-1:0][OFFSET_W-1:0] offset_r;
  logic [FIT_ROWS-1:0][LAYERS-1:0][X_W-1:0] phi_r;
  logic [FIT_ROWS-1:0][LAYERS-1:0][Z_COORD_W-1:0] z_r;
  logic [FIT_W-1:0] cut_nxt;
  logic cut_open_nxt;
  logic [FIT_W-1:0] cut_r;
  logic cut_open_r;  // the cut passes every chi-square, saturated or not

  always_comb begin
    coef_nxt = '0;
    offset_nxt = '0;
    five_param_nxt = 1'b0;
    for (int set = 0; set < FIT_SETS; set++) begin
      if (i_comb.comb.set == SET_W'(set)) begin
        coef_nxt = i_coef[set];
        offset_nxt = i_offset[set];
        five_param_nxt = i_kind[set];
      end
    end
  end

  // Both cuts are compared with the open value before the kind selects one, to keep the kind
  // select off the end of the compare.
  assign cut_nxt = five_param_nxt ? i_snapshot[i_comb.comb.slot].chi2_cut_5p
      : i_snapshot[i_comb.comb.slot].chi2_cut;
  assign cut_open_nxt = five_param_nxt ? i_snapshot[i_comb.comb.slot].chi2_cut_5p == CHI2_MAX
      : i_snapshot[i_comb.comb.slot].chi2_cut == CHI2_MAX;

  // Each row registers its own coordinates, so that a coordinate bit drives the multipliers of
  // one row only. A copy is cleared where the row's coefficient is zero, which changes no
  // product and keeps synthesis from merging the twelve copies back into one register.
  always_comb begin
    for (int row = 0; row < FIT_ROWS; row++) begin
      for (int layer = 0; layer < LAYERS; layer++) begin
        phi_nxt[row][layer] = '0;
        z_nxt[row][layer]   = '0;
        if (i_comb.comb.present[layer] && coef_nxt[row][2*layer] != '0) begin
          phi_nxt[row][layer] = i_comb.comb.coord[layer].phi;
        end
        if (i_comb.comb.present[layer] && coef_nxt[row][2*layer+1] != '0) begin
          z_nxt[row][layer] = i_comb.comb.coord[layer].z;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_comb.valid) begin
      coef_r <= coef_nxt;
      offset_r <= offset_nxt;
      phi_r <= phi_nxt;
      z_r <= z_nxt;
      cut_r <= cut_nxt;
      cut_open_r <= cut_open_nxt;
    end
  end

  // ==========================================================================
  // PRODUCTS
  // ==========================================================================
  // Each phi product is taken in two halves of the coordinate, so that no product carries
  // through all 34 bits in this stage. The row sums add the halves back.
  logic signed [HALF_PROD_W-1:0] phi_low_r[FIT_ROWS][LAYERS];
  logic signed [HALF_PROD_W-1:0] phi_high_r[FIT_ROWS][LAYERS];
  logic signed [Z_PROD_W-1:0] z_product_r[FIT_ROWS][LAYERS];
  logic signed [OFFSET_W-1:0] offset_product_r[FIT_ROWS];

  always_ff @(posedge i_clk) begin
    if (ctrl_r[ST_SELECT].valid) begin
      for (int row = 0; row < FIT_ROWS; row++) begin
        for (int layer = 0; layer < LAYERS; layer++) begin
          phi_low_r[row][layer] <= HALF_PROD_W'($signed(
              coef_r[row][2*layer]
          ) * $signed(
              {1'b0, phi_r[row][layer][HALF_X_W-1:0]}
          ));
          phi_high_r[row][layer] <= HALF_PROD_W'($signed(
              coef_r[row][2*layer]
          ) * $signed(
              {1'b0, phi_r[row][layer][X_W-1:HALF_X_W]}
          ));
          z_product_r[row][layer] <= Z_PROD_W'($signed(
              coef_r[row][2*layer+1]
          ) * $signed(
              {1'b0, z_r[row][layer]}
          ));
        end
        offset_product_r[row] <= offset_r[row];
      end
    end
  end

  // ==========================================================================
  // ROW SUMS
  // ==========================================================================
  // The terms of a row are reduced to a sum and a carry word without carry propagation, and
  // the one carry-propagate add follows in the next stage.
  save_words_t [FIT_ROWS-1:0] term;
  logic [FIT_ROWS-1:0][1:0][FIT_ACC_W-1:0] save_nxt;
  logic [FIT_ROWS-1:0][1:0][FIT_ACC_W-1:0] save_r;
  logic signed [FIT_ACC_W-1:0] acc_nxt[FIT_ROWS];
  logic signed [FIT_ACC_W-1:0] acc_r[FIT_ROWS];

  always_comb begin
    for (int row = 0; row < FIT_ROWS; row++) begin
      for (int layer = 0; layer < LAYERS; layer++) begin
        term[row][3*layer]   = FIT_ACC_W'(phi_low_r[row][layer]);
        term[row][3*layer+1] = FIT_ACC_W'(phi_high_r[row][layer]) << HALF_X_W;
        term[row][3*layer+2] = FIT_ACC_W'(z_product_r[row][layer]);
      end
      term[row][ROW_TERMS-1] = FIT_ACC_W'(offset_product_r[row]);
    end
  end

  always_comb begin
    for (int row = 0; row < FIT_ROWS; row++) begin
      save_nxt[row] = carry_save(term[row], ROW_TERMS);
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctrl_r[ST_PRODUCT].valid) begin
      save_r <= save_nxt;
    end
  end

  always_comb begin
    for (int row = 0; row < FIT_ROWS; row++) begin
      acc_nxt[row] = $signed(save_r[row][0] + save_r[row][1]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctrl_r[ST_SAVE].valid) begin
      acc_r <= acc_nxt;
    end
  end

  // ==========================================================================
  // ROUND AND SATURATE
  // ==========================================================================
  logic signed [FIT_ACC_W-1:0] biased[FIT_ROWS];
  logic signed [ROUND_W-1:0] rounded[FIT_ROWS];
  logic signed [FIT_W-1:0] value_nxt[FIT_ROWS];
  logic signed [FIT_W-1:0] value_r[FIT_ROWS];

  always_comb begin
    for (int row = 0; row < FIT_ROWS; row++) begin
      biased[row]  = acc_r[row] + ROUND_HALF;
      rounded[row] = biased[row][FIT_ACC_W-1:COEF_FRAC];
      if (rounded[row] > ROUND_W'(VALUE_MAX)) begin
        value_nxt[row] = VALUE_MAX;
      end else if (rounded[row] < ROUND_W'(VALUE_MIN)) begin
        value_nxt[row] = VALUE_MIN;
      end else begin
        value_nxt[row] = rounded[row][FIT_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctrl_r[ST_ACC].valid) begin
      value_r <= value_nxt;
    end
  end

  // ==========================================================================
  // CHI-SQUARE
  // ==========================================================================
  logic [FIT_PARAMS-1:0][FIT_W-1:0] param_r[ST_CHI2:ST_SQUARE];
  logic [FIT_W-1:0] param4_r[ST_CHI2:ST_SQUARE];
  logic [CHI_TERMS-1:0][SQUARE_W-1:0] square_r;
  save_words_t squares;
  logic [1:0][FIT_ACC_W-1:0] square_save;
  logic [SQUARE_PARTIALS-1:0][SQUARE_SUM_W-1:0] square_sum_nxt;
  logic [SQUARE_PARTIALS-1:0][SQUARE_SUM_W-1:0] square_sum_r;
  logic [ST_CHI2:ST_PRODUCT][FIT_W-1:0] cut_pipe_r;
  logic [ST_CHI2:ST_PRODUCT] cut_open_pipe_r;
  logic [SQUARE_SUM_W-1:0] chi2_sum;
  logic [FIT_W-1:0] chi2_nxt;
  logic signed [SQUARE_SUM_W+1:0] cut_margin;
  logic pass_nxt;

  always_ff @(posedge i_clk) begin
    if (ctrl_r[ST_SELECT].valid) begin
      cut_pipe_r[ST_PRODUCT] <= cut_r;
      cut_open_pipe_r[ST_PRODUCT] <= cut_open_r;
    end
    for (int stage = ST_PRODUCT + 1; stage <= ST_CHI2; stage++) begin
      if (ctrl_r[stage-1].valid) begin
        cut_pipe_r[stage] <= cut_pipe_r[stage-1];
        cut_open_pipe_r[stage] <= cut_open_pipe_r[stage-1];
      end
    end
  end

  // Row 4 is parameter 4 in a five-parameter set. Its square is cleared at the square register
  // from the kind flop of this stage, to keep the kind out of the sum of squares.
  always_ff @(posedge i_clk) begin
    if (ctrl_r[ST_VALUE].valid) begin
      for (int k = 0; k < CHI_TERMS; k++) begin
        if (FIT_PARAMS + k == FIVE_PARAM_ROW && meta_r[ST_VALUE].five_param) begin
          square_r[k] <= '0;
        end else begin
          square_r[k] <= SQUARE_W'($signed(value_r[FIT_PARAMS+k]) * $signed(value_r[FIT_PARAMS+k]));
        end
      end
      for (int p = 0; p < FIT_PARAMS; p++) begin
        param_r[ST_SQUARE][p] <= value_r[p];
      end
      param4_r[ST_SQUARE] <= meta_r[ST_VALUE].five_param ? value_r[FIVE_PARAM_ROW] : '0;
    end
    if (ctrl_r[ST_SQUARE].valid) begin
      square_sum_r <= square_sum_nxt;
      param_r[ST_SQUARE_SUM] <= param_r[ST_SQUARE];
      param4_r[ST_SQUARE_SUM] <= param4_r[ST_SQUARE];
    end
    if (ctrl_r[ST_SQUARE_SUM].valid) begin
      param_r[ST_CHI2]  <= param_r[ST_SQUARE_SUM];
      param4_r[ST_CHI2] <= param4_r[ST_SQUARE_SUM];
    end
  end

  // The squares are reduced to a sum and a carry word, which add up to the chi-square
  always_comb begin
    squares = '0;
    for (int k = 0; k < CHI_TERMS; k++) begin
      squares[k] = FIT_ACC_W'(square_r[k]);
    end
    square_save = carry_save(squares, CHI_TERMS);
    for (int part = 0; part < SQUARE_PARTIALS; part++) begin
      square_sum_nxt[part] = square_save[part][SQUARE_SUM_W-1:0];
    end
  end

  // The cut is compared with the unsaturated sum, so the comparison runs in
  // parallel with the saturation; an open cut passes a saturated chi-square.
  always_comb begin
    chi2_sum = square_sum_r[0] + square_sum_r[1];
    chi2_nxt = chi2_sum > SQUARE_SUM_W'(CHI2_MAX) ? CHI2_MAX : chi2_sum[FIT_W-1:0];
    cut_margin = $signed({2'b0, SQUARE_SUM_W'(cut_pipe_r[ST_SQUARE_SUM])}) -
        $signed({2'b0, square_sum_r[0]}) - $signed({2'b0, square_sum_r[1]});
    pass_nxt = cut_margin >= 0 || cut_open_pipe_r[ST_SQUARE_SUM];
  end

  // ==========================================================================
  // OUTPUT
  // ==========================================================================
  logic [FIT_W-1:0] chi2_r;
  logic pass_r;

  // The filter's verdict on this combination arrives in this stage
  always_ff @(posedge i_clk) begin
    if (ctrl_r[ST_SQUARE_SUM].valid) begin
      chi2_r <= chi2_nxt;
      pass_r <= pass_nxt && !i_veto;
    end
  end

  always_comb begin
    o_track.valid = ctrl_r[ST_CHI2].valid;
    o_track.last = ctrl_r[ST_CHI2].last;
    o_track.track.slot = meta_r[ST_CHI2].slot;
    o_track.track.road = meta_r[ST_CHI2].road;
    o_track.track.index = meta_r[ST_CHI2].index;
    o_track.track.set = meta_r[ST_CHI2].set;
    o_track.track.left_out = meta_r[ST_CHI2].left_out;
    o_track.track.present = meta_r[ST_CHI2].present;
    o_track.track.stub = meta_r[ST_CHI2].stub;
    o_track.track.param = param_r[ST_CHI2];
    o_track.track.chi2 = chi2_r;
    o_track.track.pass = pass_r;
    o_track.track.five_param = meta_r[ST_CHI2].five_param;
    o_track.track.param4 = param4_r[ST_CHI2];
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_set_in_range :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_comb.valid |-> 32'(i_comb.comb.set) < FIT_SETS)
  else $error("combination with constant set %0d", i_comb.comb.set);

  a_not_valid_and_last :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) !(i_comb.valid && i_comb.last))
  else $error("event end carried on a valid combination");

  a_fixed_latency :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_rst_n && i_comb.valid |-> ##FIT_LATENCY o_track.valid)
  else $error("fitter output missing %0d cycles after its combination", FIT_LATENCY);

  a_last_latency :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_rst_n && i_comb.last |-> ##FIT_LATENCY o_track.last)
  else $error("event end lost in the fitter");

  a_chi2_pass :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) $past(
      i_rst_n
  ) && o_track.valid |-> o_track.track.pass == (o_track.track.chi2 <= cut_pipe_r[ST_CHI2] && !$past(
      i_veto
  )))
  else $error("pass bit disagrees with the saturated chi-square and the veto");

  a_veto_at_cut :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_veto |-> ctrl_r[ST_SQUARE_SUM].valid)
  else $error("veto without a combination at the cut");

  a_param4_zero_in_four_param :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) o_track.valid && !o_track.track.five_param |-> o_track.track.param4 == '0)
  else $error("parameter 4 set in a four-parameter track");
`endif

  if (STAGES != FIT_LATENCY) begin : g_latency_check
    $error("fitter pipeline has %0d stages, FIT_LATENCY is %0d", STAGES, FIT_LATENCY);
  end

  if (ST_SQUARE_SUM != FILTER_LATENCY) begin : g_veto_stage_check
    $error(
        "pass bit is registered in stage %0d, the veto arrives in %0d",
        ST_SQUARE_SUM,
        FILTER_LATENCY
    );
  end

endmodule
