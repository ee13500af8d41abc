// Deal of granted roads to the lanes, in road order and matched by size, with the event ends.
module eam_comb_deal
  import eam_pkg::*;
  import eam_comb_pkg::*;
#(
    parameter int LANES = 4
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    // Granted-road queue head
    input  logic       [       DISPATCH-1:0]                i_head_valid,
    input  road_desc_t [       DISPATCH-1:0]                i_head,
    output logic       [     DISPATCH_W-1:0]                o_pop,
    output logic                                            o_skip,
    output logic       [         SLOT_W-1:0]                o_skip_slot,
    input  logic       [          SLOTS-1:0]                i_abort,
    // Lanes
    input  logic       [          LANES-1:0]                i_lane_ready,
    input  logic       [          LANES-1:0][PENDING_W-1:0] i_lane_pending,
    output logic       [          LANES-1:0]                o_lane_push,
    output lane_road_t [          LANES-1:0]                o_lane_road,
    // Event end queue
    input  logic       [$clog2(END_DEPTH):0]                i_end_free,
    output logic                                            o_end_write,
    output end_entry_t                                      o_end_entry
);

  localparam int RANK_W = $clog2(LANES + 1);

  // ==========================================================================
  // LANE RANKS
  // ==========================================================================
  // Lanes are ranked by the combinations they still have to issue, the lower lane first on a
  // tie, and only ready lanes count
  logic [LANES-1:0][LANES-1:0] lane_before;  // [other][lane]: other ranks ahead of lane
  logic [LANES-1:0][RANK_W-1:0] lane_rank;
  logic [RANK_W-1:0] ready_count;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int other = 0; other < LANES; other++) begin
        if (other < lane) begin
          lane_before[other][lane] = i_lane_pending[other] <= i_lane_pending[lane];
        end else begin
          lane_before[other][lane] = i_lane_pending[other] < i_lane_pending[lane];
        end
      end
    end
  end

  always_comb begin
    ready_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      ready_count += RANK_W'(i_lane_ready[lane]);
      lane_rank[lane] = '0;
      for (int other = 0; other < LANES; other++) begin
        lane_rank[lane] += RANK_W'(i_lane_ready[other] && lane_before[other][lane]);
      end
    end
  end

  // ==========================================================================
  // TAKE
  // ==========================================================================
  // The heads taken in one cycle belong to one event, because an event end is the last head
  // taken. A road of an aborted slot is dropped and needs no lane.
  logic aborted;
  logic [DISPATCH-1:0] take;
  logic [DISPATCH-1:0] road_take;
  logic [DISPATCH-1:0] end_take;

  assign aborted = i_abort[i_head[0].slot];

  always_comb begin
    logic ahead;
    ahead = 1'b1;
    for (int k = 0; k < DISPATCH; k++) begin
      logic need_lane;
      need_lane = i_head[k].has_road && !aborted;
      ahead = ahead && i_head_valid[k] && (!need_lane || RANK_W'(k) < ready_count)
          && (!i_head[k].last || i_end_free != '0);
      take[k] = ahead;
      road_take[k] = ahead && need_lane;
      end_take[k] = ahead && i_head[k].last;
      ahead = ahead && !i_head[k].last;
    end
  end

  always_comb begin
    o_pop = '0;
    for (int k = 0; k < DISPATCH; k++) begin
      o_pop += DISPATCH_W'(take[k]);
    end
  end

  // The queue skips the stored roads of an aborted event. No skip is asked in the cycle that
  // takes the event's end, because the queue would find no end left and skip to its write side.
  assign o_skip = i_head_valid[0] && aborted && !i_head[0].last && end_take == '0;
  assign o_skip_slot = i_head[0].slot;

  // ==========================================================================
  // ROAD RANKS
  // ==========================================================================
  // The roads of a cycle are ranked by their grants, the largest first and the earlier road
  // first on a tie, so that the largest road meets the lightest lane. Giving the first road
  // the lightest lane put every heavy road that follows a single one on the same lane.
  logic [DISPATCH-1:0][DISPATCH-1:0] road_before;  // [other][road]
  logic [DISPATCH-1:0][  RANK_W-1:0] road_rank;

  always_comb begin
    for (int k = 0; k < DISPATCH; k++) begin
      for (int other = 0; other < DISPATCH; other++) begin
        if (other < k) begin
          road_before[other][k] = i_head[other].combs >= i_head[k].combs;
        end else begin
          road_before[other][k] = i_head[other].combs > i_head[k].combs;
        end
      end
    end
  end

  always_comb begin
    for (int k = 0; k < DISPATCH; k++) begin
      road_rank[k] = '0;
      for (int other = 0; other < DISPATCH; other++) begin
        road_rank[k] += RANK_W'(road_take[other] && road_before[other][k]);
      end
    end
  end

  // ==========================================================================
  // LANE PUSHES
  // ==========================================================================
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_lane_push[lane] = 1'b0;
      o_lane_road[lane] = '0;
      for (int k = 0; k < LANES && k < DISPATCH; k++) begin
        if (road_take[k] && i_lane_ready[lane] && road_rank[k] == lane_rank[lane]) begin
          o_lane_push[lane] = 1'b1;
          o_lane_road[lane].slot = i_head[k].slot;
          o_lane_road[lane].road = i_head[k].road;
          o_lane_road[lane].combs = i_head[k].combs;
          o_lane_road[lane].first = i_head[k].first;
          o_lane_road[lane].layer = i_head[k].layer;
        end
      end
    end
  end

  // ==========================================================================
  // EVENT END
  // ==========================================================================
  // The end is written in the cycle of the event's last dealt road, behind it. Its indices are
  // formed for every head from the queue's registers, ahead of the take.
  end_entry_t [DISPATCH-1:0] head_end;

  always_comb begin
    for (int k = 0; k < DISPATCH; k++) begin
      head_end[k] = '0;
      head_end[k].slot = i_head[k].slot;
      head_end[k].stop = i_head[k].first + INDEX_W'(i_head[k].combs);
      head_end[k].next = (head_end[k].stop + INDEX_W'(LANES - 1)) & ~INDEX_W'(LANES - 1);
      head_end[k].road_comb_cap = i_head[k].road_comb_cap;
      head_end[k].comb_cap = i_head[k].comb_cap;
    end
  end

  always_comb begin
    o_end_write = 1'b0;
    o_end_entry = '0;
    for (int k = 0; k < DISPATCH; k++) begin
      if (end_take[k]) begin
        o_end_write = 1'b1;
        o_end_entry = head_end[k];
      end
    end
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  if (LANES > DISPATCH || LANES > MAX_LANES) begin : g_lanes_check
    $error("%0d lanes, more than the deal serves", LANES);
  end

`ifndef SYNTHESIS
  // First index of the event after the last end written
  logic [INDEX_W-1:0] ended_next_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ended_next_r <= '0;
    end else if (o_end_write) begin
      ended_next_r <= o_end_entry.next;
    end
  end

  a_end_room :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) o_end_write |-> i_end_free != '0)
  else $error("event end queue overflow");

  a_one_end :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) $onehot0(end_take))
  else $error("two event ends taken in one cycle");

  a_road_granted :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) road_take[0] |-> i_head[0].combs != '0)
  else $error("road dealt with no combinations");

  for (genvar k = 0; k < DISPATCH; k++) begin : g_assert_pop
    a_pop_valid :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) o_pop > DISPATCH_W'(k) |-> i_head_valid[k])
    else $error("deal popped past the queue head");

    // A road below the last end's next index belongs to an ended event
    a_road_after_end :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) road_take[k] |-> !(i_head[k].first - ended_next_r >= INDEX_W'(1 << (INDEX_W - 1))))
    else $error("road %0d dealt behind its event's end", k);

    a_end_after_roads :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) end_take[k] |-> take == DISPATCH'((1 << (k + 1)) - 1))
    else $error("event end %0d taken ahead of a head before it or with one after it", k);
  end

  for (genvar k = 1; k < DISPATCH; k++) begin : g_assert_head
    a_take_in_order :
    assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) take[k] |-> take[k-1])
    else $error("head %0d taken before the one ahead of it", k);

    a_one_event :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) take[k] |-> i_head[k].slot == i_head[0].slot && !i_head[k-1].last)
    else $error("heads of two events taken in one cycle");

    a_roads_follow :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) road_take[k] |-> i_head[k].first == i_head[k-1].first + INDEX_W'(i_head[k-1].combs))
    else $error("road %0d does not follow the one ahead of it", k);
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_assert_lane
    a_push_ready :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) o_lane_push[lane] |-> i_lane_ready[lane])
    else $error("push to lane %0d while full", lane);

    // Larger roads go to ready lanes with fewer combinations to issue
    for (genvar other = 0; other < LANES; other++) begin : g_other
      if (other != lane) begin : g_pair
        a_size_order :
        assert property (@(posedge i_clk) disable iff (!$sampled(
            i_rst_n
        )) o_lane_push[lane] && o_lane_push[other] && o_lane_road[lane].combs >
            o_lane_road[other].combs |-> i_lane_pending[lane] <= i_lane_pending[other])
        else $error("lane %0d took the larger road with more to issue than lane %0d", lane, other);

        a_lightest_taken :
        assert property (@(posedge i_clk) disable iff (!$sampled(
            i_rst_n
        )) o_lane_push[lane] && i_lane_ready[other] &&
            !o_lane_push[other] |-> i_lane_pending[lane] <= i_lane_pending[other])
        else $error("lane %0d passed over for lane %0d with more to issue", other, lane);
      end
    end
  end

  a_pushes_match :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) $countones(
      o_lane_push
  ) == $countones(
      road_take
  ))
  else $error("dealt roads and lane pushes differ");
`endif

endmodule
