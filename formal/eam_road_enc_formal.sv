// Formal harness of the road encoder: a chosen event leaves its first set flags once, in order.
module eam_road_enc_formal
  import eam_pkg::*;
#(
    parameter int BANKS = 2,
    parameter int PATTERNS_PER_BANK = 32,
    parameter int CAP = 4,
    parameter logic [PATTERNS_PER_BANK-1:0] FREE_FLAGS = '1  // patterns of each bank that may match
) (
    input logic                                                 i_clk,
    input logic                                                 i_rst_n,
    input logic                                                 i_start,
    input logic [ BANKS-1:0][PATTERNS_PER_BANK-1:0]             i_flags,
    input logic [ BANKS-1:0][PATTERNS_PER_BANK-1:0][LAYERS-1:0] i_masks,
    input logic [SLOT_W-1:0]                                    i_flag_slot,
    input logic [ SLOTS-1:0]                                    i_abort,
    input logic                                                 i_road_ready,
    input logic                                                 i_track
);

  localparam int PATTERNS = BANKS * PATTERNS_PER_BANK;
  localparam int INDEX_W = $clog2(PATTERNS_PER_BANK);
  localparam int ID_W = $clog2(PATTERNS);
  localparam int COUNT_W = $clog2(PATTERNS + 1);
  localparam int EVENTS_W = 4;  // events started and not yet out, at most nine
  localparam int FREE_COUNT = BANKS * $countones(FREE_FLAGS);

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
  // Flags and masks load with the rising full level and hold until the release, as in the bank.
  // Patterns outside FREE_FLAGS never match, which gives a smaller instance of the same unit.
  logic full_r;
  logic [BANKS-1:0][PATTERNS_PER_BANK-1:0] flags_r;
  logic [BANKS-1:0][PATTERNS_PER_BANK-1:0][LAYERS-1:0] masks_r;
  logic [SLOT_W-1:0] flag_slot_r;
  logic [BANKS-1:0][ROADS_PER_CYCLE-1:0][INDEX_W-1:0] mask_addr;
  logic [BANKS-1:0][ROADS_PER_CYCLE-1:0][LAYERS-1:0] mask_data_r;
  logic release_pulse;
  logic start;
  logic [BANKS-1:0][PATTERNS_PER_BANK-1:0] free_flags;
  logic [BANKS-1:0][PATTERNS_PER_BANK-1:0][LAYERS-1:0] free_masks;

  assign start = !full_r && i_start;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      free_flags[bank] = i_flags[bank] & FREE_FLAGS;
      for (int index = 0; index < PATTERNS_PER_BANK; index++) begin
        free_masks[bank][index] = FREE_FLAGS[index] ? i_masks[bank][index] : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r <= 1'b0;
    end else if (release_pulse) begin
      full_r <= 1'b0;
    end else if (!full_r) begin
      full_r <= i_start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!full_r) begin
      flags_r <= free_flags;
      masks_r <= free_masks;
      flag_slot_r <= i_flag_slot;
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int lane = 0; lane < ROADS_PER_CYCLE; lane++) begin
        mask_data_r[bank][lane] <= masks_r[bank][mask_addr[bank][lane]];
      end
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
      .PATTERNS_PER_BANK(PATTERNS_PER_BANK),
      .CAP(CAP)
  ) u_road_enc (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flags       (flags_r),
      .i_flag_full   (full_r),
      .i_flag_slot   (flag_slot_r),
      .o_release     (release_pulse),
      .o_mask_addr   (mask_addr),
      .i_mask        (mask_data_r),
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
  logic last_pop_r;
  logic [EVENTS_W-1:0] events_r;  // started, last beat not yet taken
  logic tracking_r;
  logic in_encoder_r;  // tracked event holds the flag buffer
  logic [EVENTS_W-1:0] ahead_r;  // earlier events still to leave
  logic [EVENTS_W-1:0] later_r;  // events started after the tracked one
  logic [PATTERNS-1:0] track_flags_r;
  logic [PATTERNS-1:0][LAYERS-1:0] track_masks_r;
  logic [PATTERNS-1:0][COUNT_W-1:0] rank_r;  // set flags of the tracked event below each ID
  logic [PATTERNS-1:0][COUNT_W-1:0] flag_ranks;
  logic [SLOT_W-1:0] track_slot_r;
  logic [COUNT_W-1:0] taken_r;
  logic seen_r;  // a road of the tracked event has been taken
  logic behind_r;  // tracked event started behind another one
  logic [ID_W-1:0] last_id_r;
  logic done_r;  // the last beat of the tracked event was taken in the cycle before
  logic [COUNT_W-1:0] done_taken_r;
  logic latest_capped_r;  // the event started last has more flags set than the cap
  logic ahead_capped_r;  // so has the one started just before the tracked event
  logic [1:0] holds_r;  // cycles a beat of the tracked event waited, up to three

  logic [COUNT_W-1:0] flag_count;
  logic [COUNT_W-1:0] start_count;
  logic [COUNT_W-1:0] expected_count;
  logic ours;
  logic [ROADS_PER_CYCLE-1:0][ID_W-1:0] road_id;
  logic [COUNT_W-1:0] beat_roads;
  logic [COUNT_W-1:0] taken_total;

  assign pop = road_valid && i_road_ready;
  assign last_pop = pop && road.last;
  assign flag_count = rank_r[PATTERNS-1] + COUNT_W'(track_flags_r[PATTERNS-1]);

  always_comb begin
    automatic logic [COUNT_W-1:0] below = '0;
    for (int id = 0; id < PATTERNS; id++) begin
      flag_ranks[id] = below;
      below += COUNT_W'(free_flags[id/PATTERNS_PER_BANK][id%PATTERNS_PER_BANK]);
    end
  end
  assign start_count = flag_ranks[PATTERNS-1] + COUNT_W'(free_flags[BANKS-1][PATTERNS_PER_BANK-1]);
  assign expected_count = 32'(flag_count) > CAP ? COUNT_W'(CAP) : flag_count;
  assign ours = tracking_r && ahead_r == '0 && pop;
  assign beat_roads = COUNT_W'($countones(road.valid));
  assign taken_total = taken_r + beat_roads;

  always_comb begin
    for (int lane = 0; lane < ROADS_PER_CYCLE; lane++) begin
      road_id[lane] = ID_W'(road.road[lane].id);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r <= '0;
      last_pop_r <= 1'b0;
      tracking_r <= 1'b0;
      in_encoder_r <= 1'b0;
      ahead_r <= '0;
      later_r <= '0;
      taken_r <= '0;
      seen_r <= 1'b0;
      behind_r <= 1'b0;
      last_id_r <= '0;
      done_r <= 1'b0;
      done_taken_r <= '0;
      latest_capped_r <= 1'b0;
      ahead_capped_r <= 1'b0;
      holds_r <= '0;
    end else begin
      events_r <= events_r + EVENTS_W'(start) - EVENTS_W'(last_pop);
      last_pop_r <= last_pop;
      done_r <= 1'b0;
      if (start) begin
        latest_capped_r <= 32'(start_count) > CAP;
      end

      // Choose an event as it starts, if none is tracked
      if (start && i_track && !tracking_r) begin
        tracking_r <= 1'b1;
        in_encoder_r <= 1'b1;
        ahead_r <= events_r - EVENTS_W'(last_pop);
        later_r <= '0;
        behind_r <= events_r != EVENTS_W'(last_pop);
        taken_r <= '0;
        seen_r <= 1'b0;
        track_flags_r <= free_flags;
        track_masks_r <= free_masks;
        rank_r <= flag_ranks;
        track_slot_r <= i_flag_slot;
        ahead_capped_r <= latest_capped_r;
        holds_r <= '0;
      end

      if (start && tracking_r) begin
        later_r <= later_r + 1'b1;
      end

      if (in_encoder_r && release_pulse) begin
        in_encoder_r <= 1'b0;
      end

      if (tracking_r && ahead_r != '0 && last_pop) begin
        ahead_r <= ahead_r - 1'b1;
      end

      if (tracking_r && ahead_r == '0 && road_valid && !i_road_ready && holds_r != '1) begin
        holds_r <= holds_r + 1'b1;
      end

      if (ours) begin
        taken_r <= taken_total;
        if (road.valid[ROADS_PER_CYCLE-1]) begin
          seen_r <= 1'b1;
          last_id_r <= road_id[ROADS_PER_CYCLE-1];
        end else if (road.valid[0]) begin
          seen_r <= 1'b1;
          last_id_r <= road_id[0];
        end
        if (road.last) begin
          tracking_r <= 1'b0;
          done_r <= 1'b1;
          done_taken_r <= taken_total;
        end
      end
    end
  end

  function automatic logic [COUNT_W-1:0] rank_of(input logic [ID_W-1:0] id);
    return rank_r[id];
  endfunction

  // ==========================================================================
  // PROPERTIES
  // ==========================================================================
  // A release comes only while the buffer is full
  p_release_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !release_pulse || full_r);

  // Every report follows the handshake of a last beat, and the tracked one reports its own event
  p_report_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !report.valid || last_pop_r);

  p_report_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !done_r || report.valid && report.slot == track_slot_r);

  p_report_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !done_r || 32'(report.count) == 32'(done_taken_r));

  p_report_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !done_r || report.status[ST_ROAD_CAP] == (32'(flag_count) > CAP));

  p_last_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !done_r || report.status[ST_ENC_DEADLINE] || done_taken_r == expected_count);

  // Lanes fill from the lower one
  p_lane_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !road_valid || road.valid != 2'b10);

  // Every road taken from the tracked event is the set flag of the next rank, with its mask
  p_beat_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ours || road.slot == track_slot_r);

  for (genvar lane = 0; lane < ROADS_PER_CYCLE; lane++) begin : g_lane
    p_road_set :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(ours && road.valid[lane]) || 32'(road.road[lane].id) < PATTERNS
        && track_flags_r[road_id[lane]]);

    p_road_rank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ours && road.valid[lane]) || rank_of(
        road_id[lane]
    ) == taken_r + COUNT_W'(lane));

    p_road_mask :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(ours && road.valid[lane]) || road.road[lane].matched == track_masks_r[road_id[lane]]);
  end

  p_first_ascending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(ours && road.valid[0] && seen_r) || road_id[0] > last_id_r);

  p_beat_ascending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(ours && road.valid == 2'b11) || road_id[1] > road_id[0]);

  // Never more events in flight than the buffer and the FIFO hold
  p_events_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(events_r) <= 9);

  // ==========================================================================
  // COVER
  // ==========================================================================
  // Capped events with every free flag set, alone and queued behind another capped event
  c_full_event :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      done_r && 32'(done_taken_r) == CAP && report.status[ST_ROAD_CAP]
      && 32'(flag_count) == FREE_COUNT);

  c_behind_event :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      done_r && behind_r && ahead_capped_r && 32'(done_taken_r) == CAP
      && report.status[ST_ROAD_CAP] && 32'(flag_count) == FREE_COUNT);

  c_behind_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      done_r && behind_r && ahead_capped_r && 32'(done_taken_r) == CAP
      && report.status[ST_ROAD_CAP] && 32'(flag_count) == FREE_COUNT && holds_r >= 2'd2);

endmodule
