// Formal harness of the road encoder: one chosen event leaves every set flag once, in order.
module eam_road_enc_formal
  import eam_pkg::*;
#(
    parameter int BANKS = 2,
    parameter int PATTERNS_PER_BANK = 32,
    parameter logic [63:0] FLAG_MASK = 64'h1008_2004_4002_8001  // two free flags a group
) (
    input logic                                                 i_clk,
    input logic                                                 i_rst_n,
    input logic                                                 i_start,
    input logic [ BANKS-1:0][PATTERNS_PER_BANK-1:0]             i_flags,
    input logic [SLOT_W-1:0]                                    i_flag_slot,
    input logic [ BANKS-1:0][  ROADS_PER_CYCLE-1:0][LAYERS-1:0] i_mask,
    input logic [ SLOTS-1:0]                                    i_abort,
    input logic                                                 i_road_ready,
    input logic                                                 i_track
);

  localparam int PATTERNS = BANKS * PATTERNS_PER_BANK;
  localparam int ID_W = $clog2(PATTERNS);
  localparam int COUNT_W = $clog2(PATTERNS + 1);
  localparam int EVENTS_W = 4;  // events started and not yet out, at most nine

  // ==========================================================================
  // RESET
  // ==========================================================================
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // ==========================================================================
  // FLAG BUFFER
  // ==========================================================================
  // New flags load with the rising full level and hold until the release, as in the bank
  logic full_r;
  logic [BANKS-1:0][PATTERNS_PER_BANK-1:0] flags_r;
  logic [SLOT_W-1:0] flag_slot_r;
  logic release_pulse;
  logic start;

  assign start = !full_r && i_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r <= 1'b0;
    end else if (release_pulse) begin
      full_r <= 1'b0;
    end else if (!full_r) begin
      full_r <= i_start;
    end
  end

  // Only the flags in FLAG_MASK are free, because with all 64 free the solver stalls at the
  // first road. The free ones sit at both ends and inside of every group.
  logic [PATTERNS-1:0] flags_in;

  assign flags_in = i_flags & PATTERNS'(FLAG_MASK);

  always_ff @(posedge i_clk) begin
    if (!full_r) begin
      flags_r <= flags_in;
      flag_slot_r <= i_flag_slot;
    end
  end

  // ==========================================================================
  // UNIT
  // ==========================================================================
  road_beat_t road;
  logic road_valid;
  stage_report_t report;

  eam_road_enc #(
      .BANKS(BANKS),
      .PATTERNS_PER_BANK(PATTERNS_PER_BANK)
  ) u_road_enc (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flags       (flags_r),
      .i_flag_full   (full_r),
      .i_flag_slot   (flag_slot_r),
      .o_release     (release_pulse),
      .o_mask_addr   (),
      .i_mask        (i_mask),
      .i_abort       (i_abort),
      .o_road        (road),
      .o_road_valid  (road_valid),
      .i_road_ready  (i_road_ready),
      .o_report      (report),
      .o_event_strobe(),
      .o_hwm_roads   ()
  );

  // ==========================================================================
  // TRACKED EVENT
  // ==========================================================================
  logic pop;
  logic last_pop;
  logic [EVENTS_W-1:0] events_r;  // started, last beat not yet taken
  logic [EVENTS_W-1:0] events_nxt;
  logic tracking_r;
  logic in_encoder_r;  // tracked event holds the flag buffer
  logic reported_r;
  logic deadline_r;
  logic [EVENTS_W-1:0] ahead_r;  // earlier events still to leave
  logic [PATTERNS-1:0] track_flags_r;
  logic [SLOT_W-1:0] track_slot_r;
  logic [COUNT_W-1:0] taken_r;
  logic [COMB_COUNT_W-1:0] reported_count_r;
  logic seen_r;  // a road of the tracked event has been taken
  logic behind_r;  // tracked event started behind another one
  logic [ID_W-1:0] last_id_r;

  logic [COUNT_W-1:0] flag_count;
  logic [COUNT_W-1:0] expected_count;
  logic ours;
  logic [ROADS_PER_CYCLE-1:0][ID_W-1:0] road_id;
  logic [COUNT_W-1:0] beat_roads;

  assign pop = road_valid && i_road_ready;
  assign last_pop = pop && road.last;
  assign events_nxt = events_r + EVENTS_W'(start) - EVENTS_W'(last_pop);
  assign flag_count = COUNT_W'($countones(track_flags_r));
  assign expected_count = 32'(flag_count) > ROAD_CAP ? COUNT_W'(ROAD_CAP) : flag_count;
  assign ours = tracking_r && ahead_r == '0 && pop;
  assign beat_roads = COUNT_W'($countones(road.valid));

  always_comb begin
    for (int lane = 0; lane < ROADS_PER_CYCLE; lane++) begin
      road_id[lane] = ID_W'(road.road[lane].id);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r <= '0;
      tracking_r <= 1'b0;
      in_encoder_r <= 1'b0;
      reported_r <= 1'b0;
      deadline_r <= 1'b0;
      ahead_r <= '0;
      taken_r <= '0;
      reported_count_r <= '0;
      seen_r <= 1'b0;
      behind_r <= 1'b0;
      last_id_r <= '0;
    end else begin
      events_r <= events_nxt;

      // Choose an event as it starts, if none is tracked
      if (start && i_track && !tracking_r) begin
        tracking_r <= 1'b1;
        in_encoder_r <= 1'b1;
        reported_r <= 1'b0;
        ahead_r <= events_r - EVENTS_W'(last_pop);
        behind_r <= events_r != EVENTS_W'(last_pop);
        taken_r <= '0;
        seen_r <= 1'b0;
        track_flags_r <= flags_in;
        track_slot_r <= i_flag_slot;
      end

      if (in_encoder_r && release_pulse) begin
        in_encoder_r <= 1'b0;
        reported_r <= 1'b1;
        deadline_r <= report.status[ST_ENC_DEADLINE];
        reported_count_r <= report.count;
      end

      if (tracking_r && ahead_r != '0 && last_pop) begin
        ahead_r <= ahead_r - 1'b1;
      end

      if (ours) begin
        taken_r <= taken_r + beat_roads;
        if (road.valid[ROADS_PER_CYCLE-1]) begin
          seen_r <= 1'b1;
          last_id_r <= road_id[ROADS_PER_CYCLE-1];
        end else if (road.valid[0]) begin
          seen_r <= 1'b1;
          last_id_r <= road_id[0];
        end
        if (road.last) begin
          tracking_r <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // PROPERTIES
  // ==========================================================================
  logic [COUNT_W-1:0] taken_total;

  assign taken_total = taken_r + beat_roads;

  // A release comes only while the buffer is full
  p_release_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !release_pulse || full_r);

  // Report of the tracked event: road count and cap flag from its flags
  p_report_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(in_encoder_r && release_pulse) || report.slot == track_slot_r);

  p_report_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(in_encoder_r && release_pulse) || report.status[ST_ENC_DEADLINE]
      || 32'(report.count) == 32'(expected_count));

  p_report_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(in_encoder_r && release_pulse)
      || report.status[ST_ROAD_CAP] == (32'(flag_count) > ROAD_CAP));

  // Lanes fill from the lower one
  p_lane_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !road_valid || road.valid != 2'b10);

  // Every road taken from the tracked event is a set flag of its own, above the one before
  p_beat_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ours || road.slot == track_slot_r);

  for (genvar lane = 0; lane < ROADS_PER_CYCLE; lane++) begin : g_lane
    p_road_set :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(ours && road.valid[lane]) || track_flags_r[road_id[lane]]);

    p_road_id_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(ours && road.valid[lane]) || 32'(road.road[lane].id) < PATTERNS);
  end

  p_first_ascending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(ours && road.valid[0] && seen_r) || road_id[0] > last_id_r);

  p_beat_ascending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(ours && road.valid == 2'b11) || road_id[1] > road_id[0]);

  // The last beat closes the event after its report, with every set flag taken
  p_last_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ours && road.last) || reported_r);

  p_last_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(ours && road.last) || 32'(taken_total) == 32'(reported_count_r));

  p_last_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(ours && road.last) || deadline_r || taken_total == expected_count);

  // Never more events in flight than the buffer and the FIFO hold
  p_events_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(events_r) <= 9);

  // ==========================================================================
  // COVER
  // ==========================================================================
  c_full_event :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ours && road.last && !deadline_r && 32'(taken_total) == $countones(
      FLAG_MASK
  ));

  c_behind_event :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ours && road.last && !deadline_r && behind_r && 32'(taken_total) == $countones(
      FLAG_MASK
  ));

  // ==========================================================================
  // CONCURRENT FORMS FOR SIMULATION
  // ==========================================================================
`ifndef SYNTHESIS
  // Already in the unit: a_release_full, a_report_count, a_report_cap, a_lane_order. The rest
  // need the tracking logic above.
  a_report_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_road_enc.report_r.valid |-> u_road_enc.report_r.slot == flag_slot_r);

  a_beat_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ours |-> road.slot == track_slot_r);

  for (genvar lane = 0; lane < ROADS_PER_CYCLE; lane++) begin : g_lane_sva
    a_road_set :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ours && road.valid[lane] |-> 32'(road.road[lane].id) < PATTERNS
        && track_flags_r[road_id[lane]]);
  end

  a_roads_ascending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ours |-> (!(road.valid[0] && seen_r) || road_id[0] > last_id_r)
      && (road.valid != 2'b11 || road_id[1] > road_id[0]));

  a_last_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ours && road.last |-> reported_r && 32'(taken_total) == 32'(reported_count_r)
      && (deadline_r || taken_total == expected_count));
`endif

endmodule
