// Fine hit filter: checks each stub of a combination against the line through two seed stubs.
module eam_filter
  import eam_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  comb_beat_t                 i_comb,
    input  filter_set_t [FIT_SETS-1:0] i_set,
    input  snapshot_t   [   SLOTS-1:0] i_snapshot,
    output logic                       o_veto
);

  localparam int X_W = PHI_COORD_W;  // z coordinates are held zero-extended
  localparam int HALF_X_W = X_W / 2;
  localparam int HALF_PROD_W = COEF_W + HALF_X_W;
  localparam int ACC_W = FILTER_GAMMA_W + 2;  // two products and gamma stay within 37 bits
  localparam int PREDICT_W = ACC_W - COEF_FRAC;
  localparam int DIFF_W = PREDICT_W + 1;
  localparam int MAGNITUDE_W = FIT_W;  // |r| reaches 2^17, which an unsigned 18 bits holds
  localparam logic signed [ACC_W-1:0] ROUND_HALF = ACC_W'(1) <<< (COEF_FRAC - 1);
  localparam logic signed [DIFF_W-1:0] RESIDUAL_MAX = DIFF_W'((1 << (FIT_W - 1)) - 1);
  localparam logic signed [DIFF_W-1:0] RESIDUAL_MIN = -DIFF_W'(1 << (FIT_W - 1));
  localparam int SAVE_TERMS = 5;  // two halves of each seed product, and gamma

  // Pipeline stage numbers, 1 is the input register
  localparam int ST_SELECT = 1;
  localparam int ST_PRODUCT = 2;
  localparam int ST_SAVE = 3;
  localparam int ST_ROUND = 4;
  localparam int ST_RESIDUAL = 5;
  localparam int ST_COMPARE = 6;
  localparam int ST_VETO = 7;
  localparam int STAGES = ST_VETO;

  typedef logic [ACC_W-1:0] word_t;
  typedef logic [X_W-1:0] coord_word_t;

  // Three words to a sum word and a carry word of the same total
  function automatic logic [1:0][ACC_W-1:0] compress(input word_t first, input word_t second,
                                                     input word_t third);
    logic [1:0][ACC_W-1:0] words;
    words[0] = first ^ second ^ third;
    words[1] = (first & second | first & third | second & third) << 1;
    return words;
  endfunction

  // Signed coefficient times one unsigned half of a coordinate
  function automatic logic signed [HALF_PROD_W-1:0] half_product(input logic [COEF_W-1:0] coef,
                                                                 input logic [HALF_X_W-1:0] half);
    return HALF_PROD_W'($signed(coef) * $signed({1'b0, half}));
  endfunction

  // ==========================================================================
  // CONTROL
  // ==========================================================================
  logic [ST_COMPARE:1] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[ST_COMPARE-1:1], i_comb.valid};
    end
  end

  // ==========================================================================
  // SET SELECT AND COORDINATES
  // ==========================================================================
  filter_set_t set_nxt;
  logic filtered;
  coord_word_t [LAYERS-1:0][1:0] coord;
  coord_word_t [FILTER_ENTRIES-1:0] seed_a_nxt;
  coord_word_t [FILTER_ENTRIES-1:0] seed_b_nxt;
  coord_word_t [FILTER_ENTRIES-1:0] own_nxt;
  logic [FILTER_ENTRIES-1:0] check_nxt;

  always_comb begin
    set_nxt = '0;
    for (int set = 0; set < FIT_SETS; set++) begin
      if (i_comb.comb.set == SET_W'(set)) begin
        set_nxt = i_set[set];
      end
    end
  end

  assign filtered = i_snapshot[i_comb.comb.slot].filter_enable && set_nxt.seeds.enable;

  // A coordinate of a layer that the combination does not use reads as zero, as in the fit
  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      coord[layer][0] = '0;
      coord[layer][1] = '0;
      if (i_comb.comb.present[layer]) begin
        coord[layer][0] = i_comb.comb.coord[layer].phi;
        coord[layer][1] = X_W'(i_comb.comb.coord[layer].z);
      end
    end
  end

  // Each entry registers its own copy of the seed coordinates, so that a coordinate bit drives
  // the multipliers of one entry only. A copy is cleared where its coefficient is zero, which
  // changes no product and keeps synthesis from merging the copies. Seed fields 6 and 7 select
  // no layer and read as zero.
  always_comb begin
    for (int entry = 0; entry < FILTER_ENTRIES; entry++) begin
      seed_a_nxt[entry] = '0;
      seed_b_nxt[entry] = '0;
      for (int layer = 0; layer < LAYERS; layer++) begin
        if (set_nxt.seeds.seed_a == LAYER_W'(layer) && set_nxt.entry[entry].alpha != '0) begin
          seed_a_nxt[entry] = coord[layer][entry%2];
        end
        if (set_nxt.seeds.seed_b == LAYER_W'(layer) && set_nxt.entry[entry].beta != '0) begin
          seed_b_nxt[entry] = coord[layer][entry%2];
        end
      end
      own_nxt[entry]   = coord[entry/2][entry%2];
      check_nxt[entry] = filtered && i_comb.comb.present[entry/2];
    end
  end

  filter_coef_t [FILTER_ENTRIES-1:0] coef_r;
  coord_word_t [FILTER_ENTRIES-1:0] seed_a_r;
  coord_word_t [FILTER_ENTRIES-1:0] seed_b_r;
  coord_word_t [ST_RESIDUAL-1:ST_SELECT][FILTER_ENTRIES-1:0] own_r;
  logic [FILTER_WINDOW_W-1:0] window_r[ST_COMPARE-1:ST_SELECT][FILTER_ENTRIES];
  logic [ST_COMPARE-1:ST_SELECT][FILTER_ENTRIES-1:0] check_r;

  // Own coordinates, windows and check bits follow the entries down the pipeline
  always_ff @(posedge i_clk) begin
    if (i_comb.valid) begin
      coef_r <= set_nxt.entry;
      seed_a_r <= seed_a_nxt;
      seed_b_r <= seed_b_nxt;
      own_r[ST_SELECT] <= own_nxt;
      check_r[ST_SELECT] <= check_nxt;
      for (int entry = 0; entry < FILTER_ENTRIES; entry++) begin
        window_r[ST_SELECT][entry] <= set_nxt.entry[entry].window;
      end
    end
    for (int stage = ST_SELECT + 1; stage < ST_COMPARE; stage++) begin
      if (valid_r[stage-1]) begin
        check_r[stage]  <= check_r[stage-1];
        window_r[stage] <= window_r[stage-1];
      end
    end
    for (int stage = ST_SELECT + 1; stage < ST_RESIDUAL; stage++) begin
      if (valid_r[stage-1]) begin
        own_r[stage] <= own_r[stage-1];
      end
    end
  end

  // The filter needs neither the event end nor the combination's names
  logic unused_comb;
  assign unused_comb = ^{
    i_comb.last, i_comb.comb.road, i_comb.comb.index, i_comb.comb.left_out, i_comb.comb.stub
  };

  // ==========================================================================
  // PRODUCTS
  // ==========================================================================
  // Each product is taken in two halves of the coordinate, as in the fit. Gamma takes the
  // rounding half here, beside the multipliers.
  logic signed [HALF_PROD_W-1:0] alpha_low_r[FILTER_ENTRIES];
  logic signed [HALF_PROD_W-1:0] alpha_high_r[FILTER_ENTRIES];
  logic signed [HALF_PROD_W-1:0] beta_low_r[FILTER_ENTRIES];
  logic signed [HALF_PROD_W-1:0] beta_high_r[FILTER_ENTRIES];
  logic signed [ACC_W-1:0] gamma_r[FILTER_ENTRIES];

  always_ff @(posedge i_clk) begin
    if (valid_r[ST_SELECT]) begin
      for (int entry = 0; entry < FILTER_ENTRIES; entry++) begin
        alpha_low_r[entry] <= half_product(coef_r[entry].alpha, seed_a_r[entry][HALF_X_W-1:0]);
        alpha_high_r[entry] <= half_product(coef_r[entry].alpha, seed_a_r[entry][X_W-1:HALF_X_W]);
        beta_low_r[entry] <= half_product(coef_r[entry].beta, seed_b_r[entry][HALF_X_W-1:0]);
        beta_high_r[entry] <= half_product(coef_r[entry].beta, seed_b_r[entry][X_W-1:HALF_X_W]);
        gamma_r[entry] <= ACC_W'($signed(coef_r[entry].gamma)) + ROUND_HALF;
      end
    end
  end

  // ==========================================================================
  // SUM AND ROUND
  // ==========================================================================
  logic [SAVE_TERMS-1:0][ACC_W-1:0] term[FILTER_ENTRIES];
  logic [1:0][ACC_W-1:0] first_save[FILTER_ENTRIES];
  logic [1:0][ACC_W-1:0] second_save[FILTER_ENTRIES];
  logic [1:0][ACC_W-1:0] save_nxt[FILTER_ENTRIES];
  logic [1:0][ACC_W-1:0] save_r[FILTER_ENTRIES];
  logic signed [ACC_W-1:0] acc[FILTER_ENTRIES];
  logic signed [PREDICT_W-1:0] predict_r[FILTER_ENTRIES];

  always_comb begin
    for (int entry = 0; entry < FILTER_ENTRIES; entry++) begin
      term[entry][0] = ACC_W'(alpha_low_r[entry]);
      term[entry][1] = ACC_W'(alpha_high_r[entry]) << HALF_X_W;
      term[entry][2] = ACC_W'(beta_low_r[entry]);
      term[entry][3] = ACC_W'(beta_high_r[entry]) << HALF_X_W;
      term[entry][4] = gamma_r[entry];
      first_save[entry] = compress(term[entry][0], term[entry][1], term[entry][2]);
      second_save[entry] = compress(first_save[entry][0], first_save[entry][1], term[entry][3]);
      save_nxt[entry] = compress(second_save[entry][0], second_save[entry][1], term[entry][4]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[ST_PRODUCT]) begin
      save_r <= save_nxt;
    end
  end

  // The shift rounds halves up, because gamma carries the half
  always_comb begin
    for (int entry = 0; entry < FILTER_ENTRIES; entry++) begin
      acc[entry] = $signed(save_r[entry][0] + save_r[entry][1]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[ST_SAVE]) begin
      for (int entry = 0; entry < FILTER_ENTRIES; entry++) begin
        predict_r[entry] <= acc[entry][ACC_W-1:COEF_FRAC];
      end
    end
  end

  // ==========================================================================
  // RESIDUAL AND SATURATE
  // ==========================================================================
  // Both differences are formed at once, so the sign of one only selects and clamps
  logic signed [DIFF_W-1:0] diff[FILTER_ENTRIES];
  logic signed [DIFF_W-1:0] neg_diff[FILTER_ENTRIES];
  logic [MAGNITUDE_W-1:0] magnitude_nxt[FILTER_ENTRIES];
  logic [MAGNITUDE_W-1:0] magnitude_r[FILTER_ENTRIES];

  always_comb begin
    for (int entry = 0; entry < FILTER_ENTRIES; entry++) begin
      diff[entry] = $signed(DIFF_W'(own_r[ST_ROUND][entry])) - DIFF_W'(predict_r[entry]);
      neg_diff[entry] = DIFF_W'(predict_r[entry]) - $signed(DIFF_W'(own_r[ST_ROUND][entry]));
      if (diff[entry] < 0) begin
        magnitude_nxt[entry] = neg_diff[entry] > -RESIDUAL_MIN ? MAGNITUDE_W'(-RESIDUAL_MIN)
            : neg_diff[entry][MAGNITUDE_W-1:0];
      end else begin
        magnitude_nxt[entry] = diff[entry] > RESIDUAL_MAX ? MAGNITUDE_W'(RESIDUAL_MAX)
            : diff[entry][MAGNITUDE_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[ST_ROUND]) begin
      magnitude_r <= magnitude_nxt;
    end
  end

  // ==========================================================================
  // COMPARE AND VERDICT
  // ==========================================================================
  logic [FILTER_ENTRIES-1:0] fail_nxt;
  logic [FILTER_ENTRIES-1:0] fail_r;
  logic veto_r;

  always_comb begin
    for (int entry = 0; entry < FILTER_ENTRIES; entry++) begin
      fail_nxt[entry] = check_r[ST_RESIDUAL][entry]
          && magnitude_r[entry] > window_r[ST_RESIDUAL][entry];
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[ST_RESIDUAL]) begin
      fail_r <= fail_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      veto_r <= 1'b0;
    end else begin
      veto_r <= valid_r[ST_COMPARE] && fail_r != '0;
    end
  end

  assign o_veto = veto_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // Edges out of reset, for the checks that look back into it
  logic [FILTER_LATENCY-1:0] out_of_reset_r;  // bit n: the last n + 1 edges were out of reset

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_of_reset_r <= '0;
    end else begin
      out_of_reset_r <= out_of_reset_r << 1 | FILTER_LATENCY'(1);
    end
  end

  a_veto_latency :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) out_of_reset_r[FILTER_LATENCY-1] && o_veto |-> $past(
      i_comb.valid, FILTER_LATENCY
  ))
  else $error("veto without a combination %0d cycles before", FILTER_LATENCY);

  a_veto_filtered :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) out_of_reset_r[FILTER_LATENCY-1] && o_veto |-> $past(
      filtered, FILTER_LATENCY
  ))
  else $error("veto of a combination that is not filtered");

  a_unfiltered_passes :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_comb.valid && !filtered |-> ##FILTER_LATENCY !o_veto)
  else $error("unfiltered combination vetoed");

  for (genvar entry = 0; entry < FILTER_ENTRIES; entry++) begin : g_entry_checks
    a_magnitude_range :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) valid_r[ST_RESIDUAL] &&
        check_r[ST_RESIDUAL][entry] |-> magnitude_r[entry] <= MAGNITUDE_W'(-RESIDUAL_MIN))
    else $error("residual magnitude of entry %0d past the saturated range", entry);
  end
`endif

  if (STAGES != FILTER_LATENCY) begin : g_latency_check
    $error("filter pipeline has %0d stages, FILTER_LATENCY is %0d", STAGES, FILTER_LATENCY);
  end

endmodule
