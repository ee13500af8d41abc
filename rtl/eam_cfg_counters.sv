// Error, event and high-water counters with the first stage of their read mux.
module eam_cfg_counters
  import eam_pkg::*;
#(
    parameter int LANES = 4
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  layer_strobes_t [     LAYERS-1:0]       i_layer_strobe,
    input  logic           [ EV_STROBES-1:0]       i_event_strobe,
    input  logic           [ REFUSALS_W-1:0]       i_refused_count,
    input  logic           [  HWM_COUNT-1:0][15:0] i_hwm,
    input  logic                                   i_not_scanned,
    input  logic           [      LANES-1:0]       i_veto,
    input  logic                                   i_clear,
    input  logic                                   i_rd_valid,
    input  logic           [AXIL_ADDR_W-1:0]       i_rd_addr,
    output logic           [AXIL_DATA_W-1:0]       o_rd_data
);

  localparam int COUNT_W = 32;
  localparam int HWM_W = 16;
  localparam int GROUP_LSB = 7;  // 0x80 bytes per layer block
  localparam int GROUP_W = AXIL_ADDR_W - GROUP_LSB;
  localparam int INDEX_W = GROUP_LSB - 2;
  localparam int VETO_COUNT_W = $clog2(LANES + 1);
  localparam logic [GROUP_W-1:0] FIRST_LAYER_GROUP = REG_LAYER_COUNTERS[AXIL_ADDR_W-1:GROUP_LSB];
  localparam logic [GROUP_W-1:0] EVENT_GROUP = REG_EVENT_COUNTERS[AXIL_ADDR_W-1:GROUP_LSB];

  typedef logic [COUNT_W-1:0] count_t;

  // ==========================================================================
  // INPUT REGISTERS
  // ==========================================================================
  // Strobes and the clear are registered together, so a clear still drops
  // exactly the strobes of its own cycle.
  layer_strobes_t [LAYERS-1:0] layer_strobe_r;
  logic [EV_STROBES-1:0] event_strobe_r;
  logic [REFUSALS_W-1:0] refused_count_r;
  logic [HWM_COUNT-1:0][HWM_W-1:0] hwm_r;
  logic not_scanned_r;
  logic [LANES-1:0] veto_r;
  logic clear_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      layer_strobe_r <= '0;
      event_strobe_r <= '0;
      refused_count_r <= '0;
      hwm_r <= '0;
      not_scanned_r <= 1'b0;
      veto_r <= '0;
      clear_r <= 1'b0;
    end else begin
      layer_strobe_r <= i_layer_strobe;
      event_strobe_r <= i_event_strobe;
      refused_count_r <= i_refused_count;
      hwm_r <= i_hwm;
      not_scanned_r <= i_not_scanned;
      veto_r <= i_veto;
      clear_r <= i_clear;
    end
  end

  // ==========================================================================
  // COUNTERS
  // ==========================================================================
  count_t [LAYERS-1:0][CLS_COUNT_USED-1:0] layer_count_r;
  count_t [LAYERS-1:0][CLS_COUNT_USED-1:0] layer_count_nxt;
  count_t [EV_STROBES-1:0] event_count_r;
  count_t [EV_STROBES-1:0] event_count_nxt;
  logic [HWM_COUNT-1:0][HWM_W-1:0] hwm_count_r;
  logic [HWM_COUNT-1:0][HWM_W-1:0] hwm_count_nxt;
  count_t not_scanned_count_r;
  count_t not_scanned_count_nxt;
  count_t veto_count_r;
  count_t veto_count_nxt;
  logic [VETO_COUNT_W-1:0] vetoes;
  logic [COUNT_W:0] veto_sum;
  logic [COUNT_W:0] refused_sum;
  logic [COUNT_W:0] not_scanned_sum;

  // Zero on a clear, else the sum saturated on its carry
  function automatic count_t saturated(input logic [COUNT_W:0] sum, input logic clear);
    if (clear) return '0;
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  // Refused IDs come as a count of the cycle, not as a strobe
  logic unused_refused_strobe;
  assign unused_refused_strobe = event_strobe_r[EV_REFUSED];

  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      for (int cls = 0; cls < CLS_COUNT_USED; cls++) begin
        layer_count_nxt[layer][cls] = layer_count_r[layer][cls];
        if (clear_r) begin
          layer_count_nxt[layer][cls] = '0;
        end else if (layer_strobe_r[layer][cls] && !(&layer_count_r[layer][cls])) begin
          layer_count_nxt[layer][cls] = layer_count_r[layer][cls] + 1'b1;
        end
      end
    end

    for (int entry = 0; entry < EV_STROBES; entry++) begin
      event_count_nxt[entry] = event_count_r[entry];
      if (clear_r) begin
        event_count_nxt[entry] = '0;
      end else if (entry != EV_REFUSED && event_strobe_r[entry] && !(&event_count_r[entry])) begin
        event_count_nxt[entry] = event_count_r[entry] + 1'b1;
      end
    end

    refused_sum = {1'b0, event_count_r[EV_REFUSED]} + (COUNT_W + 1)'(refused_count_r);
    event_count_nxt[EV_REFUSED] = saturated(refused_sum, clear_r);

    for (int mark = 0; mark < HWM_COUNT; mark++) begin
      hwm_count_nxt[mark] = hwm_count_r[mark];
      if (clear_r) begin
        hwm_count_nxt[mark] = '0;
      end else if (hwm_r[mark] > hwm_count_r[mark]) begin
        hwm_count_nxt[mark] = hwm_r[mark];
      end
    end

    not_scanned_sum = {1'b0, not_scanned_count_r} + (COUNT_W + 1)'(not_scanned_r);
    not_scanned_count_nxt = saturated(not_scanned_sum, clear_r);

    // Up to one veto per lane and cycle, so the count saturates on the carry of the sum
    vetoes = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      vetoes = vetoes + VETO_COUNT_W'(veto_r[lane]);
    end
    veto_sum = {1'b0, veto_count_r} + (COUNT_W + 1)'(vetoes);
    veto_count_nxt = saturated(veto_sum, clear_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      layer_count_r <= '0;
      event_count_r <= '0;
      hwm_count_r <= '0;
      not_scanned_count_r <= '0;
      veto_count_r <= '0;
    end else begin
      layer_count_r <= layer_count_nxt;
      event_count_r <= event_count_nxt;
      hwm_count_r <= hwm_count_nxt;
      not_scanned_count_r <= not_scanned_count_nxt;
      veto_count_r <= veto_count_nxt;
    end
  end

  // ==========================================================================
  // READ MUX
  // ==========================================================================
  logic [GROUP_W-1:0] group;
  logic [INDEX_W-1:0] read_index;
  logic [LAYERS-1:0][COUNT_W-1:0] layer_word;
  logic [COUNT_W-1:0] event_word;

  // Byte offsets within a word are ignored
  logic unused_offset;
  assign unused_offset = ^i_rd_addr[1:0];
  assign group = i_rd_addr[AXIL_ADDR_W-1:GROUP_LSB];
  assign read_index = i_rd_addr[GROUP_LSB-1:2];

  // First stage: the class within every layer block, and the event index
  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      layer_word[layer] = '0;
      for (int cls = 0; cls < CLS_COUNT_USED; cls++) begin
        if (read_index == INDEX_W'(cls)) begin
          layer_word[layer] = layer_count_r[layer][cls];
        end
      end
    end

    event_word = '0;
    for (int entry = 0; entry < EV_STROBES; entry++) begin
      if (read_index == INDEX_W'(entry)) begin
        event_word = event_count_r[entry];
      end
    end
    for (int mark = 0; mark < HWM_COUNT; mark++) begin
      if (read_index == INDEX_W'(EV_STROBES + mark)) begin
        event_word = COUNT_W'(hwm_count_r[mark]);
      end
    end
    if (read_index == INDEX_W'(EV_NOT_SCANNED)) begin
      event_word = not_scanned_count_r;
    end
    if (read_index == INDEX_W'(EV_VETOED)) begin
      event_word = veto_count_r;
    end
  end

  logic [LAYERS-1:0][COUNT_W-1:0] layer_word_r;
  logic [COUNT_W-1:0] event_word_r;
  logic [GROUP_W-1:0] group_r;

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      layer_word_r <= layer_word;
      event_word_r <= event_word;
      group_r <= group;
    end
  end

  // Second stage: the block
  always_comb begin
    o_rd_data = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (group_r == FIRST_LAYER_GROUP + GROUP_W'(layer)) begin
        o_rd_data = layer_word_r[layer];
      end
    end
    if (group_r == EVENT_GROUP) begin
      o_rd_data = event_word_r;
    end
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // Armed one cycle after reset, so no attempt starts on the reset edge
  logic check_armed_r;
  always_ff @(posedge i_clk) check_armed_r <= i_rst_n;

  a_clear_zeroes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r)
      clear_r |=> layer_count_r == '0 && event_count_r == '0 && hwm_count_r == '0
      && not_scanned_count_r == '0 && veto_count_r == '0);

  a_veto_count_grows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r)
      !clear_r |=> veto_count_r >= $past(
      veto_count_r
  ));

  for (genvar entry = 0; entry < EV_STROBES; entry++) begin : g_event_checks
    a_no_decrease :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r)
        !clear_r |=> event_count_r[entry] >= $past(
        event_count_r[entry]
    ));

    a_saturated_stays :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r)
        !clear_r && (&event_count_r[entry]) |=> &event_count_r[entry]);
  end

  for (genvar mark = 0; mark < HWM_COUNT; mark++) begin : g_mark_checks
    a_mark_holds_max :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r)
        !clear_r |=> hwm_count_r[mark] >= $past(
        hwm_r[mark]
    ));
  end
`endif

endmodule
