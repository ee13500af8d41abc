// Road encoder checker: follows every event from its flags to its roads and its report.
module eam_tb_road_enc_check
  import eam_pkg::*;
#(
    parameter int BANKS = 16,
    parameter int PATTERNS_PER_BANK = 1024
) (
    input logic                                              i_clk,
    input logic                                              i_rst_n,
    input logic          [ BANKS-1:0][PATTERNS_PER_BANK-1:0] i_flags,
    input logic                                              i_flag_full,
    input logic          [SLOT_W-1:0]                        i_flag_slot,
    input logic                                              i_release,
    input road_beat_t                                        i_road,
    input logic                                              i_road_valid,
    input logic                                              i_road_ready,
    input stage_report_t                                     i_report
);
  import eam_tb_pkg::stream_sink;

  localparam int PATTERNS = BANKS * PATTERNS_PER_BANK;
  localparam int ID_W = $clog2(PATTERNS);
  localparam int COUNT_W = $clog2(PATTERNS + 1);
  localparam int EVENTS = 16;  // the unit holds at most one per FIFO entry and one more
  localparam int EVENT_W = $clog2(EVENTS);

  // ==========================================================================
  // EVENTS FROM FLAGS TO LAST BEAT
  // ==========================================================================
  logic busy_r;  // the flags of an event are with the unit
  logic start;
  logic pop;
  logic last_pop;
  logic [PATTERNS-1:0] flags_r[EVENTS];
  logic [SLOT_W-1:0] slot_r[EVENTS];
  logic [COUNT_W-1:0] flags_set_r[EVENTS];
  logic [EVENT_W-1:0] write_r;
  logic [EVENT_W-1:0] read_r;
  logic [EVENT_W:0] events_r;

  assign start = i_flag_full && !busy_r;
  assign pop = i_road_valid && i_road_ready;
  assign last_pop = pop && i_road.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r   <= 1'b0;
      write_r  <= '0;
      read_r   <= '0;
      events_r <= '0;
    end else begin
      if (start) begin
        busy_r <= 1'b1;
        flags_r[write_r] <= i_flags;
        slot_r[write_r] <= i_flag_slot;
        flags_set_r[write_r] <= COUNT_W'($countones(i_flags));
        write_r <= write_r + 1'b1;
      end else if (i_release) begin
        busy_r <= 1'b0;
      end
      if (last_pop) begin
        read_r <= read_r + 1'b1;
      end
      events_r <= events_r + (EVENT_W + 1)'(start) - (EVENT_W + 1)'(last_pop);
    end
  end

  // ==========================================================================
  // ROADS OF THE OLDEST EVENT
  // ==========================================================================
  logic [ROADS_PER_CYCLE-1:0][ID_W-1:0] road_id;
  logic [COUNT_W-1:0] beat_roads;
  logic [COUNT_W-1:0] taken_r;
  logic seen_r;  // a road of the event has been taken
  logic [ID_W-1:0] last_id_r;

  always_comb begin
    for (int lane = 0; lane < ROADS_PER_CYCLE; lane++) begin
      road_id[lane] = ID_W'(i_road.road[lane].id);
    end
  end

  assign beat_roads = COUNT_W'($countones(i_road.valid));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r <= '0;
      seen_r <= 1'b0;
      last_id_r <= '0;
    end else if (last_pop) begin
      taken_r <= '0;
      seen_r  <= 1'b0;
    end else if (pop) begin
      taken_r <= taken_r + beat_roads;
      if (i_road.valid[ROADS_PER_CYCLE-1]) begin
        seen_r <= 1'b1;
        last_id_r <= road_id[ROADS_PER_CYCLE-1];
      end else if (i_road.valid[0]) begin
        seen_r <= 1'b1;
        last_id_r <= road_id[0];
      end
    end
  end

  // ==========================================================================
  // EVENTS FROM LAST BEAT TO REPORT
  // ==========================================================================
  logic [SLOT_W-1:0] closed_slot_r[EVENTS];
  logic [COUNT_W-1:0] closed_taken_r[EVENTS];
  logic [COUNT_W-1:0] closed_flags_set_r[EVENTS];
  logic [EVENT_W-1:0] closed_write_r;
  logic [EVENT_W-1:0] closed_read_r;
  logic [EVENT_W:0] closed_r;
  logic [COUNT_W-1:0] closed_expected;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      closed_write_r <= '0;
      closed_read_r  <= '0;
      closed_r       <= '0;
    end else begin
      if (last_pop) begin
        closed_slot_r[closed_write_r] <= slot_r[read_r];
        closed_taken_r[closed_write_r] <= taken_r + beat_roads;
        closed_flags_set_r[closed_write_r] <= flags_set_r[read_r];
        closed_write_r <= closed_write_r + 1'b1;
      end
      if (i_report.valid) begin
        closed_read_r <= closed_read_r + 1'b1;
      end
      closed_r <= closed_r + (EVENT_W + 1)'(last_pop) - (EVENT_W + 1)'(i_report.valid);
    end
  end

  assign closed_expected = 32'(closed_flags_set_r[closed_read_r]) > ROAD_CAP ?
      COUNT_W'(ROAD_CAP) : closed_flags_set_r[closed_read_r];

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  a_events_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(events_r) < EVENTS && 32'(closed_r) < EVENTS)
  else begin
    stream_sink::assertion_failures++;
    $error("road_enc: %0d events in flight, %0d waiting for a report", events_r, closed_r);
  end

  a_beat_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop |-> events_r != '0 && i_road.slot == slot_r[read_r])
  else begin
    stream_sink::assertion_failures++;
    $error("road_enc: beat of slot %0d, oldest event in slot %0d", i_road.slot, slot_r[read_r]);
  end

  for (genvar lane = 0; lane < ROADS_PER_CYCLE; lane++) begin : g_lane
    a_road_set :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pop && i_road.valid[lane] |-> 32'(i_road.road[lane].id) < PATTERNS
        && flags_r[read_r][road_id[lane]])
    else begin
      stream_sink::assertion_failures++;
      $error("road_enc: road %0d on lane %0d has no flag", i_road.road[lane].id, lane);
    end
  end

  // Each road is the set flag of the next rank, so no flag is skipped or sent twice
  function automatic int unsigned rank_of(input logic [PATTERNS-1:0] flags,
                                          input logic [ID_W-1:0] id);
    return $countones(flags & ((PATTERNS'(1) << id) - PATTERNS'(1)));
  endfunction

  for (genvar lane = 0; lane < ROADS_PER_CYCLE; lane++) begin : g_rank
    a_road_rank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pop && i_road.valid[lane] |-> rank_of(
        flags_r[read_r], road_id[lane]
    ) == 32'(taken_r) + lane)
    else begin
      stream_sink::assertion_failures++;
      $error("road_enc: road %0d on lane %0d after %0d roads has another rank", road_id[lane],
             lane, taken_r);
    end
  end

  a_roads_ascending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop |-> (!(i_road.valid[0] && seen_r) || road_id[0] > last_id_r)
      && (i_road.valid != 2'b11 || road_id[1] > road_id[0]))
  else begin
    stream_sink::assertion_failures++;
    $error("road_enc: roads %0d and %0d after %0d are not ascending", road_id[0], road_id[1],
           last_id_r);
  end

  // The report follows the last beat of its event
  a_report_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_report.valid |-> closed_r != '0)
  else begin
    stream_sink::assertion_failures++;
    $error("road_enc: report of slot %0d before the last beat of its event", i_report.slot);
  end

  a_report_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_report.valid |-> i_report.slot == closed_slot_r[closed_read_r])
  else begin
    stream_sink::assertion_failures++;
    $error("road_enc: report of slot %0d, expected slot %0d", i_report.slot,
           closed_slot_r[closed_read_r]);
  end

  a_last_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_report.valid |-> 32'(i_report.count) == 32'(closed_taken_r[closed_read_r])
      && (i_report.status[ST_ENC_DEADLINE] || closed_taken_r[closed_read_r] == closed_expected)
      && i_report.status[ST_ROAD_CAP] == (32'(closed_flags_set_r[closed_read_r]) > ROAD_CAP))
  else begin
    stream_sink::assertion_failures++;
    $error("road_enc: report of %0d roads, %0d taken, %0d expected", i_report.count,
           closed_taken_r[closed_read_r], closed_expected);
  end

endmodule
