// Bound monitor of the road, combination and fitted-track streams inside the top.
module eam_tb_stream_monitor
  import eam_pkg::road_beat_t;
  import eam_pkg::comb_beat_t;
  import eam_pkg::track_beat_t;
#(
    parameter int LANES = 4
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input road_beat_t              i_road,
    input logic                    i_road_valid,
    input logic                    i_road_ready,
    input comb_beat_t  [LANES-1:0] i_comb,
    input track_beat_t [LANES-1:0] i_fitted
);
  import eam_tb_pkg::*;
  import eam_tb_probe_pkg::*;

  localparam int ROADS_PER_BEAT = 2;

  function automatic stream_item comb_item(comb_beat_t beat, int lane);
    stream_item item = new();
    item.slot = int'(beat.comb.slot);
    item.lane = lane;
    item.last = beat.last;
    item.road = int'(beat.comb.road);
    item.index = int'(beat.comb.index);
    item.set = int'(beat.comb.set);
    item.left_out = beat.comb.left_out;
    item.present = beat.comb.present;
    for (int layer = 0; layer < LAYERS; layer++) begin
      item.stub[layer] = int'(beat.comb.stub[layer]);
      item.phi[layer] = int'(beat.comb.coord[layer].phi);
      item.z[layer] = int'(beat.comb.coord[layer].z);
    end
    return item;
  endfunction

  function automatic stream_item track_item(track_beat_t beat, int lane);
    stream_item item = new();
    item.slot = int'(beat.track.slot);
    item.lane = lane;
    item.last = beat.last;
    item.road = int'(beat.track.road);
    item.index = int'(beat.track.index);
    item.set = int'(beat.track.set);
    item.left_out = beat.track.left_out;
    item.present = beat.track.present;
    for (int layer = 0; layer < LAYERS; layer++) begin
      item.stub[layer] = int'(beat.track.stub[layer]);
      item.phi[layer] = 0;
      item.z[layer] = 0;
    end
    for (int k = 0; k < FIT_PARAMS; k++)
    item.param[k] = sign_extend(64'(beat.track.param[k]), FIT_W);
    item.chi2 = longint'(beat.track.chi2);
    item.pass = beat.track.pass;
    item.five_param = beat.track.five_param;
    item.param4 = sign_extend(64'(beat.track.param4), FIT_W);
    return item;
  endfunction

  // ==========================================================================
  // CAPTURE
  // ==========================================================================
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (i_road_valid && i_road_ready) begin
        for (int i = 0; i < ROADS_PER_BEAT; i++) begin
          if (i_road.valid[i]) begin
            automatic stream_item item = new();
            item.slot = int'(i_road.slot);
            item.last = 1'b0;
            item.road = int'(i_road.road[i].id);
            item.matched = i_road.road[i].matched;
            stream_sink::roads.push_back(item);
          end
        end
        if (i_road.last) begin
          automatic stream_item item = new();
          item.slot = int'(i_road.slot);
          item.last = 1'b1;
          stream_sink::roads.push_back(item);
        end
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (i_comb[lane].valid || i_comb[lane].last) begin
          stream_sink::combs.push_back(comb_item(i_comb[lane], lane));
        end
        if (i_fitted[lane].valid || i_fitted[lane].last) begin
          stream_sink::tracks.push_back(track_item(i_fitted[lane], lane));
        end
      end
    end
  end

  // ==========================================================================
  // COMB TIMING
  // ==========================================================================
  // Each side of comb is timed on its own, because the combinations of a cut event can end
  // before its roads do
  longint cycle = 0;
  bit road_active[SLOTS];
  bit comb_active[SLOTS];
  comb_pass_t road_pass[SLOTS];
  comb_pass_t comb_pass[SLOTS];

  function automatic comb_pass_t new_pass(int slot, longint now);
    comb_pass_t pass;
    pass.slot  = slot;
    pass.first = now;
    pass.last  = -1;
    pass.items = 0;
    return pass;
  endfunction

  always @(posedge i_clk) begin
    cycle++;
    if (!i_rst_n) begin
      foreach (road_active[slot]) begin
        road_active[slot] = 0;
        comb_active[slot] = 0;
      end
    end else begin
      // Roads in
      if (i_road_valid && i_road_ready) begin
        automatic int slot = int'(i_road.slot);
        if (!road_active[slot]) road_pass[slot] = new_pass(slot, cycle);
        road_active[slot] = 1;
        road_pass[slot].items += $countones(i_road.valid);
        if (i_road.last) begin
          road_pass[slot].last = cycle;
          comb_timing::roads.push_back(road_pass[slot]);
          road_active[slot] = 0;
        end
      end

      // Combinations and end markers out
      for (int lane = 0; lane < LANES; lane++) begin
        if (i_comb[lane].valid || i_comb[lane].last) begin
          automatic int slot = int'(i_comb[lane].comb.slot);
          if (!comb_active[slot]) comb_pass[slot] = new_pass(slot, cycle);
          comb_active[slot] = 1;
          if (i_comb[lane].valid) comb_pass[slot].items++;
          if (i_comb[lane].last) comb_pass[slot].last = cycle;
        end
      end
      foreach (comb_active[slot]) begin
        if (comb_active[slot] && comb_pass[slot].last == cycle) begin
          comb_timing::combs.push_back(comb_pass[slot]);
          comb_active[slot] = 0;
        end
      end
    end
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  // The reset is read as sampled, so that a hold seen in a reset of one cycle is not checked
  // in the cycle after it
  road_held :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_road_valid && !i_road_ready |=> i_road_valid && $stable(
      i_road
  ))
  else begin
    stream_sink::assertion_failures++;
    $error("road beat changed or dropped before it was taken");
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    comb_last_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_comb[lane].last |-> !i_comb[lane].valid)
    else begin
      stream_sink::assertion_failures++;
      $error("combination end marker on lane %0d carries a combination", lane);
    end
  end

endmodule
