// Bound monitor of one end of the road stream, at the encoder's output or comb's input.
module eam_tb_road_side_monitor
  import eam_pkg::road_beat_t;
#(
    parameter bit COMB_SIDE = 0
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input road_beat_t i_road,
    input logic       i_valid,
    input logic       i_ready
);
  import eam_tb_pkg::stream_sink;
  import eam_tb_probe_pkg::*;

  longint cycle = 0;

  always @(posedge i_clk) begin
    cycle++;
    if (COMB_SIDE) road_stall::comb_ready_now = i_ready;
    if (i_rst_n && road_stall::recording) begin
      if (i_valid && i_ready && int'(i_road.slot) == road_stall::slot) begin
        for (int i = 0; i < $bits(i_road.valid); i++) begin
          if (i_road.valid[i]) begin
            if (COMB_SIDE) road_stall::taken.push_back(int'(i_road.road[i].id));
            else road_stall::sent.push_back(int'(i_road.road[i].id));
          end
        end
        if (i_road.last) begin
          if (COMB_SIDE) begin
            road_stall::taken_last = 1;
            road_stall::taken_last_count++;
          end else begin
            road_stall::sent_last = 1;
            road_stall::sent_last_count++;
            road_stall::sent_last_cycle = cycle;
          end
        end
      end
      if (road_stall::holding) begin
        if (COMB_SIDE && i_valid && i_ready) road_stall::comb_took++;
        if (!COMB_SIDE && i_ready) road_stall::enc_ready_high++;
        if (!COMB_SIDE && !i_valid) road_stall::enc_valid_low++;
      end
    end
  end

  // The encoder keeps its beat through a hold. The reset is read as sampled at the edge, so
  // that a hold seen in a reset of one cycle is not checked in the cycle after it.
  if (!COMB_SIDE) begin : g_encoder
    road_kept :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) i_valid && !i_ready |=> i_valid && $stable(
        i_road
    ))
    else begin
      stream_sink::assertion_failures++;
      $error("road beat changed or dropped at the encoder output before it was taken");
    end
  end

endmodule
