// Duplicate removal: up to four fitted tracks per cycle into a double-buffered keep list.
module eam_dup
  import eam_pkg::*;
#(
    parameter int LANES = 4
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  track_beat_t   [     LANES-1:0] i_track,
    output logic                           o_comb_ready,
    input  snapshot_t     [     SLOTS-1:0] i_snapshot,
    input  logic          [     SLOTS-1:0] i_abort,
    output track_beat_t                    o_track,
    input  logic                           i_track_ready,
    output stage_report_t                  o_report,
    output logic          [EV_STROBES-1:0] o_event_strobe
);

  localparam int LANE_W = LANES > 1 ? $clog2(LANES) : 1;
  // Four entries more than the cap are preallocated every cycle, four more
  // cover the entries preallocated in the previous cycle.
  localparam int ENTRIES = TRACK_CAP + 2 * LANES;
  localparam int COUNT_W = $clog2(ENTRIES + 1);
  localparam int FIFO_DEPTH = 32;
  localparam int FIFO_PTR_W = $clog2(FIFO_DEPTH);
  // Ready register, comb output register, fitter, input register and FIFO write
  localparam int IN_FLIGHT = FIT_LATENCY + 4;
  localparam int PREFETCH_DEPTH = 4;
  localparam int PREFETCH_PTR_W = $clog2(PREFETCH_DEPTH);
  localparam int BANKS = 2;
  localparam int SHARED_W = $clog2(LAYERS + 1);

  typedef struct packed {
    logic [LAYERS-1:0] present;
    logic [LAYERS-1:0][STUB_IDX_W-1:0] stub;
  } stubs_t;

  typedef struct packed {
    logic [ROAD_ID_W-1:0] road;
    logic [COMB_IDX_W-1:0] index;
    logic [SET_W-1:0] set;
    logic left_out;
    stubs_t stubs;
    logic [FIT_PARAMS-1:0][FIT_W-1:0] param;
    logic [FIT_W-1:0] chi2;
  } cand_t;

  typedef struct packed {
    logic last;
    logic [SLOT_W-1:0] slot;
    logic [LANES-1:0] valid;
    cand_t [LANES-1:0] cand;
  } group_t;
  localparam int GROUP_W = $bits(group_t);

  function automatic logic is_dup(input stubs_t a, input stubs_t b, input logic [2:0] threshold);
    logic [SHARED_W-1:0] shared = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (a.present[layer] && b.present[layer] && a.stub[layer] == b.stub[layer]) begin
        shared = shared + SHARED_W'(1);
      end
    end
    return threshold != '0 && shared >= threshold;
  endfunction

  // ==========================================================================
  // INPUT REGISTER
  // ==========================================================================
  logic [LANES-1:0] in_valid_r;
  logic in_last_r;
  track_t [LANES-1:0] in_track_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= '0;
      in_last_r  <= 1'b0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        in_valid_r[lane] <= i_track[lane].valid;
      end
      in_last_r <= i_track[0].last;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_track[lane].valid || (lane == 0 && i_track[lane].last)) begin
        in_track_r[lane] <= i_track[lane].track;
      end
    end
  end

  // ==========================================================================
  // COMBINATION ORDER AND LEFT-OUT RULE
  // ==========================================================================
  logic [LANE_W-1:0] start_r;
  logic [LANE_W-1:0] start_nxt;
  logic [ROAD_ID_W-1:0] road_r;
  logic [ROAD_ID_W-1:0] road_nxt;
  logic road_full_r;  // a full combination of road_r passed
  logic road_full_nxt;
  logic road_seen_r;
  logic road_seen_nxt;
  logic [LANES-1:0] ordered_valid;
  track_t [LANES-1:0] ordered;
  group_t group_in;
  logic group_push;
  logic event_end_in;

  assign event_end_in = in_last_r;

  always_comb begin
    for (int n = 0; n < LANES; n++) begin
      ordered_valid[n] = in_valid_r[(32'(start_r)+n)%LANES];
      ordered[n] = in_track_r[(32'(start_r)+n)%LANES];
    end
  end

  always_comb begin
    start_nxt = start_r;
    road_nxt = road_r;
    road_full_nxt = road_full_r;
    road_seen_nxt = road_seen_r;
    group_in = '0;
    group_in.last = event_end_in;
    group_in.slot = in_track_r[0].slot;
    for (int n = 0; n < LANES; n++) begin
      group_in.cand[n].road = ordered[n].road;
      group_in.cand[n].index = ordered[n].index;
      group_in.cand[n].set = ordered[n].set;
      group_in.cand[n].left_out = ordered[n].left_out;
      group_in.cand[n].stubs = '{present: ordered[n].present, stub: ordered[n].stub};
      group_in.cand[n].param = ordered[n].param;
      group_in.cand[n].chi2 = ordered[n].chi2;
      if (ordered_valid[n]) begin
        group_in.slot = ordered[n].slot;
        start_nxt = LANE_W'((32'(start_r) + n + 1) % LANES);
        if (!road_seen_nxt || ordered[n].road != road_nxt) begin
          road_nxt = ordered[n].road;
          road_full_nxt = 1'b0;
          road_seen_nxt = 1'b1;
        end
        group_in.valid[n] = ordered[n].pass && (!ordered[n].left_out || !road_full_nxt);
        if (ordered[n].pass && !ordered[n].left_out) begin
          road_full_nxt = 1'b1;
        end
      end
    end
    if (event_end_in) begin
      start_nxt = '0;
      road_seen_nxt = 1'b0;
      road_full_nxt = 1'b0;
    end
  end

  assign group_push = event_end_in || group_in.valid != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r <= '0;
      road_r <= '0;
      road_full_r <= 1'b0;
      road_seen_r <= 1'b0;
    end else begin
      start_r <= start_nxt;
      road_r <= road_nxt;
      road_full_r <= road_full_nxt;
      road_seen_r <= road_seen_nxt;
    end
  end

  // ==========================================================================
  // INPUT FIFO
  // ==========================================================================
  logic [FIFO_PTR_W-1:0] fifo_write_r;
  logic [FIFO_PTR_W-1:0] fifo_read_r;
  logic [FIFO_PTR_W:0] fifo_count_r;
  logic fifo_read;
  logic fifo_read_inflight_r;
  group_t fifo_out;
  logic comb_ready_r;

  group_t prefetch_q[PREFETCH_DEPTH];
  logic [PREFETCH_PTR_W-1:0] prefetch_write_r;
  logic [PREFETCH_PTR_W-1:0] prefetch_read_r;
  logic [PREFETCH_PTR_W:0] prefetch_count_r;
  logic prefetch_pop;

  // Reads are issued without looking at this cycle's pop, so the prefetch
  // queue is one entry deeper than a read round trip needs.
  assign fifo_read = fifo_count_r != '0
      && 32'(prefetch_count_r) + 32'(fifo_read_inflight_r) < PREFETCH_DEPTH;

  eam_ram_1r1w #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(GROUP_W)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_re   (fifo_read),
      .i_raddr(fifo_read_r),
      .o_rdata(fifo_out),
      .i_we   (group_push),
      .i_waddr(fifo_write_r),
      .i_wdata(group_in)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_write_r <= '0;
      fifo_read_r <= '0;
      fifo_count_r <= '0;
      fifo_read_inflight_r <= 1'b0;
      comb_ready_r <= 1'b0;
    end else begin
      if (group_push) begin
        fifo_write_r <= fifo_write_r + 1'b1;
      end
      if (fifo_read) begin
        fifo_read_r <= fifo_read_r + 1'b1;
      end
      fifo_count_r <= fifo_count_r + (FIFO_PTR_W + 1)'(group_push) - (FIFO_PTR_W + 1)'(fifo_read);
      fifo_read_inflight_r <= fifo_read;
      comb_ready_r <= 32'(fifo_count_r) + IN_FLIGHT <= FIFO_DEPTH;
    end
  end

  assign o_comb_ready = comb_ready_r;

  always_ff @(posedge i_clk) begin
    if (fifo_read_inflight_r) begin
      prefetch_q[prefetch_write_r] <= fifo_out;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefetch_write_r <= '0;
      prefetch_read_r  <= '0;
      prefetch_count_r <= '0;
    end else begin
      if (fifo_read_inflight_r) begin
        prefetch_write_r <= prefetch_write_r + 1'b1;
      end
      if (prefetch_pop) begin
        prefetch_read_r <= prefetch_read_r + 1'b1;
      end
      prefetch_count_r <= prefetch_count_r + (PREFETCH_PTR_W + 1)'(fifo_read_inflight_r)
          - (PREFETCH_PTR_W + 1)'(prefetch_pop);
    end
  end

  // ==========================================================================
  // KEEP LIST BANKS
  // ==========================================================================
  // Entries are flops: every entry is compared with four tracks per cycle and
  // up to four entries are written per cycle.
  cand_t entry_r[BANKS][ENTRIES];
  logic [BANKS-1:0][ENTRIES-1:0] valid_r;
  logic [BANKS-1:0][ENTRIES-1:0] valid_nxt;
  logic [ENTRIES-1:0] older_r[BANKS][ENTRIES];  // older_r[b][i][j]: j was appended before i
  logic fill_r;  // bank that the current event fills
  logic drain_busy_r;
  logic [SLOT_W-1:0] drain_slot_r;
  logic [ENTRIES-1:0] fill_valid;
  logic [ENTRIES-1:0] drain_valid;
  cand_t fill_entry[ENTRIES];

  assign fill_valid  = valid_r[fill_r];
  assign drain_valid = valid_r[!fill_r];

  always_comb begin
    for (int k = 0; k < ENTRIES; k++) begin
      fill_entry[k] = entry_r[fill_r][k];
    end
  end

  // ==========================================================================
  // COMPARE STAGE
  // ==========================================================================
  group_t cmp_group;
  logic cmp_valid;
  logic [2:0] cmp_threshold;
  logic [LANES-1:0][ENTRIES-1:0] cmp_dup;
  logic [LANES-1:0][ENTRIES-1:0] cmp_better;
  logic [LANES-1:0][LANES-1:0] cmp_pair_dup;  // [n][m], m earlier in the same group
  logic [LANES-1:0][LANES-1:0] cmp_pair_better;
  logic [LANES-1:0][LANES-1:0] cross_dup;  // [n][m], m in the resolve stage
  logic [LANES-1:0][LANES-1:0] cross_better;

  logic res_valid_r;
  logic res_last_r;
  logic [SLOT_W-1:0] res_slot_r;
  cand_t [LANES-1:0] res_cand_r;

  assign cmp_group = prefetch_q[prefetch_read_r];
  assign cmp_valid = prefetch_count_r != '0;
  assign cmp_threshold = i_snapshot[cmp_group.slot].dup_threshold;

  always_comb begin
    for (int n = 0; n < LANES; n++) begin
      for (int k = 0; k < ENTRIES; k++) begin
        cmp_dup[n][k] = is_dup(cmp_group.cand[n].stubs, fill_entry[k].stubs, cmp_threshold);
        cmp_better[n][k] = fill_entry[k].chi2 <= cmp_group.cand[n].chi2;
      end
      for (int m = 0; m < LANES; m++) begin
        cmp_pair_dup[n][m] = m < n &&
            is_dup(cmp_group.cand[n].stubs, cmp_group.cand[m].stubs, cmp_threshold);
        cmp_pair_better[n][m] = cmp_group.cand[m].chi2 <= cmp_group.cand[n].chi2;
        cross_dup[n][m] = is_dup(cmp_group.cand[n].stubs, res_cand_r[m].stubs, cmp_threshold);
        cross_better[n][m] = res_cand_r[m].chi2 <= cmp_group.cand[n].chi2;
      end
    end
  end

  // ==========================================================================
  // RESOLVE STAGE
  // ==========================================================================
  logic [LANES-1:0] pending_r;
  logic [LANES-1:0][ENTRIES-1:0] dup_r;  // duplicates among the fill bank's entries
  logic [LANES-1:0][ENTRIES-1:0] better_r;  // entry chi-square lower or equal
  logic [LANES-1:0][LANES-1:0] pair_dup_r;
  logic [LANES-1:0][LANES-1:0] pair_better_r;
  logic [LANES-1:0][ENTRIES-1:0] free_r;  // entry preallocated to each position
  logic careful_r;  // the list may reach the cap within one group
  logic event_cap_r;
  logic event_abort_r;

  logic [COUNT_W-1:0] fill_count;
  logic abort_now;
  logic [LANES-1:0] take;
  logic [LANES-1:0] appended;
  logic [ENTRIES-1:0] removed;
  logic [ENTRIES-1:0] written;
  logic cap_now;
  logic stop;
  logic [COUNT_W-1:0] kept_before;
  logic [ENTRIES-1:0] dups;
  logic hit;
  logic win;
  logic full;
  logic keep;
  logic group_done;
  logic close_event;
  logic res_advance;

  assign fill_count = COUNT_W'($countones(fill_valid));
  assign abort_now  = i_abort[res_slot_r];

  // Tracks of the group are resolved in order against the list as left by the
  // tracks before them. Near the cap a group stops after its first track that
  // removes entries, so that the count stays exact without a popcount here.
  always_comb begin
    removed = '0;
    appended = '0;
    take = '0;
    cap_now = 1'b0;
    stop = 1'b0;
    kept_before = '0;
    dups = '0;
    hit = 1'b0;
    win = 1'b0;
    full = 1'b0;
    keep = 1'b0;
    for (int n = 0; n < LANES; n++) begin
      take[n] = res_valid_r && pending_r[n] && !stop;
      dups = fill_valid & ~removed & dup_r[n];
      hit = |dups;
      win = |(dups & better_r[n]);
      for (int m = 0; m < n; m++) begin
        if (appended[m] && pair_dup_r[n][m]) begin
          hit = 1'b1;
          if (pair_better_r[n][m]) begin
            win = 1'b1;
          end
        end
      end
      full = careful_r && fill_count + kept_before == COUNT_W'(TRACK_CAP);
      keep = take[n] && !abort_now && !win && !(full && !hit);
      if (take[n] && !abort_now && !win && !hit && full) begin
        cap_now = 1'b1;
      end
      if (keep) begin
        removed = removed | dups;
        for (int m = 0; m < n; m++) begin
          if (pair_dup_r[n][m]) begin
            appended[m] = 1'b0;
          end
        end
        appended[n] = 1'b1;
        kept_before = kept_before + COUNT_W'(1);
        if (hit && careful_r) begin
          stop = 1'b1;
        end
      end
    end
  end

  always_comb begin
    written = '0;
    for (int n = 0; n < LANES; n++) begin
      if (appended[n]) begin
        written = written | free_r[n];
      end
    end
  end

  assign group_done   = res_valid_r && (pending_r & ~take) == '0;
  assign close_event  = group_done && res_last_r && !drain_busy_r;
  assign res_advance  = !res_valid_r || (group_done && (!res_last_r || close_event));
  assign prefetch_pop = res_advance && cmp_valid;

  // Next cycle's preallocation avoids this cycle's, because those entries may
  // be written now.
  logic [LANES-1:0][ENTRIES-1:0] free_nxt;
  logic [ENTRIES-1:0] free_mask;

  always_comb begin
    free_mask = ~fill_valid;
    for (int n = 0; n < LANES; n++) begin
      free_mask = free_mask & ~free_r[n];
    end
    for (int n = 0; n < LANES; n++) begin
      free_nxt[n] = free_mask & (~free_mask + ENTRIES'(1));
      free_mask   = free_mask & ~free_nxt[n];
    end
  end

  // Resolve-stage masks follow the entries written this cycle: a written
  // entry's compare bit is replaced by the pair bit of the track written there.
  logic [LANES-1:0][ENTRIES-1:0] dup_nxt;
  logic [LANES-1:0][ENTRIES-1:0] better_nxt;

  always_comb begin
    for (int n = 0; n < LANES; n++) begin
      if (res_advance) begin
        dup_nxt[n] = cmp_dup[n] & ~written;
        better_nxt[n] = cmp_better[n] & ~written;
      end else begin
        dup_nxt[n] = dup_r[n] & ~written;
        better_nxt[n] = better_r[n] & ~written;
      end
      for (int m = 0; m < LANES; m++) begin
        if (appended[m]) begin
          if (res_advance ? cross_dup[n][m] : pair_dup_r[n][m]) begin
            dup_nxt[n] = dup_nxt[n] | free_r[m];
          end
          if (res_advance ? cross_better[n][m] : pair_better_r[n][m]) begin
            better_nxt[n] = better_nxt[n] | free_r[m];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r <= 1'b0;
      pending_r <= '0;
      careful_r <= 1'b1;
      event_cap_r <= 1'b0;
      event_abort_r <= 1'b0;
      free_r <= '0;
    end else begin
      if (res_advance) begin
        res_valid_r <= cmp_valid;
        pending_r   <= cmp_valid ? cmp_group.valid : '0;
      end else begin
        pending_r <= pending_r & ~take;
      end
      careful_r <= 32'(fill_count) + 2 * LANES > TRACK_CAP;
      free_r <= free_nxt;
      if (close_event) begin
        event_cap_r   <= 1'b0;
        event_abort_r <= 1'b0;
      end else begin
        if (cap_now) begin
          event_cap_r <= 1'b1;
        end
        if (res_valid_r && abort_now) begin
          event_abort_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (res_advance && cmp_valid) begin
      res_last_r <= cmp_group.last;
      res_slot_r <= cmp_group.slot;
      res_cand_r <= cmp_group.cand;
      pair_dup_r <= cmp_pair_dup;
      pair_better_r <= cmp_pair_better;
    end
    dup_r <= dup_nxt;
    better_r <= better_nxt;
  end

  // ==========================================================================
  // KEEP LIST UPDATE
  // ==========================================================================
  logic [ENTRIES-1:0] drain_head;
  logic drain_take;
  logic drain_end;
  logic out_free;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      if (1'(bank) == fill_r) begin
        valid_nxt[bank] = (valid_r[bank] & ~removed) | written;
      end else begin
        valid_nxt[bank] = valid_r[bank] & ~(drain_take ? drain_head : '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      fill_r <= 1'b0;
      drain_busy_r <= 1'b0;
      drain_slot_r <= '0;
    end else begin
      valid_r <= valid_nxt;
      if (close_event) begin
        fill_r <= !fill_r;
        drain_busy_r <= 1'b1;
        drain_slot_r <= res_slot_r;
      end else if (drain_end) begin
        drain_busy_r <= 1'b0;
      end
    end
  end

  // Entries preallocated to positions before n
  function automatic logic [ENTRIES-1:0] older_mask(input int n);
    logic [ENTRIES-1:0] mask = '0;
    for (int m = 0; m < LANES; m++) begin
      if (m < n) begin
        mask = mask | free_r[m];
      end
    end
    return mask;
  endfunction

  // Entry contents and age rows; a written entry becomes younger than every
  // entry in the list and every track appended before it in this cycle.
  always_ff @(posedge i_clk) begin
    for (int n = 0; n < LANES; n++) begin
      for (int k = 0; k < ENTRIES; k++) begin
        if (appended[n] && free_r[n][k]) begin
          entry_r[fill_r][k] <= res_cand_r[n];
        end
      end
    end
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = 0; j < ENTRIES; j++) begin
        if (written[j] && !written[i]) begin
          older_r[fill_r][i][j] <= 1'b0;
        end
      end
    end
    for (int n = 0; n < LANES; n++) begin
      for (int k = 0; k < ENTRIES; k++) begin
        if (appended[n] && free_r[n][k]) begin
          older_r[fill_r][k] <= fill_valid | (written & older_mask(n));
        end
      end
    end
  end


  // ==========================================================================
  // DRAIN
  // ==========================================================================
  track_beat_t out_r;
  cand_t head_entry;

  assign out_free = !(out_r.valid || out_r.last) || i_track_ready;

  always_comb begin
    head_entry = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      drain_head[i] = drain_valid[i] && (older_r[!fill_r][i] & drain_valid) == '0;
      if (drain_head[i]) begin
        head_entry = head_entry | entry_r[!fill_r][i];
      end
    end
  end

  assign drain_take = drain_busy_r && out_free && drain_valid != '0;
  assign drain_end  = drain_busy_r && out_free && drain_valid == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r.valid <= 1'b0;
      out_r.last  <= 1'b0;
    end else if (out_free) begin
      out_r.valid <= drain_take;
      out_r.last  <= drain_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (drain_take || drain_end) begin
      out_r.track.slot <= drain_slot_r;
      out_r.track.road <= head_entry.road;
      out_r.track.index <= head_entry.index;
      out_r.track.set <= head_entry.set;
      out_r.track.left_out <= head_entry.left_out;
      out_r.track.present <= head_entry.stubs.present;
      out_r.track.stub <= head_entry.stubs.stub;
      out_r.track.param <= head_entry.param;
      out_r.track.chi2 <= head_entry.chi2;
      out_r.track.pass <= 1'b1;
    end
  end

  assign o_track = out_r;

  // ==========================================================================
  // REPORT
  // ==========================================================================
  stage_report_t report_r;
  logic [EV_STROBES-1:0] strobe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_r <= '0;
      strobe_r <= '0;
    end else begin
      report_r <= '0;
      strobe_r <= '0;
      if (close_event) begin
        report_r.valid <= 1'b1;
        report_r.slot <= res_slot_r;
        report_r.status[ST_TRACK_CAP] <= event_cap_r;
        report_r.status[ST_DUP_DEADLINE] <= event_abort_r || abort_now;
        report_r.count <= COMB_COUNT_W'(fill_count);
        strobe_r[EV_TRACK_CAP] <= event_cap_r;
      end
    end
  end

  assign o_report = report_r;
  assign o_event_strobe = strobe_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  logic [LANES-1:0] in_valid;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      in_valid[lane] = i_track[lane].valid;
    end
  end

  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      group_push |-> 32'(fifo_count_r) < FIFO_DEPTH)
  else $error("track FIFO overflow: comb issued without room");

  a_prefetch_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(prefetch_count_r) + 32'(fifo_read_inflight_r) <= PREFETCH_DEPTH)
  else $error("prefetch queue overflow");

  a_last_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_track[0].last |-> in_valid == '0)
  else $error("event end shares its cycle with tracks");

  a_list_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'($countones(fill_valid)) <= TRACK_CAP)
  else $error("keep list holds more than %0d tracks", TRACK_CAP);

  a_free_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (written & fill_valid & ~removed) == '0)
  else $error("track written over a kept entry");

  for (genvar n = 0; n < LANES; n++) begin : g_free_check
    a_free_one_hot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) res_valid_r |-> $onehot(free_r[n]))
    else $error("no free entry preallocated for position %0d", n);
  end

  a_drain_one_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drain_busy_r && drain_valid != '0 |-> $onehot(
      drain_head
  ))
  else $error("age order of the drained list is broken");

  a_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_track.valid || o_track.last) && !i_track_ready |=> $stable(
      o_track
  ))
  else $error("kept track changed while not taken");
`endif

endmodule
