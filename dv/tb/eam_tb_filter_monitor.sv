// Bound monitor of a fine filter, pairing each combination with the veto it gets.
module eam_tb_filter_monitor
  import eam_pkg::comb_beat_t;
  import eam_pkg::FILTER_LATENCY;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input comb_beat_t i_comb,
    input logic       i_veto
);
  import eam_tb_pkg::*;

  comb_beat_t pipe[FILTER_LATENCY];

  // The veto of a combination comes FILTER_LATENCY cycles after it, and nothing crosses reset
  comb_beat_t oldest;

  always @(posedge i_clk) begin
    oldest = pipe[FILTER_LATENCY-1];
    if (!i_rst_n) begin
      foreach (pipe[i]) pipe[i] = '0;
    end else begin
      if (oldest.valid) begin
        automatic stream_item item = new();
        item.slot = int'(oldest.comb.slot);
        item.road = int'(oldest.comb.road);
        item.index = int'(oldest.comb.index);
        item.set = int'(oldest.comb.set);
        item.left_out = oldest.comb.left_out;
        item.present = oldest.comb.present;
        for (int layer = 0; layer < LAYERS; layer++)
        item.stub[layer] = int'(oldest.comb.stub[layer]);
        item.veto = i_veto;
        stream_sink::verdicts.push_back(item);
      end else if (i_veto) begin
        stream_sink::assertion_failures++;
        $error("veto %0d cycles after no combination", FILTER_LATENCY);
      end
      for (int i = FILTER_LATENCY - 1; i > 0; i--) pipe[i] = pipe[i-1];
      pipe[0] = i_comb;
    end
  end

endmodule
