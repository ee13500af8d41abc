// Duplicate removal: up to four fitted tracks per cycle into a double-buffered keep list.
module eam_dup
  import eam_pkg::*;
  import eam_dup_pkg::*;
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
    input  logic                           i_discard_valid,
    input  logic          [    SLOT_W-1:0] i_discard_slot,
    output stage_report_t                  o_report,
    output logic          [EV_STROBES-1:0] o_event_strobe
);

  localparam int LANE_W = LANES > 1 ? $clog2(LANES) : 1;
  // Four entries more than the cap are preallocated every cycle, four more
  // cover the entries preallocated in the previous cycle.
  localparam int ENTRIES = TRACK_CAP + 2 * LANES;
  localparam int FIFO_DEPTH = 32;
  localparam int FIFO_PTR_W = $clog2(FIFO_DEPTH);
  // Ready register, comb read and output registers, fitter, input register, group register and
  // FIFO write
  localparam int IN_FLIGHT = FIT_LATENCY + 6;
  localparam int PREFETCH_DEPTH = 4;
  localparam int PREFETCH_PTR_W = $clog2(PREFETCH_DEPTH);

  typedef struct packed {
    logic last;
    logic [SLOT_W-1:0] slot;
    logic [LANES-1:0] valid;
    cand_t [LANES-1:0] cand;
  } group_t;
  localparam int GROUP_W = $bits(group_t);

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
      group_in.cand[n].five_param = ordered[n].five_param;
      group_in.cand[n].param4 = ordered[n].param4;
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

  // The ordered group is registered ahead of the FIFO, because the lane chain
  // above and the FIFO count together do not fit in one cycle. The group is
  // registered in every cycle and only its push is held, so that the lane
  // chain does not also drive the enable of all its bits.
  group_t group_r;
  logic   group_push_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_push_r <= 1'b0;
    end else begin
      group_push_r <= group_push;
    end
  end

  always_ff @(posedge i_clk) begin
    group_r <= group_in;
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
      .i_we   (group_push_r),
      .i_waddr(fifo_write_r),
      .i_wdata(group_r)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_write_r <= '0;
      fifo_read_r <= '0;
      fifo_count_r <= '0;
      fifo_read_inflight_r <= 1'b0;
      comb_ready_r <= 1'b0;
    end else begin
      if (group_push_r) begin
        fifo_write_r <= fifo_write_r + 1'b1;
      end
      if (fifo_read) begin
        fifo_read_r <= fifo_read_r + 1'b1;
      end
      fifo_count_r <= fifo_count_r + (FIFO_PTR_W + 1)'(group_push_r) - (FIFO_PTR_W + 1)'(fifo_read);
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
  cand_t [ENTRIES-1:0] fill_entry;
  cand_t [LANES-1:0] res_cand;
  logic res_advance;

  assign cmp_group = prefetch_q[prefetch_read_r];
  assign cmp_valid = prefetch_count_r != '0;
  assign cmp_threshold = i_snapshot[cmp_group.slot].dup_threshold;
  assign prefetch_pop = res_advance && cmp_valid;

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
        cross_dup[n][m] = is_dup(cmp_group.cand[n].stubs, res_cand[m].stubs, cmp_threshold);
        cross_better[n][m] = res_cand[m].chi2 <= cmp_group.cand[n].chi2;
      end
    end
  end

  // ==========================================================================
  // RESOLVE STAGE AND KEEP LIST
  // ==========================================================================
  logic [LANES-1:0] res_write;
  logic [LANES-1:0] res_keep;
  logic [ENTRIES-1:0] res_removed;
  logic res_close;
  logic [SLOT_W-1:0] res_slot;
  logic [SLOTS-1:0] res_skip;
  logic [ENTRIES-1:0] fill_valid;
  logic [LANES-1:0][ENTRIES-1:0] free;
  logic drain_busy;

  eam_dup_resolve #(
      .LANES  (LANES),
      .ENTRIES(ENTRIES)
  ) u_resolve (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_group_valid (cmp_valid),
      .i_group_last  (cmp_group.last),
      .i_group_slot  (cmp_group.slot),
      .i_group_lanes (cmp_group.valid),
      .i_group_cand  (cmp_group.cand),
      .i_dup         (cmp_dup),
      .i_better      (cmp_better),
      .i_pair_dup    (cmp_pair_dup),
      .i_pair_better (cmp_pair_better),
      .i_cross_dup   (cross_dup),
      .i_cross_better(cross_better),
      .o_advance     (res_advance),
      .i_list_valid  (fill_valid),
      .i_free        (free),
      .i_drain_busy  (drain_busy),
      .o_write       (res_write),
      .o_cand        (res_cand),
      .o_keep        (res_keep),
      .o_removed     (res_removed),
      .o_close       (res_close),
      .o_slot        (res_slot),
      .o_skip        (res_skip),
      .i_abort       (i_abort),
      .o_report      (o_report),
      .o_event_strobe(o_event_strobe)
  );

  eam_dup_list #(
      .LANES  (LANES),
      .ENTRIES(ENTRIES)
  ) u_list (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_write        (res_write),
      .i_cand         (res_cand),
      .i_keep         (res_keep),
      .i_removed      (res_removed),
      .i_close        (res_close),
      .i_close_slot   (res_slot),
      .i_skip         (res_skip),
      .o_fill_entry   (fill_entry),
      .o_fill_valid   (fill_valid),
      .o_free         (free),
      .o_drain_busy   (drain_busy),
      .o_track        (o_track),
      .i_track_ready  (i_track_ready),
      .i_discard_valid(i_discard_valid),
      .i_discard_slot (i_discard_slot)
  );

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
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) group_push_r |-> 32'(fifo_count_r) < FIFO_DEPTH)
  else $error("track FIFO overflow: comb issued without room");

  a_prefetch_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) 32'(prefetch_count_r) + 32'(fifo_read_inflight_r) <= PREFETCH_DEPTH)
  else $error("prefetch queue overflow");

  a_last_alone :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_track[0].last |-> in_valid == '0)
  else $error("event end shares its cycle with tracks");
`endif

endmodule
