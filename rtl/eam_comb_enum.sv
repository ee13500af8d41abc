// Enumerator of the combination builder: combinations of ready road buffers, in order.
module eam_comb_enum
  import eam_pkg::*;
  import eam_comb_pkg::*;
#(
    parameter int LANES = 4
) (
    input  logic                                                      i_clk,
    input  logic                                                      i_rst_n,
    input  logic          [      BUFFER_W:0]                          i_tail,
    input  logic          [POOL_BUFFERS-1:0]                          i_ready,
    input  buffer_info_t  [POOL_BUFFERS-1:0]                          i_info,
    input  logic          [       SLOTS-1:0]                          i_abort,
    output logic          [ $clog2(LANES):0]                          o_release,
    output logic          [       LANES-1:0][BUFFER_W-1:0]            o_table_buffer,
    output logic          [       LANES-1:0][ GRANT_W-2:0]            o_table_index,
    input  comb_entry_t   [       LANES-1:0]                          i_table,
    output logic          [       LANES-1:0][BUFFER_W-1:0]            o_stub_buffer,
    output logic          [       LANES-1:0][  LAYERS-1:0][POS_W-1:0] o_stub_pos,
    input  pool_stub_t    [       LANES-1:0][  LAYERS-1:0]            i_stub,
    output comb_beat_t    [       LANES-1:0]                          o_comb,
    input  logic                                                      i_comb_ready,
    output stage_report_t                                             o_report,
    output logic          [            15:0]                          o_hwm_combs
);

  localparam int PTR_W = BUFFER_W + 1;
  localparam int LANE_W = $clog2(LANES);
  localparam int RELEASE_W = $clog2(LANES) + 1;
  localparam int INDEX_W = GRANT_W - 1;

  typedef struct packed {
    logic valid;
    logic [BUFFER_W-1:0] buffer;
    logic [INDEX_W-1:0] index;
    logic [SLOT_W-1:0] slot;
    logic [ROAD_ID_W-1:0] road;
    logic [LAYERS-1:0] present;
  } pick_t;

  typedef struct packed {
    logic valid;
    logic [BUFFER_W-1:0] buffer;
    logic [INDEX_W-1:0] index;
    logic [SLOT_W-1:0] slot;
    logic [ROAD_ID_W-1:0] road;
    logic [LAYERS-1:0] present;
    logic [SET_W-1:0] set;
    logic left_out;
    logic [LAYERS-1:0][POS_W-1:0] pos;
  } place_t;

  typedef struct packed {
    logic last;
    logic [SLOT_W-1:0] slot;
    logic [STATUS_W-1:0] status;
    logic [COMB_COUNT_W-1:0] count;
  } control_t;

  logic advance;

  // ==========================================================================
  // DECISION
  // ==========================================================================
  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] head_nxt;
  logic [INDEX_W:0] issued_r;
  logic [INDEX_W:0] issued_nxt;
  logic [COMB_COUNT_W-1:0] count_r;
  logic [COMB_COUNT_W-1:0] count_nxt;
  logic end_pending_r;
  logic end_pending_nxt;
  logic [SLOT_W-1:0] end_slot_r;
  logic [SLOT_W-1:0] end_slot_nxt;
  logic [STATUS_W-1:0] end_status_r;
  logic [STATUS_W-1:0] end_status_nxt;
  pick_t [LANES-1:0] pick_nxt;
  control_t control_nxt;
  logic [RELEASE_W-1:0] release_nxt;

  always_comb begin
    logic stop;
    int used;
    logic [PTR_W-1:0] window;
    logic [RELEASE_W-1:0] consumed;
    pick_t [LANES-1:0] order;
    logic [BUFFER_W-1:0] buffer;
    buffer_info_t info;
    logic [INDEX_W:0] start;
    logic [INDEX_W:0] avail;
    logic [INDEX_W:0] take;
    logic aborted;

    buffer = '0;
    info = '0;
    start = '0;
    avail = '0;
    take = '0;
    aborted = 1'b0;
    head_nxt = head_r;
    issued_nxt = issued_r;
    count_nxt = count_r;
    end_pending_nxt = end_pending_r;
    end_slot_nxt = end_slot_r;
    end_status_nxt = end_status_r;
    order = '0;
    control_nxt = '0;
    stop = 1'b0;
    used = 0;
    consumed = '0;
    window = i_tail - head_r;

    if (end_pending_r) begin
      // The end of an event goes alone, on lane 0
      control_nxt.last = 1'b1;
      control_nxt.slot = end_slot_r;
      control_nxt.status = end_status_r;
      control_nxt.count = count_r;
      end_pending_nxt = 1'b0;
      count_nxt = '0;
    end else begin
      for (int i = 0; i < LANES; i++) begin
        buffer = BUFFER_W'(head_r + PTR_W'(i));
        info = i_info[buffer];
        start = i == 0 ? issued_r : '0;
        aborted = i_abort[info.slot];
        avail = info.has_road && !aborted ? info.combs - start : '0;
        take = avail > (INDEX_W + 1)'(LANES - used) ? (INDEX_W + 1)'(LANES - used) : avail;
        if (!stop && PTR_W'(i) < window && i_ready[buffer]) begin
          for (int s = 0; s < LANES; s++) begin
            if (s >= used && s < used + int'(take)) begin
              order[s].valid = 1'b1;
              order[s].buffer = buffer;
              order[s].index = INDEX_W'(start + (INDEX_W + 1)'(s - used));
              order[s].slot = info.slot;
              order[s].road = info.road;
              order[s].present = info.present;
            end
          end
          used += int'(take);
          if (take == avail) begin
            consumed++;
            issued_nxt = '0;
            if (info.last) begin
              stop = 1'b1;
              end_pending_nxt = 1'b1;
              end_slot_nxt = info.slot;
              end_status_nxt = '0;
              end_status_nxt[ST_ROAD_COMB_CAP] = info.road_comb_cap;
              end_status_nxt[ST_COMB_CAP] = info.comb_cap;
              end_status_nxt[ST_COMB_DEADLINE] = aborted;
            end
          end else begin
            stop = 1'b1;
            issued_nxt = start + take;
          end
        end else begin
          stop = 1'b1;
        end
      end
      head_nxt  = head_r + PTR_W'(consumed);
      count_nxt = count_r + COMB_COUNT_W'(used);
    end
    release_nxt = consumed;

    // Combination g of the event goes to lane g mod LANES
    for (int lane = 0; lane < LANES; lane++) begin
      pick_nxt[lane] = order[LANE_W'(lane)-LANE_W'(count_r)];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      issued_r <= '0;
      count_r <= '0;
      end_pending_r <= 1'b0;
      end_slot_r <= '0;
      end_status_r <= '0;
    end else if (advance) begin
      head_r <= head_nxt;
      issued_r <= issued_nxt;
      count_r <= count_nxt;
      end_pending_r <= end_pending_nxt;
      end_slot_r <= end_slot_nxt;
      end_status_r <= end_status_nxt;
    end
  end

  // ==========================================================================
  // TABLE READ
  // ==========================================================================
  pick_t [LANES-1:0] pick_r;
  control_t pick_control_r;
  logic [RELEASE_W-1:0] pick_release_r;
  place_t [LANES-1:0] place_nxt;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      comb_entry_t entry;
      logic [LAYERS-1:0] present;
      o_table_buffer[lane] = pick_r[lane].buffer;
      o_table_index[lane] = pick_r[lane].index;
      entry = i_table[lane];
      present = pick_r[lane].present;
      if (entry.left_out) begin
        present[entry.left_layer] = 1'b0;
      end
      place_nxt[lane].valid = pick_r[lane].valid;
      place_nxt[lane].buffer = pick_r[lane].buffer;
      place_nxt[lane].index = pick_r[lane].index;
      place_nxt[lane].slot = pick_r[lane].slot;
      place_nxt[lane].road = pick_r[lane].road;
      place_nxt[lane].present = present;
      place_nxt[lane].left_out = entry.left_out;
      place_nxt[lane].pos = entry.pos;
      place_nxt[lane].set = '0;
      for (int layer = LAYERS - 1; layer >= 0; layer--) begin
        if (!present[layer]) begin
          place_nxt[lane].set = SET_W'(layer + 1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_r <= '0;
      pick_control_r <= '0;
      pick_release_r <= '0;
    end else if (advance) begin
      pick_r <= pick_nxt;
      pick_control_r <= control_nxt;
      pick_release_r <= release_nxt;
    end
  end

  // ==========================================================================
  // STUB READ
  // ==========================================================================
  place_t [LANES-1:0] place_r;
  control_t place_control_r;
  logic [RELEASE_W-1:0] place_release_r;
  comb_beat_t [LANES-1:0] beat_nxt;

  always_comb begin
    beat_nxt = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      o_stub_buffer[lane] = place_r[lane].buffer;
      o_stub_pos[lane] = place_r[lane].pos;
      beat_nxt[lane].valid = place_r[lane].valid;
      beat_nxt[lane].comb.slot = place_r[lane].slot;
      beat_nxt[lane].comb.road = place_r[lane].road;
      beat_nxt[lane].comb.index = place_r[lane].index;
      beat_nxt[lane].comb.set = place_r[lane].set;
      beat_nxt[lane].comb.left_out = place_r[lane].left_out;
      beat_nxt[lane].comb.present = place_r[lane].present;
      for (int layer = 0; layer < LAYERS; layer++) begin
        if (place_r[lane].present[layer]) begin
          beat_nxt[lane].comb.stub[layer]  = i_stub[lane][layer].index;
          beat_nxt[lane].comb.coord[layer] = i_stub[lane][layer].coord;
        end
      end
    end
    if (place_control_r.last) begin
      beat_nxt[0].last = 1'b1;
      beat_nxt[0].comb.slot = place_control_r.slot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      place_r <= '0;
      place_control_r <= '0;
      place_release_r <= '0;
    end else if (advance) begin
      place_r <= place_nxt;
      place_control_r <= pick_control_r;
      place_release_r <= pick_release_r;
    end
  end

  // Buffers go back to the pool once their stubs have been read
  assign o_release = advance ? place_release_r : '0;

  // ==========================================================================
  // OUTPUT
  // ==========================================================================
  comb_beat_t [LANES-1:0] beat_r;
  control_t beat_control_r;
  logic beat_busy;
  logic [15:0] hwm_r;

  always_comb begin
    beat_busy = beat_control_r.last;
    for (int lane = 0; lane < LANES; lane++) begin
      beat_busy |= beat_r[lane].valid;
    end
  end

  assign advance = i_comb_ready || !beat_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
      beat_control_r <= '0;
      hwm_r <= '0;
    end else begin
      if (advance) begin
        beat_r <= beat_nxt;
        beat_control_r <= place_control_r;
      end
      if (beat_control_r.last && i_comb_ready) begin
        hwm_r <= 16'(beat_control_r.count);
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_comb[lane] = beat_r[lane];
      o_comb[lane].valid = beat_r[lane].valid && i_comb_ready;
      o_comb[lane].last = beat_r[lane].last && i_comb_ready;
    end
    o_report = '0;
    o_report.valid = beat_control_r.last && i_comb_ready;
    o_report.slot = beat_control_r.slot;
    o_report.status = beat_control_r.status;
    o_report.count = beat_control_r.count;
  end

  assign o_hwm_combs = hwm_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // Order of the issued combinations, for the checks below
  logic [LANE_W-1:0] next_lane_r;
  logic [ROAD_ID_W-1:0] prev_road_r;
  logic [INDEX_W-1:0] prev_index_r;
  logic prev_valid_r;
  logic rotation_ok;
  logic index_ok;

  always_comb begin
    logic [LANE_W-1:0] lane;
    logic gap;
    logic [ROAD_ID_W-1:0] road;
    logic [INDEX_W-1:0] index;
    logic known;
    rotation_ok = 1'b1;
    index_ok = 1'b1;
    gap = 1'b0;
    road = prev_road_r;
    index = prev_index_r;
    known = prev_valid_r;
    for (int i = 0; i < LANES; i++) begin
      lane = next_lane_r + LANE_W'(i);
      if (o_comb[lane].valid) begin
        if (gap) begin
          rotation_ok = 1'b0;
        end
        if (o_comb[lane].comb.index != '0
            && !(known && road == o_comb[lane].comb.road && index + 1'b1 == o_comb[lane].comb.index))
        begin
          index_ok = 1'b0;
        end
        if (known && road == o_comb[lane].comb.road && o_comb[lane].comb.index == '0) begin
          index_ok = 1'b0;
        end
        road  = o_comb[lane].comb.road;
        index = o_comb[lane].comb.index;
        known = 1'b1;
      end else begin
        gap = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_lane_r  <= '0;
      prev_valid_r <= 1'b0;
      prev_road_r  <= '0;
      prev_index_r <= '0;
    end else begin
      for (int i = 0; i < LANES; i++) begin
        logic [LANE_W-1:0] lane;
        lane = next_lane_r + LANE_W'(i);
        if (o_comb[lane].valid) begin
          prev_valid_r <= 1'b1;
          prev_road_r  <= o_comb[lane].comb.road;
          prev_index_r <= o_comb[lane].comb.index;
        end
      end
      if (o_report.valid) begin
        next_lane_r  <= '0;
        prev_valid_r <= 1'b0;
      end else begin
        next_lane_r <= next_lane_r + LANE_W'(COMB_COUNT_W'(beat_count(o_comb)));
      end
    end
  end

  function automatic int beat_count(input comb_beat_t [LANES-1:0] beats);
    int count;
    count = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      count += int'(beats[lane].valid);
    end
    return count;
  endfunction

  a_lane_rotation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rotation_ok)
  else $error("combinations left the lane rotation");

  a_index_consecutive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) index_ok)
  else $error("combination indices of a road not consecutive");

  a_last_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_comb[0].last |-> beat_count(
      o_comb
  ) == 0 && o_report.valid)
  else $error("event end shares its cycle with combinations");

  a_issue_on_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_count(o_comb) != 0 |-> i_comb_ready)
  else $error("combination issued without ready");

  a_head_within_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tail - head_r <= PTR_W'(POOL_BUFFERS))
  else $error("enumerator head past the pool tail");

  a_issued_below_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issued_r == '0 || issued_r < i_info[BUFFER_W'(head_r)].combs)
  else $error("enumerator index past the road grant");
`endif

endmodule
