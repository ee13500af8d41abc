// Resolve stage of duplicate removal: keep decisions for a group of up to four tracks per cycle.
module eam_dup_resolve
  import eam_pkg::*;
  import eam_dup_pkg::*;
#(
    parameter int LANES   = 4,
    parameter int ENTRIES = TRACK_CAP + 2 * LANES
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    // Compare stage
    input  logic                                        i_group_valid,
    input  logic                                        i_group_last,
    input  logic          [    SLOT_W-1:0]              i_group_slot,
    input  logic          [     LANES-1:0]              i_group_lanes,
    input  cand_t         [     LANES-1:0]              i_group_cand,
    input  logic          [     LANES-1:0][ENTRIES-1:0] i_dup,
    input  logic          [     LANES-1:0][ENTRIES-1:0] i_better,
    input  logic          [     LANES-1:0][  LANES-1:0] i_pair_dup,      // [n][m], m earlier
    input  logic          [     LANES-1:0][  LANES-1:0] i_pair_better,
    input  logic          [     LANES-1:0][  LANES-1:0] i_cross_dup,     // [n][m], m in this stage
    input  logic          [     LANES-1:0][  LANES-1:0] i_cross_better,
    output logic                                        o_advance,
    // Keep list
    input  logic          [   ENTRIES-1:0]              i_list_valid,
    input  logic          [     LANES-1:0][ENTRIES-1:0] i_free,
    input  logic                                        i_drain_busy,
    output logic          [     LANES-1:0]              o_write,
    output cand_t         [     LANES-1:0]              o_cand,
    output logic          [     LANES-1:0]              o_keep,
    output logic          [   ENTRIES-1:0]              o_removed,
    output logic                                        o_close,
    output logic          [    SLOT_W-1:0]              o_slot,
    output logic          [     SLOTS-1:0]              o_skip,
    // Event state
    input  logic          [     SLOTS-1:0]              i_abort,
    output stage_report_t                               o_report,
    output logic          [EV_STROBES-1:0]              o_event_strobe
);

  localparam int COUNT_W = $clog2(ENTRIES + 1);
  localparam int EARLIER = LANES > 1 ? LANES - 1 : 1;  // lanes whose removals a later lane sees
  localparam int SUBSETS = 2 ** (LANES - 1);  // sets of kept earlier lanes
  localparam int APPENDED_W = LANES > 1 ? $clog2(LANES) : 1;
  localparam int SETS = 2 ** LANES;  // sets of kept lanes

  // ==========================================================================
  // STAGE REGISTERS
  // ==========================================================================
  logic valid_r;
  logic last_r;
  logic [SLOT_W-1:0] slot_r;
  logic [LANES-1:0] lanes_r;  // tracks not yet resolved
  cand_t [LANES-1:0] cand_r;
  logic [LANES-1:0][ENTRIES-1:0] dup_r;  // duplicates among the fill bank's entries
  logic [LANES-1:0][ENTRIES-1:0] better_r;  // entry chi-square lower or equal
  logic [LANES-1:0][LANES-1:0] pair_dup_r;
  logic [LANES-1:0][LANES-1:0] pair_better_r;

  logic advance;
  logic close;
  logic marker_close;
  logic early_close;
  logic abort_now;
  logic skip_now;
  logic cut_now;

  // ==========================================================================
  // CLOSE
  // ==========================================================================
  // An event still open at its deadline is closed at once rather than at its
  // end marker, so that its kept tracks reach out in time however late comb
  // ends it. Its later groups and its marker are then skipped. Only an event
  // that has reached this stage is closed early, because the slot of an event
  // that has not is not known here yet.
  logic [SLOTS-1:0] abort_r;
  logic [SLOTS-1:0] skip_r;  // slots closed early whose marker has not passed
  logic [SLOTS-1:0] skip_nxt;
  logic started_r;  // a group of the open event has reached the stage
  logic stage_open;

  assign abort_now = i_abort[slot_r];
  assign skip_now = valid_r && skip_r[slot_r];
  assign cut_now = abort_now || skip_now;
  assign stage_open = valid_r && !skip_r[slot_r];
  assign marker_close = stage_open && last_r && !i_drain_busy;
  assign early_close = (started_r || stage_open) && !(stage_open && last_r) && abort_r[slot_r]
      && !i_drain_busy;
  assign close = marker_close || early_close;
  assign advance = !valid_r || !last_r || marker_close || skip_now;

  always_comb begin
    skip_nxt = skip_r;
    if (skip_now && last_r) begin
      skip_nxt[slot_r] = 1'b0;
    end
    if (early_close) begin
      skip_nxt[slot_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_r <= '0;
      skip_r <= '0;
      started_r <= 1'b0;
    end else begin
      abort_r <= i_abort;
      skip_r <= skip_nxt;
      started_r <= (started_r || stage_open) && !close;
    end
  end

  assign o_advance = advance;
  assign o_write   = lanes_r;
  assign o_cand    = cand_r;
  assign o_close   = close;
  assign o_slot    = slot_r;
  assign o_skip    = skip_r;

  // ==========================================================================
  // KEPT COUNT
  // ==========================================================================
  // The count of kept entries is held in a register, so that the cap decision
  // needs only the removals of this cycle, and those only up to LANES - 1. The
  // count after every set of kept lanes is worked out beside the lane chain,
  // and the chain's decision selects one of them.
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic [LANES-1:0][ENTRIES-1:0] live_dup;  // duplicates among the kept entries
  logic [SETS-1:0][ENTRIES-1:0] removed_by;
  logic [SETS-1:0][LANES-1:0] set_alive;
  logic [SETS-1:0][COUNT_W-1:0] set_count;  // count after the group if the set is kept
  logic [LANES-1:0] room;  // [d]: d entries below the cap

  // Thermometer sum saturated at LANES
  function automatic logic [LANES-1:0] count_add(input logic [LANES-1:0] low,
                                                 input logic [LANES-1:0] high);
    logic [LANES-1:0] sum = low | high;
    for (int n = 1; n < LANES; n++) begin
      for (int m = 0; m < n; m++) begin
        sum[n] = sum[n] | (low[m] & high[n-1-m]);
      end
    end
    return sum;
  endfunction

  // Bit n is set when more than n bits of the mask are set
  function automatic logic [LANES-1:0] count_low(input logic [ENTRIES-1:0] mask);
    logic [ENTRIES-1:0][LANES-1:0] count;
    for (int k = 0; k < ENTRIES; k++) begin
      count[k] = LANES'(mask[k]);
    end
    for (int span = 1; span < ENTRIES; span = span * 2) begin
      for (int k = 0; k + span < ENTRIES; k = k + 2 * span) begin
        count[k] = count_add(count[k], count[k+span]);
      end
    end
    return count[0];
  endfunction

  // The valid bits are applied once per lane here, because as a term of every
  // set below they gave each valid bit the load of all lanes.
  always_comb begin
    for (int n = 0; n < LANES; n++) begin
      live_dup[n] = dup_r[n] & i_list_valid;
    end
    for (int set = 0; set < SETS; set++) begin
      removed_by[set] = '0;
      for (int n = 0; n < LANES; n++) begin
        if (set[n]) begin
          removed_by[set] = removed_by[set] | live_dup[n];
        end
      end
      set_alive[set] = '0;
      for (int n = 0; n < LANES; n++) begin
        if (set[n]) begin
          set_alive[set] = (set_alive[set] & ~pair_dup_r[n]) | LANES'(1 << n);
        end
      end
      set_count[set] = count_r - COUNT_W'($countones(removed_by[set])) +
          COUNT_W'($countones(set_alive[set]));
    end
    for (int d = 0; d < LANES; d++) begin
      room[d] = 32'(count_r) + d == TRACK_CAP;
    end
  end

  // ==========================================================================
  // OUTCOMES FOR EVERY SET OF KEPT EARLIER TRACKS
  // ==========================================================================
  // Each subset s of the earlier lanes gives the entries it removes, whether a
  // later track hits or loses against the entries left and whether the cap is
  // reached. The lane chain below then only selects, so that the cap decision
  // is exact after any removals in the same cycle.
  logic [SUBSETS-1:0][ENTRIES-1:0] gone_mask;
  logic [SUBSETS-1:0][  LANES-1:0] gone;  // [s][r]: more than r entries removed
  logic [SUBSETS-1:0][  LANES-1:0] gone_exact;  // [s][r]: exactly r entries removed
  logic [SUBSETS-1:0][  LANES-1:0] full;  // [s][a]: count left plus a appended reaches the cap
  logic [  LANES-1:0][SUBSETS-1:0] hit_list;
  logic [  LANES-1:0][SUBSETS-1:0] win_list;  // a hit entry has lower or equal chi-square

  always_comb begin
    for (int s = 0; s < SUBSETS; s++) begin
      gone_mask[s] = '0;
      for (int m = 0; m < EARLIER; m++) begin
        if (s[m]) begin
          gone_mask[s] = gone_mask[s] | dup_r[m];
        end
      end
      gone[s] = count_low(removed_by[s]);
      gone_exact[s][0] = !gone[s][0];
      for (int r = 1; r < LANES; r++) begin
        gone_exact[s][r] = gone[s][r-1] && !gone[s][r];
      end
      for (int a = 0; a < LANES; a++) begin
        full[s][a] = 1'b0;
        for (int d = 0; d <= a; d++) begin
          if (room[d] && gone_exact[s][a-d]) begin
            full[s][a] = 1'b1;
          end
        end
      end
    end
    for (int n = 0; n < LANES; n++) begin
      for (int s = 0; s < SUBSETS; s++) begin
        hit_list[n][s] = |(live_dup[n] & ~gone_mask[s]);
        win_list[n][s] = |(live_dup[n] & better_r[n] & ~gone_mask[s]);
      end
    end
  end

  // ==========================================================================
  // LANE CHAIN
  // ==========================================================================
  logic [LANES-1:0] chain_keep;  // decision of each track unless the event is aborted
  logic [LANES-1:0] alive;  // kept and not removed by a later track of the group
  logic chain_cap;
  logic [EARLIER-1:0] subset;  // kept earlier lanes
  logic [APPENDED_W-1:0] appended;  // alive tracks before the lane
  logic hit;
  logic win;
  logic at_cap;
  logic cap_now;

  // The chain leaves out the deadline abort, which arrives late from the event
  // manager, and the abort clears its results afterwards.
  always_comb begin
    chain_keep = '0;
    alive = '0;
    chain_cap = 1'b0;
    subset = '0;
    appended = '0;
    hit = 1'b0;
    win = 1'b0;
    at_cap = 1'b0;
    for (int n = 0; n < LANES; n++) begin
      subset = '0;
      for (int m = 0; m < EARLIER; m++) begin
        if (m < n && chain_keep[m]) begin
          subset = subset | EARLIER'(1 << m);
        end
      end
      appended = APPENDED_W'($countones(alive));
      hit = hit_list[n][subset] || (alive & pair_dup_r[n]) != '0;
      win = win_list[n][subset] || (alive & pair_dup_r[n] & pair_better_r[n]) != '0;
      at_cap = full[subset][appended];
      chain_keep[n] = lanes_r[n] && !win && (hit || !at_cap);
      if (lanes_r[n] && !win && !hit && at_cap) begin
        chain_cap = 1'b1;
      end
      if (chain_keep[n]) begin
        alive = (alive & ~pair_dup_r[n]) | LANES'(1 << n);
      end
    end
  end

  always_comb begin
    o_removed = '0;
    for (int n = 0; n < LANES; n++) begin
      if (chain_keep[n]) begin
        o_removed = o_removed | live_dup[n];
      end
    end
    if (cut_now) begin
      o_removed = '0;
    end
  end

  assign cap_now = chain_cap && !cut_now;
  assign o_keep  = cut_now ? '0 : alive;

  // The fill bank is empty after a close, because a close waits for the
  // other bank to drain.
  always_comb begin
    if (close) begin
      count_nxt = '0;
    end else if (cut_now) begin
      count_nxt = count_r;
    end else begin
      count_nxt = set_count[chain_keep];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  // ==========================================================================
  // MASK UPKEEP
  // ==========================================================================
  // The compare stage saw the entries before this cycle's writes, so the bits
  // of a written entry are replaced by those of the track written there.
  logic [ENTRIES-1:0] written;
  logic [LANES-1:0][ENTRIES-1:0] dup_nxt;
  logic [LANES-1:0][ENTRIES-1:0] better_nxt;

  always_comb begin
    written = '0;
    for (int m = 0; m < LANES; m++) begin
      if (lanes_r[m]) begin
        written = written | i_free[m];
      end
    end
    for (int n = 0; n < LANES; n++) begin
      if (advance) begin
        dup_nxt[n] = i_dup[n] & ~written;
        better_nxt[n] = i_better[n] & ~written;
      end else begin
        dup_nxt[n] = dup_r[n] & ~written;
        better_nxt[n] = better_r[n] & ~written;
      end
      for (int m = 0; m < LANES; m++) begin
        if (lanes_r[m]) begin
          if (advance ? i_cross_dup[n][m] : pair_dup_r[n][m]) begin
            dup_nxt[n] = dup_nxt[n] | i_free[m];
          end
          if (advance ? i_cross_better[n][m] : pair_better_r[n][m]) begin
            better_nxt[n] = better_nxt[n] | i_free[m];
          end
        end
      end
    end
  end

  // A group resolves in one cycle. Only an event end waits here, for the
  // other bank to drain, and it carries no tracks.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      lanes_r <= '0;
    end else if (advance) begin
      valid_r <= i_group_valid;
      lanes_r <= i_group_valid ? i_group_lanes : '0;
    end else begin
      lanes_r <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance && i_group_valid) begin
      last_r <= i_group_last;
      slot_r <= i_group_slot;
      cand_r <= i_group_cand;
      pair_dup_r <= i_pair_dup;
      pair_better_r <= i_pair_better;
    end
    dup_r <= dup_nxt;
    better_r <= better_nxt;
  end

  // ==========================================================================
  // EVENT STATE AND REPORT
  // ==========================================================================
  logic event_cap_r;
  logic event_abort_r;
  stage_report_t report_r;
  logic [EV_STROBES-1:0] strobe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_cap_r <= 1'b0;
      event_abort_r <= 1'b0;
      report_r <= '0;
      strobe_r <= '0;
    end else begin
      report_r <= '0;
      strobe_r <= '0;
      if (close) begin
        event_cap_r <= 1'b0;
        event_abort_r <= 1'b0;
        report_r.valid <= 1'b1;
        report_r.slot <= slot_r;
        report_r.status[ST_TRACK_CAP] <= event_cap_r;
        report_r.status[ST_DUP_DEADLINE] <= event_abort_r || abort_now || early_close;
        report_r.count <= COMB_COUNT_W'(count_r);
        strobe_r[EV_TRACK_CAP] <= event_cap_r;
      end else begin
        if (cap_now) begin
          event_cap_r <= 1'b1;
        end
        if (stage_open && abort_now) begin
          event_abort_r <= 1'b1;
        end
      end
    end
  end

  assign o_report = report_r;
  assign o_event_strobe = strobe_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_end_alone :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) valid_r && last_r |-> lanes_r == '0)
  else $error("event end carries tracks");

  a_lanes_valid :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) lanes_r != '0 |-> valid_r)
  else $error("tracks without a group");

  a_count_mirror :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) 32'(count_r) == $countones(
      i_list_valid
  ))
  else $error("kept count differs from the valid bits");

  a_count_exact :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) 32'($countones(
      (i_list_valid & ~o_removed)
  )) + 32'($countones(
      o_keep
  )) <= TRACK_CAP)
  else $error("group leaves more than %0d tracks kept", TRACK_CAP);

  for (genvar n = 0; n < LANES; n++) begin : g_pair_check
    a_pair_earlier :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) lanes_r[n] |-> (pair_dup_r[n] >> n) == '0)
    else $error("lane %0d has a pair bit for itself or a later lane", n);
  end

  a_early_close_cut :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) early_close && lanes_r != '0 |-> cut_now)
  else $error("tracks kept in the cycle their event was closed at its deadline");

  a_skip_tracks_cut :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) skip_now |-> o_keep == '0)
  else $error("track of an event closed at its deadline kept");

  a_report_once :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) close |=> !close)
  else $error("event reported twice");
`endif

endmodule
