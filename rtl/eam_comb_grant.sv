// Grant stage of the combination builder: event cap in road order and road queue entries.
module eam_comb_grant
  import eam_pkg::*;
  import eam_comb_pkg::*;
#(
    parameter int LANES = 4,
    parameter int COMB_CAP = 512
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  counted_beat_t                       i_counted,
    input  logic          [          SLOTS-1:0] i_abort,
    output logic          [ROADS_PER_CYCLE-1:0] o_push,
    output road_desc_t    [ROADS_PER_CYCLE-1:0] o_push_desc,
    output logic                                o_beat_done,
    output logic          [     EV_STROBES-1:0] o_event_strobe
);

  // ==========================================================================
  // GRANTS
  // ==========================================================================
  logic [COMB_COUNT_W-1:0] remaining_r;
  logic [COMB_COUNT_W-1:0] remaining_nxt;
  logic road_cap_r;
  logic road_cap_nxt;
  logic comb_cap_r;
  logic comb_cap_nxt;
  logic aborted;
  logic [ROADS_PER_CYCLE-1:0][GRANT_W-1:0] grant;
  logic [ROADS_PER_CYCLE-1:0][COMB_COUNT_W-1:0] first;  // within the event
  logic [COMB_COUNT_W-1:0] stop;
  logic [ROADS_PER_CYCLE-1:0] cut;
  logic [ROADS_PER_CYCLE-1:0] truncated;
  logic [ROADS_PER_CYCLE-1:0] unfittable;

  assign aborted = i_abort[i_counted.slot];

  always_comb begin
    logic [COMB_COUNT_W-1:0] left;
    left = remaining_r;
    for (int k = 0; k < ROADS_PER_CYCLE; k++) begin
      logic [GRANT_W-1:0] want;
      want = i_counted.road[k].valid ? i_counted.road[k].combs : '0;
      first[k] = COMB_COUNT_W'(COMB_CAP) - left;
      if (aborted) begin
        grant[k] = '0;
      end else if (COMB_COUNT_W'(want) > left) begin
        grant[k] = GRANT_W'(left);
      end else begin
        grant[k] = want;
      end
      cut[k] = !aborted && grant[k] != want;
      left -= COMB_COUNT_W'(grant[k]);
      truncated[k]  = i_counted.valid && i_counted.road[k].valid && i_counted.road[k].truncated;
      unfittable[k] = i_counted.valid && i_counted.road[k].valid && i_counted.road[k].unfittable;
    end
    stop = COMB_COUNT_W'(COMB_CAP) - left;
    remaining_nxt = remaining_r;
    road_cap_nxt = road_cap_r;
    comb_cap_nxt = comb_cap_r;
    if (i_counted.valid) begin
      remaining_nxt = left;
      road_cap_nxt  = road_cap_r || (|truncated);
      comb_cap_nxt  = comb_cap_r || (|cut);
      if (i_counted.last) begin
        remaining_nxt = COMB_COUNT_W'(COMB_CAP);
        road_cap_nxt  = 1'b0;
        comb_cap_nxt  = 1'b0;
      end
    end
  end

  // ==========================================================================
  // QUEUE ENTRIES
  // ==========================================================================
  // The entries carry the index within the event here, and the running index from the next
  // register on
  logic [ROADS_PER_CYCLE-1:0] push_nxt;
  road_desc_t [ROADS_PER_CYCLE-1:0] desc_nxt;
  logic [ROADS_PER_CYCLE-1:0] push_r;
  road_desc_t [ROADS_PER_CYCLE-1:0] desc_r;
  logic last_r;
  logic [COMB_COUNT_W-1:0] stop_r;
  logic beat_done_r;

  always_comb begin
    int entry;
    entry = 0;
    push_nxt = '0;
    desc_nxt = '0;
    for (int k = 0; k < ROADS_PER_CYCLE; k++) begin
      if (i_counted.valid && grant[k] != '0) begin
        push_nxt[entry] = 1'b1;
        desc_nxt[entry].has_road = 1'b1;
        desc_nxt[entry].slot = i_counted.slot;
        desc_nxt[entry].road = i_counted.road[k].road;
        desc_nxt[entry].combs = grant[k];
        desc_nxt[entry].first = INDEX_W'(first[k]);
        desc_nxt[entry].layer = i_counted.road[k].layer;
        entry++;
      end
    end
    if (i_counted.valid && i_counted.last) begin
      if (entry == 0) begin
        push_nxt[0] = 1'b1;
        desc_nxt[0].slot = i_counted.slot;
        desc_nxt[0].first = INDEX_W'(stop);
        entry = 1;
      end
      desc_nxt[entry-1].last = 1'b1;
      desc_nxt[entry-1].road_comb_cap = road_cap_r || (|truncated);
      desc_nxt[entry-1].comb_cap = comb_cap_r || (|cut);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      remaining_r <= COMB_COUNT_W'(COMB_CAP);
      road_cap_r <= 1'b0;
      comb_cap_r <= 1'b0;
      push_r <= '0;
      last_r <= 1'b0;
      beat_done_r <= 1'b0;
    end else begin
      remaining_r <= remaining_nxt;
      road_cap_r <= road_cap_nxt;
      comb_cap_r <= comb_cap_nxt;
      push_r <= push_nxt;
      last_r <= i_counted.valid && i_counted.last;
      beat_done_r <= i_counted.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    desc_r <= desc_nxt;
    stop_r <= stop;
  end

  // ==========================================================================
  // RUNNING INDEX
  // ==========================================================================
  // Combinations are numbered on across events, and each event starts at the group after the
  // previous event's last, so an event without combinations takes no group. The event's base is
  // added a register after the grants, to keep the adds off the cap chain.
  logic [INDEX_W-1:0] base_r;
  logic [INDEX_W-1:0] base_stop;
  logic [ROADS_PER_CYCLE-1:0] push_out_r;
  road_desc_t [ROADS_PER_CYCLE-1:0] desc_out_r;
  road_desc_t [ROADS_PER_CYCLE-1:0] desc_out_nxt;
  logic beat_done_out_r;

  assign base_stop = base_r + INDEX_W'(stop_r);

  always_comb begin
    for (int k = 0; k < ROADS_PER_CYCLE; k++) begin
      desc_out_nxt[k] = desc_r[k];
      desc_out_nxt[k].first = base_r + desc_r[k].first;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r <= '0;
      push_out_r <= '0;
      beat_done_out_r <= 1'b0;
    end else begin
      if (last_r) begin
        base_r <= (base_stop + INDEX_W'(LANES - 1)) & ~INDEX_W'(LANES - 1);
      end
      push_out_r <= push_r;
      beat_done_out_r <= beat_done_r;
    end
  end

  always_ff @(posedge i_clk) begin
    desc_out_r <= desc_out_nxt;
  end

  assign o_push = push_out_r;
  assign o_push_desc = desc_out_r;
  assign o_beat_done = beat_done_out_r;

  // ==========================================================================
  // EVENT STROBES
  // ==========================================================================
  // Once per event, because two roads of a beat can both hit a cap and a counter takes one
  // increment per cycle
  logic unfittable_seen_r;
  logic comb_cap_strobe_r;
  logic truncated_strobe_r;
  logic unfittable_strobe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unfittable_seen_r   <= 1'b0;
      comb_cap_strobe_r   <= 1'b0;
      truncated_strobe_r  <= 1'b0;
      unfittable_strobe_r <= 1'b0;
    end else begin
      if (i_counted.valid) begin
        unfittable_seen_r <= !i_counted.last && (unfittable_seen_r || (|unfittable));
      end
      comb_cap_strobe_r   <= i_counted.valid && !comb_cap_r && (|cut);
      truncated_strobe_r  <= i_counted.valid && !road_cap_r && (|truncated);
      unfittable_strobe_r <= i_counted.valid && !unfittable_seen_r && (|unfittable);
    end
  end

  always_comb begin
    o_event_strobe = '0;
    o_event_strobe[EV_COMB_CAP] = comb_cap_strobe_r;
    o_event_strobe[EV_ROAD_COMB_CAP] = truncated_strobe_r;
    o_event_strobe[EV_UNFITTABLE_ROAD] = unfittable_strobe_r;
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_push_order :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) push_r[1] |-> push_r[0])
  else $error("second queue entry without the first");

  a_grant_within_cap :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) remaining_r <= COMB_COUNT_W'(COMB_CAP))
  else $error("remaining combinations above the cap");

  a_base_group :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) (base_r & INDEX_W'(LANES - 1)) == '0)
  else $error("event does not start at a group");

  a_end_entry :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) last_r |=> o_push[0] && o_push_desc[o_push[1]].last &&
      o_push_desc[o_push[1]].first + INDEX_W'(o_push_desc[o_push[1]].combs) == $past(
      base_stop
  ))
  else $error("event end entry missing or not at the event's stop index");

  a_end_last :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) o_push[1] |-> !o_push_desc[0].last)
  else $error("event end ahead of a road of its beat");

  a_grant_order :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_counted.valid && grant[0] != i_counted.road[0].combs && !aborted &&
      i_counted.road[0].valid |-> grant[1] == '0)
  else $error("road granted after a cut road");
`endif

endmodule
