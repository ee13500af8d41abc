// Merge of the lanes' windows into groups of combinations for the fitters, in event order.
module eam_comb_merge
  import eam_pkg::*;
  import eam_comb_pkg::*;
#(
    parameter int LANES = 4,
    parameter int COMB_CAP = 512
) (
    input  logic                                                 i_clk,
    input  logic                                                 i_rst_n,
    // Event end queue
    input  logic                                                 i_end_valid,
    input  end_entry_t                                           i_end,
    output logic                                                 o_end_pop,
    input  logic          [SLOTS-1:0]                            i_abort,
    // Lane windows, by lane and position
    output logic          [LANES-1:0][INDEX_W-$clog2(LANES)-1:0] o_group,       // by lane
    output logic          [LANES-1:0][ $clog2(WINDOW_DEPTH)-1:0] o_read_row,    // by lane
    input  logic          [LANES-1:0][                LANES-1:0] i_row_valid,
    input  slot_t         [LANES-1:0][                LANES-1:0] i_row_slot,
    output logic                                                 o_row_take,
    input  comb_t         [LANES-1:0][                LANES-1:0] i_take_comb,
    input  logic          [LANES-1:0][                SLOTS-1:0] i_busy,
    input  logic          [LANES-1:0]                            i_push,        // roads dealt
    // Fitters and the event manager
    output comb_beat_t    [LANES-1:0]                            o_comb,
    input  logic                                                 i_comb_ready,
    output stage_report_t                                        o_report,
    output logic          [     15:0]                            o_hwm_combs
);

  localparam int GROUP_BITS = $clog2(LANES);
  localparam int GROUP_W = INDEX_W - GROUP_BITS;
  localparam int SENT_W = $clog2(LANES + 1);
  localparam int ROW_W = $clog2(WINDOW_DEPTH);

  if (LANES < 2 || (LANES & (LANES - 1)) != 0) begin : g_lanes_check
    $error("eam_comb_merge: LANES must be a power of two");
  end

  // ==========================================================================
  // CURRENT GROUP
  // ==========================================================================
  // Group k holds the combinations of running index k * LANES to k * LANES + LANES - 1, and
  // combination g goes to fitter g mod LANES. The group after the current one is kept in a
  // register of its own, to keep the adder off the compare with the event end.
  logic [GROUP_W-1:0] group_r;
  logic [GROUP_W-1:0] group_nxt;
  logic [GROUP_W-1:0] group_after_r;
  logic [LANES-1:0][GROUP_W-1:0] lane_group_r;
  logic [LANES-1:0][ROW_W-1:0] lane_read_row_r;

  assign o_group = lane_group_r;
  assign o_read_row = lane_read_row_r;

  // ==========================================================================
  // ROW AT THE CURRENT GROUP
  // ==========================================================================
  logic  [LANES-1:0] shown;
  slot_t [LANES-1:0] shown_slot;
  logic  [SLOTS-1:0] shown_slots;

  always_comb begin
    shown = '0;
    shown_slot = '0;
    shown_slots = '0;
    for (int position = 0; position < LANES; position++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (i_row_valid[lane][position]) begin
          shown[position] = 1'b1;
          shown_slot[position] |= i_row_slot[lane][position];
        end
      end
      if (shown[position]) begin
        shown_slots[shown_slot[position]] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // DECISION
  // ==========================================================================
  // Without the event's end at the head every position of the group is due. With it, the group
  // before the next event's first holds the positions below the stop index, and the next
  // event's first group means that the event is done. An aborted event sends nothing, and its
  // marker waits until no lane holds any of its work.
  logic end_here;
  logic end_last_group;
  logic end_aborted;
  logic [GROUP_BITS-1:0] stop_position;
  logic [LANES-1:0] due;
  logic complete;
  logic shown_aborted;
  logic slot_idle;
  logic group_send;
  logic end_send;

  assign stop_position = i_end.stop[GROUP_BITS-1:0];
  assign end_here = i_end_valid && group_r == i_end.next[INDEX_W-1:GROUP_BITS];
  assign end_last_group = i_end_valid && group_after_r == i_end.next[INDEX_W-1:GROUP_BITS]
      && stop_position != '0;
  assign end_aborted = i_end_valid && i_abort[i_end.slot];
  assign shown_aborted = (shown_slots & i_abort) != '0;

  always_comb begin
    due = '1;
    if (end_last_group) begin
      for (int position = 0; position < LANES; position++) begin
        due[position] = GROUP_BITS'(position) < stop_position;
      end
    end
  end

  assign complete = (shown & due) == due;

  always_comb begin
    slot_idle = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_busy[lane][i_end.slot]) begin
        slot_idle = 1'b0;
      end
    end
  end

  assign group_send = i_comb_ready && complete && !end_here && !end_aborted && !shown_aborted;
  assign end_send   = i_comb_ready && (end_aborted ? slot_idle : end_here);

  assign o_row_take = group_send;
  assign o_end_pop  = end_send;

  always_comb begin
    group_nxt = group_r;
    if (end_send) begin
      group_nxt = i_end.next[INDEX_W-1:GROUP_BITS];
    end else if (group_send) begin
      group_nxt = group_after_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_r <= '0;
      group_after_r <= GROUP_W'(1);
    end else begin
      group_r <= group_nxt;
      if (end_send) begin
        group_after_r <= i_end.next[INDEX_W-1:GROUP_BITS] + 1'b1;
      end else if (group_send) begin
        group_after_r <= group_after_r + 1'b1;
      end
    end
  end

  // Each lane reads a copy of its own, so that no register drives the windows of every lane. A
  // copy follows the group while its lane is busy or takes a road, and is zero otherwise, so that
  // synthesis cannot join the copies. A lane reads its copy only while it holds work, which its
  // busy bits cover.
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (!i_rst_n) begin
        lane_group_r[lane] <= '0;
      end else if (i_busy[lane] != '0 || i_push[lane]) begin
        lane_group_r[lane] <= group_nxt;
      end else begin
        lane_group_r[lane] <= '0;
      end
    end
  end

  // The window RAMs of a lane take their read row from a further copy, so that their address
  // pins do not load the register that selects the shown row. It holds its value while the lane
  // is idle, where the copy above is zero, so the two stay apart.
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (!i_rst_n) begin
        lane_read_row_r[lane] <= '0;
      end else if (i_busy[lane] != '0 || i_push[lane]) begin
        lane_read_row_r[lane] <= group_nxt[ROW_W-1:0];
      end
    end
  end

  // ==========================================================================
  // READ
  // ==========================================================================
  // The lanes read the taken row from their RAMs in the cycle of the decision, and the data
  // comes in the next. The lanes that showed each position are kept for the selection, and the
  // event end waits beside it.
  logic [LANES-1:0][LANES-1:0] take_lanes_r;  // by position and lane
  logic [LANES-1:0] take_valid_r;
  logic [SLOTS-1:0] take_slots_r;  // slot of the group, one bit
  logic take_r;
  logic take_dropped;
  logic marker_r;
  logic [SLOT_W-1:0] marker_slot_r;
  logic [SLOT_W-1:0] report_slot_r;
  logic [STATUS_W-1:0] report_status_r;
  logic [COMB_COUNT_W-1:0] count_r;  // combinations sent of the event

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_lanes_r <= '0;
      take_valid_r <= '0;
      take_slots_r <= '0;
      take_r <= 1'b0;
      marker_r <= 1'b0;
    end else begin
      for (int position = 0; position < LANES; position++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          take_lanes_r[position][lane] <= group_send && i_row_valid[lane][position];
        end
      end
      take_valid_r <= group_send ? due : '0;
      take_slots_r <= group_send ? shown_slots : '0;
      take_r <= group_send;
      marker_r <= end_send;
    end
  end

  // The abort comes from a register, so a group can be decided in the abort's first cycle. It
  // is dropped here, a cycle later, and is not counted.
  assign take_dropped = (take_slots_r & i_abort) != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (marker_r) begin
      count_r <= '0;
    end else if (take_r && !take_dropped) begin
      count_r <= count_r + COMB_COUNT_W'($countones(take_valid_r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (end_send) begin
      marker_slot_r <= i_end.slot;
      report_slot_r <= i_end.slot;
      report_status_r <= '0;
      report_status_r[ST_ROAD_COMB_CAP] <= i_end.road_comb_cap;
      report_status_r[ST_COMB_CAP] <= i_end.comb_cap;
    end
  end

  comb_t [LANES-1:0] take_comb;

  always_comb begin
    take_comb = '0;
    for (int position = 0; position < LANES; position++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (take_lanes_r[position][lane]) begin
          take_comb[position] |= i_take_comb[lane][position];
        end
      end
    end
  end

  // ==========================================================================
  // OUTPUT
  // ==========================================================================
  logic [LANES-1:0] beat_valid_r;
  logic beat_last_r;
  comb_t [LANES-1:0] beat_comb_r;
  stage_report_t report_r;
  logic [15:0] hwm_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= '0;
      beat_last_r <= 1'b0;
      report_r <= '0;
      hwm_r <= '0;
    end else begin
      beat_valid_r <= take_dropped ? '0 : take_valid_r;
      beat_last_r <= marker_r;
      report_r <= '0;
      // The deadline bit is taken from the abort at the marker. It covers an abort that ended
      // the event, which stays high until comb reports, and one that rose in the cycle of the
      // end's decision, as the decision on the abort at the port would have.
      if (marker_r) begin
        report_r.valid <= 1'b1;
        report_r.slot <= report_slot_r;
        report_r.status <= report_status_r;
        report_r.status[ST_COMB_DEADLINE] <= i_abort[report_slot_r];
        report_r.count <= count_r;
      end
      // The mark is shown for the cycle after the report alone, because cfg keeps the larger of
      // its mark and this value in every cycle and would take a held count again after a clear
      hwm_r <= report_r.valid ? 16'(report_r.count) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_r) begin
      beat_comb_r <= take_comb;
    end else if (marker_r) begin
      beat_comb_r <= '0;
      beat_comb_r[0].slot <= marker_slot_r;
    end
  end

  always_comb begin
    for (int position = 0; position < LANES; position++) begin
      o_comb[position].valid = beat_valid_r[position];
      o_comb[position].last  = position == 0 && beat_last_r;
      o_comb[position].comb  = beat_comb_r[position];
    end
  end

  assign o_report = report_r;
  assign o_hwm_combs = hwm_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  logic [SENT_W-1:0] beat_count;
  logic [LANES-1:0][LANES-1:0] position_lanes;  // by position and lane
  logic [SLOTS-1:0] abort_taken_r;  // at the take stage of the beat on o_comb
  logic [LANES-1:0] sent_aborted;

  always_ff @(posedge i_clk) begin
    abort_taken_r <= i_abort;
  end

  always_comb begin
    for (int position = 0; position < LANES; position++) begin
      sent_aborted[position] = o_comb[position].valid && abort_taken_r[o_comb[position].comb.slot];
    end
  end

  always_comb begin
    for (int position = 0; position < LANES; position++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        position_lanes[position][lane] = i_row_valid[lane][position];
      end
    end
  end

  always_comb begin
    beat_count = '0;
    for (int position = 0; position < LANES; position++) begin
      beat_count += SENT_W'(o_comb[position].valid);
    end
  end

  // Edges out of reset, for the checks that look back into it
  logic [1:0] out_of_reset_r;  // bit n: the last n + 1 edges were out of reset

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_of_reset_r <= '0;
    end else begin
      out_of_reset_r <= out_of_reset_r << 1 | 2'(1);
    end
  end

  for (genvar position = 0; position < LANES; position++) begin : g_assert_position
    a_one_lane :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) $onehot0(
        position_lanes[position]
    ))
    else $error("two lanes show position %0d of group %0d", position, group_r);

    a_not_aborted :
    assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) !sent_aborted[position])
    else $error("combination of aborted slot %0d sent", o_comb[position].comb.slot);

    if (position > 0) begin : g_not_zero
      a_last_lane_zero :
      assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) !o_comb[position].last)
      else $error("event end on position %0d", position);
    end
  end

  a_group_order :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) group_send |=> group_r == $past(
      group_r
  ) + 1'b1)
  else $error("group number did not step by one after a group");

  a_abort_held_to_marker :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) end_send && end_aborted |=> i_abort[report_slot_r])
  else $error("abort of an ended slot dropped before its marker");

  for (genvar lane = 0; lane < LANES; lane++) begin : g_assert_lane
    a_lane_group :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) i_busy[lane] != '0 |-> lane_group_r[lane] == group_r)
    else $error("busy lane %0d reads group %0d at group %0d", lane, lane_group_r[lane], group_r);

    a_lane_read_row :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) i_busy[lane] != '0 |-> lane_read_row_r[lane] == group_r[ROW_W-1:0])
    else $error("busy lane %0d reads row %0d at group %0d", lane, lane_read_row_r[lane], group_r);

    a_idle_lane_empty :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) i_busy[lane] == '0 |-> i_row_valid[lane] == '0)
    else $error("idle lane %0d shows a row", lane);
  end

  a_group_after :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) group_after_r == group_r + 1'b1)
  else $error("group after the current one out of step");

  a_taken_all_shown :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) group_send |-> (shown & ~due) == '0)
  else $error("group %0d passed with positions %b written and not sent", group_r, shown & ~due);

  // A jump over the rest of an aborted event leaves no entry behind in the current row
  a_end_row_empty :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) end_send && !end_here |-> shown == '0)
  else $error("event end passed group %0d with positions %b written", group_r, shown);

  a_end_not_behind :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_end_valid &&
      !end_aborted |-> i_end.next[INDEX_W-1:GROUP_BITS] - group_r < GROUP_W'(1 << (GROUP_W - 1)))
  else $error("group %0d passed the end of the event at the head", group_r);

  a_event_slot :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) group_send && i_end_valid |-> shown_slots == SLOTS'(1) << i_end.slot)
  else $error("group %0d holds combinations of another event", group_r);

  a_end_one_group :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) !(end_send && group_send))
  else $error("event end and a group decided in one cycle");

  a_marker_per_end :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) out_of_reset_r[1] |-> o_comb[0].last == $past(
      o_end_pop && i_end_valid, 2
  ))
  else $error("event marker without its end entry, or an end entry without its marker");

  a_hwm_one_cycle :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) out_of_reset_r[0] |-> o_hwm_combs == ($past(
      o_report.valid
  ) ? 16'($past(
      o_report.count
  )) : 16'(0)))
  else $error("high-water mark not the last report's count for exactly one cycle");

  a_report_cap :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) o_report.valid |-> o_report.count <= COMB_COUNT_W'(COMB_CAP))
  else $error("event sent more combinations than the cap");

  a_prefix :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) beat_count != '0 |-> (beat_valid_r & (beat_valid_r + 1'b1)) == '0)
  else $error("group sent with positions %b", beat_valid_r);

  // Order of the combinations sent: within a road by index, roads ascending, and a partial
  // group only as the event's last
  logic [ROAD_ID_W-1:0] prev_road_r;
  logic [COMB_IDX_W-1:0] prev_index_r;
  logic prev_valid_r;
  logic partial_r;
  logic order_ok;

  always_comb begin
    logic [ROAD_ID_W-1:0] road;
    logic [COMB_IDX_W-1:0] index;
    logic known;
    order_ok = 1'b1;
    road = prev_road_r;
    index = prev_index_r;
    known = prev_valid_r;
    for (int position = 0; position < LANES; position++) begin
      if (o_comb[position].valid) begin
        if (known && road == o_comb[position].comb.road) begin
          if (index + 1'b1 != o_comb[position].comb.index) begin
            order_ok = 1'b0;
          end
        end else if (o_comb[position].comb.index != '0 || (known
            && o_comb[position].comb.road < road)) begin
          order_ok = 1'b0;
        end
        road  = o_comb[position].comb.road;
        index = o_comb[position].comb.index;
        known = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_valid_r <= 1'b0;
      prev_road_r <= '0;
      prev_index_r <= '0;
      partial_r <= 1'b0;
    end else begin
      for (int position = 0; position < LANES; position++) begin
        if (o_comb[position].valid) begin
          prev_valid_r <= 1'b1;
          prev_road_r  <= o_comb[position].comb.road;
          prev_index_r <= o_comb[position].comb.index;
        end
      end
      if (beat_count != '0) begin
        partial_r <= beat_count != SENT_W'(LANES);
      end
      if (o_comb[0].last) begin
        prev_valid_r <= 1'b0;
        partial_r <= 1'b0;
      end
    end
  end

  a_combination_order :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) order_ok)
  else $error("combinations sent out of road and index order");

  a_partial_last :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) partial_r |-> beat_count == '0)
  else $error("group sent after a partial group of the same event");

  a_last_alone :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) o_comb[0].last |-> beat_count == '0 && o_report.valid)
  else $error("event end shares its cycle with combinations");

  a_report_with_last :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) o_report.valid |-> o_comb[0].last)
  else $error("report without the event end");

  a_issue_on_ready :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) out_of_reset_r[1] && (beat_count != '0 || o_comb[0].last) |-> $past(
      i_comb_ready, 2
  ))
  else $error("combination sent without the fitters' ready of its decision");
`endif

endmodule
