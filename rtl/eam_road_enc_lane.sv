// Road encoder lane: finds the flag of a given rank by bank, group and bit.
module eam_road_enc_lane
  import eam_pkg::*;
#(
    parameter  int BANKS             = 16,
    parameter  int PATTERNS_PER_BANK = 1024,
    parameter  int CAP               = ROAD_CAP,
    parameter  int COPY_BANKS        = 4,
    localparam int COPIES            = (BANKS + COPY_BANKS - 1) / COPY_BANKS,
    localparam int GROUP_FLAGS       = 16,
    localparam int GROUPS            = PATTERNS_PER_BANK / GROUP_FLAGS,
    localparam int RANK_W            = $clog2(CAP),
    localparam int BANK_W            = $clog2(BANKS),
    localparam int INDEX_W           = $clog2(PATTERNS_PER_BANK)
) (
    input  logic                                                        i_clk,
    input  logic                                                        i_rst_n,
    input  logic                                                        i_valid,
    input  logic [ RANK_W-1:0]                                          i_rank,
    input  logic [  BANKS-1:0][     ROAD_COUNT_W-1:0]                   i_bank_sums,
    input  logic [  BANKS-1:0][           GROUPS-1:0][ROAD_COUNT_W-1:0] i_group_sums,
    input  logic [  BANKS-1:0][PATTERNS_PER_BANK-1:0]                   i_flags,
    output logic                                                        o_valid,
    output logic [ BANK_W-1:0]                                          o_bank,
    output logic [INDEX_W-1:0]                                          o_index,
    output logic [ COPIES-1:0][          INDEX_W-1:0]                   o_mask_index
);

  localparam int GROUP_W = $clog2(GROUPS);
  localparam int BIT_W = $clog2(GROUP_FLAGS);
  localparam int COPY_SHIFT = $clog2(COPY_BANKS);

  // ==========================================================================
  // BANK SEARCH
  // ==========================================================================
  logic [BANKS-1:0] bank_below;
  logic [BANKS-1:0] bank_first;
  logic [RANK_W-1:0] bank_base;
  logic bank_valid_r;
  logic [BANKS-1:0] bank_first_r;
  logic [RANK_W-1:0] bank_rank_r;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_below[bank] = ROAD_COUNT_W'(i_rank) < i_bank_sums[bank];
    end
    bank_first = bank_below & ~(bank_below << 1);

    // The base of the chosen bank is below the rank, so its low bits are enough
    bank_base  = '0;
    for (int bank = 1; bank < BANKS; bank++) begin
      if (bank_first[bank]) begin
        bank_base |= i_bank_sums[bank-1][RANK_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_valid_r <= 1'b0;
    end else begin
      bank_valid_r <= i_valid;
    end
    bank_first_r <= bank_first;
    bank_rank_r  <= i_rank - bank_base;
  end

  // ==========================================================================
  // GROUP SEARCH
  // ==========================================================================
  logic [GROUPS-1:0][ROAD_COUNT_W-1:0] group_sums;
  logic [GROUPS-1:0] group_below;
  logic [GROUPS-1:0][BIT_W-1:0] group_offset;
  logic group_valid_r;
  logic [BANKS-1:0] group_bank_r;
  logic [GROUPS-1:0] group_below_r;
  logic [GROUPS-1:0][BIT_W-1:0] group_offset_r;

  always_comb begin
    group_sums = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (bank_first_r[bank]) begin
        group_sums |= i_group_sums[bank];
      end
    end

    // Rank within each candidate group; only the chosen one is in range
    for (int group = 0; group < GROUPS; group++) begin
      group_below[group] = ROAD_COUNT_W'(bank_rank_r) < group_sums[group];
      if (group == 0) begin
        group_offset[group] = BIT_W'(bank_rank_r);
      end else begin
        group_offset[group] = BIT_W'(bank_rank_r) - group_sums[group-1][BIT_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_valid_r <= 1'b0;
    end else begin
      group_valid_r <= bank_valid_r;
    end
    group_bank_r   <= bank_first_r;
    group_below_r  <= group_below;
    group_offset_r <= group_offset;
  end

  // ==========================================================================
  // FLAG SELECT
  // ==========================================================================
  logic [GROUPS-1:0] group_first;
  logic [GROUP_FLAGS-1:0] select_flags;
  logic [BIT_W-1:0] select_offset;
  logic [BANK_W-1:0] select_bank;
  logic [GROUP_W-1:0] select_group;
  logic select_valid_r;
  logic [GROUP_FLAGS-1:0] select_flags_r;
  logic [BIT_W-1:0] select_offset_r;
  logic [BANK_W-1:0] select_bank_r;
  logic [GROUP_W-1:0] select_group_r;

  always_comb begin
    group_first   = group_below_r & ~(group_below_r << 1);
    select_flags  = '0;
    select_offset = '0;
    select_bank   = '0;
    select_group  = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (group_bank_r[bank]) begin
        select_bank |= BANK_W'(bank);
      end
      for (int group = 0; group < GROUPS; group++) begin
        if (group_bank_r[bank] && group_first[group]) begin
          select_flags |= i_flags[bank][group*GROUP_FLAGS+:GROUP_FLAGS];
        end
      end
    end
    for (int group = 0; group < GROUPS; group++) begin
      if (group_first[group]) begin
        select_offset |= group_offset_r[group];
        select_group |= GROUP_W'(group);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_valid_r <= 1'b0;
    end else begin
      select_valid_r <= group_valid_r;
    end
    select_flags_r  <= select_flags;
    select_offset_r <= select_offset;
    select_bank_r   <= select_bank;
    select_group_r  <= select_group;
  end

  // ==========================================================================
  // BIT SELECT
  // ==========================================================================
  logic [GROUP_FLAGS-1:0][BIT_W:0] flag_values;
  logic [GROUP_FLAGS-1:0][BIT_W:0] flag_sums;
  logic [GROUP_FLAGS-1:0] bit_hit;
  logic [BIT_W-1:0] bit_index;
  logic road_valid_r;
  logic [BANK_W-1:0] road_bank_r;
  logic [INDEX_W-1:0] road_index_r;

  always_comb begin
    for (int position = 0; position < GROUP_FLAGS; position++) begin
      flag_values[position] = (BIT_W + 1)'(select_flags_r[position]);
    end
  end

  eam_road_enc_prefix #(
      .COUNT(GROUP_FLAGS),
      .WIDTH(BIT_W + 1)
  ) u_bit_prefix (
      .i_values(flag_values),
      .o_sums  (flag_sums)
  );

  always_comb begin
    bit_index = '0;
    for (int position = 0; position < GROUP_FLAGS; position++) begin
      bit_hit[position] = select_flags_r[position]
          && flag_sums[position] == {1'b0, select_offset_r} + 1'b1;
      if (bit_hit[position]) begin
        bit_index |= BIT_W'(position);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      road_valid_r <= 1'b0;
    end else begin
      road_valid_r <= select_valid_r;
    end
    road_bank_r  <= select_bank_r;
    road_index_r <= {select_group_r, bit_index};
  end

  // ==========================================================================
  // MASK ADDRESS COPIES
  // ==========================================================================
  // Each copy takes the index only for a road of its own banks and is zero otherwise. Equal
  // copies would be merged by synthesis back into one register driving every bank. Reset
  // clears the copies, which a reset of one edge would otherwise load from the select stage as
  // it stood before the reset.
  logic [COPIES-1:0] copy_load;
  logic [COPIES-1:0][INDEX_W-1:0] mask_index_r;

  always_comb begin
    for (int copy = 0; copy < COPIES; copy++) begin
      copy_load[copy] = select_valid_r && 32'(select_bank_r >> COPY_SHIFT) == copy;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_index_r <= '0;
    end else begin
      for (int copy = 0; copy < COPIES; copy++) begin
        mask_index_r[copy] <= copy_load[copy] ? {select_group_r, bit_index} : '0;
      end
    end
  end

  assign o_valid = road_valid_r;
  assign o_bank = road_bank_r;
  assign o_index = road_index_r;
  assign o_mask_index = mask_index_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  if (BANKS < 2 || (1 << BANK_W) != BANKS || GROUPS < 2 || (1 << GROUP_W) != GROUPS)
  begin : g_size_check
    $error("eam_road_enc_lane: BANKS and PATTERNS_PER_BANK must be powers of two");
  end

  if (COPY_BANKS < 1 || (1 << COPY_SHIFT) != COPY_BANKS) begin : g_copy_size_check
    $error("eam_road_enc_lane: COPY_BANKS must be a power of two");
  end

  // Every level must find exactly one candidate for a rank below the total
  a_bank_found :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) bank_valid_r |-> $onehot(
      bank_first_r
  ));

  a_group_found :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) group_valid_r |-> $onehot(
      group_first
  ));

  a_bit_found :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) select_valid_r |-> $onehot(
      bit_hit
  ));

  // The copy of the chosen bank holds the road's index, and every other copy is zero
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy_check
    a_mask_copy :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) o_mask_index[copy] ==
        (road_valid_r && 32'(road_bank_r >> COPY_SHIFT) == copy ? road_index_r : INDEX_W'(0)));
  end
`endif

endmodule
