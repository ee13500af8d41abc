// Road encoder count tree of one bank: group counts and running counts over groups.
module eam_road_enc_count
  import eam_pkg::*;
#(
    parameter  int PATTERNS    = 1024,
    localparam int GROUP_FLAGS = 16,
    localparam int GROUPS      = PATTERNS / GROUP_FLAGS,
    localparam int TOTAL_W     = $clog2(PATTERNS + 1)
) (
    input  logic                                  i_clk,
    input  logic [PATTERNS-1:0]                   i_flags,
    output logic [  GROUPS-1:0][ROAD_COUNT_W-1:0] o_group_sums,  // saturated, inclusive
    output logic [ TOTAL_W-1:0]                   o_total
);

  localparam int BLOCK_GROUPS = GROUPS < 8 ? GROUPS : 8;
  localparam int BLOCKS = GROUPS / BLOCK_GROUPS;
  localparam int GROUP_COUNT_W = $clog2(GROUP_FLAGS + 1);
  localparam int BLOCK_COUNT_W = $clog2(BLOCK_GROUPS * GROUP_FLAGS + 1);
  localparam int SUM_MAX = (1 << ROAD_COUNT_W) - 1;

  // ==========================================================================
  // GROUP COUNTS
  // ==========================================================================
  logic [GROUPS-1:0][GROUP_COUNT_W-1:0] group_count_r;

  always_ff @(posedge i_clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      group_count_r[group] <= GROUP_COUNT_W'($countones(i_flags[group*GROUP_FLAGS+:GROUP_FLAGS]));
    end
  end

  // ==========================================================================
  // RUNNING COUNTS WITHIN BLOCKS
  // ==========================================================================
  logic [BLOCKS-1:0][BLOCK_GROUPS-1:0][BLOCK_COUNT_W-1:0] block_values;
  logic [BLOCKS-1:0][BLOCK_GROUPS-1:0][BLOCK_COUNT_W-1:0] block_sums;
  logic [BLOCKS-1:0][BLOCK_GROUPS-1:0][BLOCK_COUNT_W-1:0] block_sums_r;

  for (genvar block = 0; block < BLOCKS; block++) begin : g_block
    for (genvar group = 0; group < BLOCK_GROUPS; group++) begin : g_group
      assign block_values[block][group] = BLOCK_COUNT_W'(group_count_r[block*BLOCK_GROUPS+group]);
    end

    eam_road_enc_prefix #(
        .COUNT(BLOCK_GROUPS),
        .WIDTH(BLOCK_COUNT_W)
    ) u_prefix (
        .i_values(block_values[block]),
        .o_sums  (block_sums[block])
    );
  end

  always_ff @(posedge i_clk) begin
    block_sums_r <= block_sums;
  end

  // ==========================================================================
  // RUNNING COUNTS WITHIN THE BANK
  // ==========================================================================
  logic [BLOCKS-1:0][TOTAL_W-1:0] block_totals;
  logic [BLOCKS-1:0][TOTAL_W-1:0] block_ends;
  logic [BLOCKS-1:0][TOTAL_W-1:0] block_ends_r;

  always_comb begin
    for (int block = 0; block < BLOCKS; block++) begin
      block_totals[block] = TOTAL_W'(block_sums_r[block][BLOCK_GROUPS-1]);
    end
  end

  eam_road_enc_prefix #(
      .COUNT(BLOCKS),
      .WIDTH(TOTAL_W)
  ) u_block_prefix (
      .i_values(block_totals),
      .o_sums  (block_ends)
  );

  always_ff @(posedge i_clk) begin
    block_ends_r <= block_ends;
  end

  // ==========================================================================
  // GROUP SUMS
  // ==========================================================================
  // The block ends are a cycle behind the block sums they are added to. Both come from flags
  // that hold for the whole event, and the lanes read the group sums a cycle after the bank
  // sums. The last group of each block but the last takes the block end, which needs no add.
  logic [GROUPS-1:0][ROAD_COUNT_W-1:0] group_sums;
  logic [GROUPS-1:0][ROAD_COUNT_W-1:0] group_sums_r;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      automatic int block = group / BLOCK_GROUPS;
      automatic logic [TOTAL_W-1:0] base = block > 0 ? block_ends_r[block-1] : '0;
      automatic logic [TOTAL_W-1:0] sum = base + TOTAL_W'(block_sums_r[block][group%BLOCK_GROUPS]);
      if (group % BLOCK_GROUPS == BLOCK_GROUPS - 1 && block < BLOCKS - 1) begin
        sum = block_ends_r[block];
      end
      group_sums[group] = 32'(sum) > SUM_MAX ? ROAD_COUNT_W'(SUM_MAX) : ROAD_COUNT_W'(sum);
    end
  end

  always_ff @(posedge i_clk) begin
    group_sums_r <= group_sums;
  end

  assign o_group_sums = group_sums_r;
  assign o_total = block_ends_r[BLOCKS-1];

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  if (GROUPS < 2 || GROUPS * GROUP_FLAGS != PATTERNS || BLOCKS * BLOCK_GROUPS != GROUPS)
  begin : g_size_check
    $error("eam_road_enc_count: PATTERNS must be a power of two of at least 32");
  end

  // Three cycles after the flags settle, the tree holds their count, and a cycle later the
  // last group sum holds it too
  a_total :
  assert property (@(posedge i_clk) $stable(
      i_flags
  ) [* 4] |-> o_total == TOTAL_W'($countones(
      i_flags
  )));

  a_group_total :
  assert property (@(posedge i_clk) $stable(
      i_flags
  ) [* 5] |-> 32'(o_group_sums[GROUPS-1]) == ($countones(
      i_flags
  ) > SUM_MAX ? SUM_MAX : $countones(
      i_flags
  )));
`endif

endmodule
