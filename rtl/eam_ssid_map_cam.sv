// Duplicate-stub CAM of one layer: accepted stub words of the current event in flops.
module eam_ssid_map_cam
  import eam_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_lookup,       // stub at the compare stage
    input  stub_word_t i_lookup_word,
    input  logic       i_decide,       // stub at the decision stage
    input  stub_word_t i_decide_word,
    input  logic       i_write,        // the decided stub is accepted
    input  logic       i_clear,        // START at the decision stage
    output logic       o_hit           // decided stub was accepted before
);

  localparam int ENTRIES = MAX_STUBS;
  localparam int GROUP_ENTRIES = 16;
  localparam int GROUPS = ENTRIES / GROUP_ENTRIES;
  localparam int COUNT_W = STUB_IDX_W + 1;

  // ==========================================================================
  // ENTRIES
  // ==========================================================================
  stub_word_t [ENTRIES-1:0] entry_r;
  logic [ENTRIES-1:0] valid_r;
  logic [COUNT_W-1:0] count_r;

  always_ff @(posedge i_clk) begin
    if (i_write && !count_r[COUNT_W-1]) begin
      entry_r[count_r[STUB_IDX_W-1:0]] <= i_decide_word;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r <= '0;
      count_r <= '0;
    end else if (i_write && !count_r[COUNT_W-1]) begin
      valid_r[count_r[STUB_IDX_W-1:0]] <= 1'b1;
      count_r <= count_r + 1'b1;
    end
  end

  // ==========================================================================
  // COMPARE
  // ==========================================================================
  // The compare is split over two cycles. The stub one stage ahead is not in the
  // entries yet, so it is compared directly and counts only if it is accepted.
  logic [ENTRIES-1:0] match;
  logic [GROUPS-1:0] group_hit_r;
  logic ahead_equal_r;
  logic ahead_written_r;

  always_comb begin
    for (int index = 0; index < ENTRIES; index++) begin
      match[index] = valid_r[index] && entry_r[index] == i_lookup_word;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_hit_r <= '0;
      ahead_equal_r <= 1'b0;
      ahead_written_r <= 1'b0;
    end else begin
      for (int group = 0; group < GROUPS; group++) begin
        group_hit_r[group] <= i_lookup && !i_clear && |match[group*GROUP_ENTRIES+:GROUP_ENTRIES];
      end
      ahead_equal_r   <= i_lookup && i_decide && i_lookup_word == i_decide_word;
      ahead_written_r <= i_write;
    end
  end

  assign o_hit = |group_hit_r || (ahead_equal_r && ahead_written_r);

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_write |-> !count_r[COUNT_W-1])
  else $error("duplicate CAM written past %0d entries", ENTRIES);

  a_write_decided :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_write |-> i_decide && !i_clear);

  a_no_hit_written :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_write |-> !o_hit);
`endif

endmodule
