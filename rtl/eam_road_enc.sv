// Zero-suppressed road encoder: matched roads in road-ID order, two per beat.
module eam_road_enc
  import eam_pkg::*;
#(
    parameter int BANKS = 16,
    parameter int PATTERNS_PER_BANK = 1024,
    parameter int CAP = ROAD_CAP  // roads reported per event, a power of two of at least 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [BANKS-1:0][PATTERNS_PER_BANK-1:0] i_flags,
    input logic i_flag_full,
    input logic [SLOT_W-1:0] i_flag_slot,
    output logic o_release,
    output logic [BANKS-1:0][ROADS_PER_CYCLE-1:0][$clog2(PATTERNS_PER_BANK)-1:0] o_mask_addr,
    input logic [BANKS-1:0][ROADS_PER_CYCLE-1:0][LAYERS-1:0] i_mask,
    input logic [SLOTS-1:0] i_abort,
    output road_beat_t o_road,
    output logic o_road_valid,
    input logic i_road_ready,
    output stage_report_t o_report,
    output logic [EV_STROBES-1:0] o_event_strobe,
    output logic [15:0] o_hwm_roads
);

  localparam int PATTERNS = BANKS * PATTERNS_PER_BANK;
  localparam int GROUP_FLAGS = 16;
  localparam int GROUPS = PATTERNS_PER_BANK / GROUP_FLAGS;
  localparam int BANK_W = $clog2(BANKS);
  localparam int INDEX_W = $clog2(PATTERNS_PER_BANK);
  localparam int RANK_W = $clog2(CAP);
  localparam int BEAT_W = RANK_W - 1;
  localparam int BANK_TOTAL_W = $clog2(PATTERNS_PER_BANK + 1);
  localparam int TOTAL_W = $clog2(PATTERNS + 1);
  localparam int SUM_MAX = (1 << ROAD_COUNT_W) - 1;
  localparam int COUNT_LATENCY = 4;  // flags to bank sums: three tree stages and the bank stage
  localparam int LANE_LATENCY = 4;  // rank to mask address
  localparam int FIFO_DEPTH = 8;  // covers rank issue to output at full rate
  localparam int FIFO_W = $clog2(FIFO_DEPTH);
  localparam int COPY_BANKS = 4;  // banks on one copy of the mask address
  localparam int COPIES = (BANKS + COPY_BANKS - 1) / COPY_BANKS;

  typedef enum logic [1:0] {
    ENC_IDLE,
    ENC_COUNT,
    ENC_ISSUE,
    ENC_DRAIN
  } enc_state_e;

  typedef struct packed {
    logic valid;
    logic last;
    logic [SLOT_W-1:0] slot;
  } beat_tag_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic capped;
    logic deadline;
    logic [ROAD_COUNT_W-1:0] roads;
  } event_end_t;

  // ==========================================================================
  // COUNT TREES
  // ==========================================================================
  logic [BANKS-1:0][GROUPS-1:0][ROAD_COUNT_W-1:0] group_sums;
  logic [BANKS-1:0][BANK_TOTAL_W-1:0] bank_totals;
  logic [BANKS-1:0][TOTAL_W-1:0] bank_values;
  logic [BANKS-1:0][TOTAL_W-1:0] bank_ends;
  logic [BANKS-1:0][ROAD_COUNT_W-1:0] bank_sums_r;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_count
    eam_road_enc_count #(
        .PATTERNS(PATTERNS_PER_BANK)
    ) u_count (
        .i_clk       (i_clk),
        .i_flags     (i_flags[bank]),
        .o_group_sums(group_sums[bank]),
        .o_total     (bank_totals[bank])
    );

    assign bank_values[bank] = TOTAL_W'(bank_totals[bank]);
  end

  eam_road_enc_prefix #(
      .COUNT(BANKS),
      .WIDTH(TOTAL_W)
  ) u_bank_prefix (
      .i_values(bank_values),
      .o_sums  (bank_ends)
  );

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_sums_r[bank] <= 32'(bank_ends[bank]) > SUM_MAX ? ROAD_COUNT_W'(SUM_MAX)
          : ROAD_COUNT_W'(bank_ends[bank]);
    end
  end

  // ==========================================================================
  // EVENT CONTROL
  // ==========================================================================
  enc_state_e state_r;
  enc_state_e state_nxt;
  logic [1:0] wait_r;
  logic [1:0] wait_nxt;
  logic [SLOT_W-1:0] slot_r;
  logic [SLOT_W-1:0] slot_nxt;
  logic [BEAT_W-1:0] beat_r;
  logic [BEAT_W-1:0] beat_nxt;
  logic [ROAD_COUNT_W-1:0] roads_r;
  logic [ROAD_COUNT_W-1:0] roads_nxt;

  logic [ROAD_COUNT_W-1:0] total;
  logic [ROAD_COUNT_W-1:0] emit_count;
  logic fifo_credit;
  logic issue;
  logic aborted;
  logic [ROADS_PER_CYCLE-1:0][RANK_W-1:0] issue_rank;
  beat_tag_t issue_tag;
  logic [ROADS_PER_CYCLE-1:0] issue_roads;
  logic [ROAD_COUNT_W-1:0] issue_count;
  event_end_t issue_end;

  assign total = bank_sums_r[BANKS-1];
  assign emit_count = total > ROAD_COUNT_W'(CAP) ? ROAD_COUNT_W'(CAP) : total;
  assign aborted = i_abort[slot_r];

  always_comb begin
    for (int lane = 0; lane < ROADS_PER_CYCLE; lane++) begin
      issue_rank[lane] = {beat_r, 1'(lane)};
    end
  end

  always_comb begin
    issue_roads = '0;
    if (!aborted) begin
      for (int lane = 0; lane < ROADS_PER_CYCLE; lane++) begin
        issue_roads[lane] = ROAD_COUNT_W'(issue_rank[lane]) < emit_count;
      end
    end
    issue_tag.valid = issue;
    issue_tag.slot  = slot_r;
    issue_tag.last  = aborted || ROAD_COUNT_W'(issue_rank[ROADS_PER_CYCLE-1]) + 1'b1 >= emit_count;
  end

  // Report fields of the event, taken with its last beat
  assign issue_count = roads_r + ROAD_COUNT_W'($countones(issue_roads));
  always_comb begin
    issue_end.slot = slot_r;
    issue_end.capped = total > ROAD_COUNT_W'(CAP);
    issue_end.deadline = aborted;
    issue_end.roads = issue_count;
  end

  assign issue = state_r == ENC_ISSUE && fifo_credit;

  always_comb begin
    state_nxt = state_r;
    wait_nxt  = wait_r;
    slot_nxt  = slot_r;
    beat_nxt  = beat_r;
    roads_nxt = roads_r;
    unique case (state_r)
      ENC_IDLE: begin
        if (i_flag_full) begin
          state_nxt = ENC_COUNT;
          wait_nxt  = '0;
          slot_nxt  = i_flag_slot;
        end
      end
      ENC_COUNT: begin
        wait_nxt = wait_r + 1'b1;
        if (wait_r == 2'(COUNT_LATENCY - 2)) begin
          state_nxt = ENC_ISSUE;
          beat_nxt  = '0;
          roads_nxt = '0;
        end
      end
      ENC_ISSUE: begin
        if (issue) begin
          beat_nxt  = beat_r + 1'b1;
          roads_nxt = issue_count;
          if (issue_tag.last) begin
            state_nxt = ENC_DRAIN;
          end
        end
      end
      ENC_DRAIN: begin
        if (o_release) begin
          state_nxt = ENC_IDLE;
        end
      end
      default: state_nxt = ENC_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ENC_IDLE;
      wait_r  <= '0;
      slot_r  <= '0;
      beat_r  <= '0;
      roads_r <= '0;
    end else begin
      state_r <= state_nxt;
      wait_r  <= wait_nxt;
      slot_r  <= slot_nxt;
      beat_r  <= beat_nxt;
      roads_r <= roads_nxt;
    end
  end

  // ==========================================================================
  // RANK SEARCH
  // ==========================================================================
  beat_tag_t [LANE_LATENCY-1:0] tag_r;
  logic [ROADS_PER_CYCLE-1:0] lane_valid;
  logic [ROADS_PER_CYCLE-1:0][BANK_W-1:0] lane_bank;
  logic [ROADS_PER_CYCLE-1:0][INDEX_W-1:0] lane_index;
  logic [ROADS_PER_CYCLE-1:0][COPIES-1:0][INDEX_W-1:0] lane_mask_index;

  for (genvar lane = 0; lane < ROADS_PER_CYCLE; lane++) begin : g_lane
    eam_road_enc_lane #(
        .BANKS(BANKS),
        .PATTERNS_PER_BANK(PATTERNS_PER_BANK),
        .CAP(CAP),
        .COPY_BANKS(COPY_BANKS)
    ) u_lane (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_valid     (issue && issue_roads[lane]),
        .i_rank      (issue_rank[lane]),
        .i_bank_sums (bank_sums_r),
        .i_group_sums(group_sums),
        .i_flags     (i_flags),
        .o_valid     (lane_valid[lane]),
        .o_bank      (lane_bank[lane]),
        .o_index     (lane_index[lane]),
        .o_mask_index(lane_mask_index[lane])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r <= '0;
    end else begin
      tag_r <= {tag_r[LANE_LATENCY-2:0], issue_tag};
    end
  end

  // Each bank reads its mask at its own group's copy of the index, so that no register drives
  // the address of every bank
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_mask_addr
    for (genvar lane = 0; lane < ROADS_PER_CYCLE; lane++) begin : g_copy
      assign o_mask_addr[bank][lane] = lane_mask_index[lane][bank/COPY_BANKS];
    end
  end

  // ==========================================================================
  // MASK READ
  // ==========================================================================
  beat_tag_t mask_tag_r;
  logic [ROADS_PER_CYCLE-1:0] mask_roads_r;
  logic [ROADS_PER_CYCLE-1:0][BANK_W-1:0] mask_bank_r;
  logic [ROADS_PER_CYCLE-1:0][INDEX_W-1:0] mask_index_r;
  road_beat_t push_beat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_tag_r   <= '0;
      mask_roads_r <= '0;
    end else begin
      mask_tag_r   <= tag_r[LANE_LATENCY-1];
      mask_roads_r <= lane_valid;
    end
    mask_bank_r  <= lane_bank;
    mask_index_r <= lane_index;
  end

  always_comb begin
    push_beat = '0;
    push_beat.valid = mask_roads_r;
    push_beat.last = mask_tag_r.last;
    push_beat.slot = mask_tag_r.slot;
    for (int lane = 0; lane < ROADS_PER_CYCLE; lane++) begin
      if (mask_roads_r[lane]) begin
        push_beat.road[lane].id = ROAD_ID_W'({mask_bank_r[lane], mask_index_r[lane]});
        push_beat.road[lane].matched = i_mask[mask_bank_r[lane]][lane];
      end
    end
  end

  // ==========================================================================
  // OUTPUT FIFO AND REGISTER
  // ==========================================================================
  road_beat_t [FIFO_DEPTH-1:0] fifo_r;
  logic [FIFO_W-1:0] write_ptr_r;
  logic [FIFO_W-1:0] read_ptr_r;
  logic [FIFO_W:0] fill_r;
  logic [FIFO_W:0] reserved_r;  // beats issued and not yet taken
  road_beat_t road_r;
  logic road_valid_r;
  logic push;
  logic take;
  logic out_free;
  logic fifo_empty;
  logic fifo_push;
  logic fifo_pop;

  assign push = mask_tag_r.valid;
  assign take = road_valid_r && i_road_ready;
  assign out_free = !road_valid_r || i_road_ready;
  assign fifo_empty = fill_r == '0;
  assign fifo_credit = reserved_r < (FIFO_W + 1)'(FIFO_DEPTH);

  // A beat goes straight to the output register when the FIFO is empty and the register frees
  // up, so the register adds no cycle to the road stream.
  assign fifo_push = push && !(fifo_empty && out_free);
  assign fifo_pop = !fifo_empty && out_free;

  always_ff @(posedge i_clk) begin
    if (fifo_push) begin
      fifo_r[write_ptr_r] <= push_beat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
      fill_r      <= '0;
      reserved_r  <= '0;
    end else begin
      write_ptr_r <= write_ptr_r + FIFO_W'(fifo_push);
      read_ptr_r  <= read_ptr_r + FIFO_W'(fifo_pop);
      fill_r      <= fill_r + (FIFO_W + 1)'(fifo_push) - (FIFO_W + 1)'(fifo_pop);
      reserved_r  <= reserved_r + (FIFO_W + 1)'(issue) - (FIFO_W + 1)'(take);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      road_valid_r <= 1'b0;
    end else if (out_free) begin
      road_valid_r <= !fifo_empty || push;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_free) begin
      road_r <= fifo_empty ? push_beat : fifo_r[read_ptr_r];
    end
  end

  assign o_road = road_r;
  assign o_road_valid = road_valid_r;

  // ==========================================================================
  // EVENT ENDS
  // ==========================================================================
  // One entry for each event whose last beat is issued and not yet taken. Every such event
  // holds a FIFO credit, so the queue is as deep as the FIFO.
  event_end_t [FIFO_DEPTH-1:0] end_queue_r;
  logic [FIFO_W-1:0] end_write_ptr_r;
  logic [FIFO_W-1:0] end_read_ptr_r;
  event_end_t end_head;
  logic end_push;
  logic end_pop;

  assign end_push = issue && issue_tag.last;
  assign end_pop  = take && road_r.last;
  assign end_head = end_queue_r[end_read_ptr_r];

  always_ff @(posedge i_clk) begin
    if (end_push) begin
      end_queue_r[end_write_ptr_r] <= issue_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_write_ptr_r <= '0;
      end_read_ptr_r  <= '0;
    end else begin
      end_write_ptr_r <= end_write_ptr_r + FIFO_W'(end_push);
      end_read_ptr_r  <= end_read_ptr_r + FIFO_W'(end_pop);
    end
  end

  // ==========================================================================
  // RELEASE AND REPORT
  // ==========================================================================
  logic release_due;
  logic release_r;
  stage_report_t report_r;
  logic [EV_STROBES-1:0] event_strobe_r;
  logic [15:0] hwm_roads_r;

  // The release goes with the last mask read, after the last flag read
  assign release_due = tag_r[LANE_LATENCY-2].valid && tag_r[LANE_LATENCY-2].last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_r <= 1'b0;
    end else begin
      release_r <= release_due;
    end
  end

  // The report follows the handshake of the last beat. A deadline that falls due after the
  // last issue cuts nothing, so the beats still queued leave and the deadline bit stays clear.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_r <= '0;
      event_strobe_r <= '0;
      hwm_roads_r <= '0;
    end else begin
      report_r <= '0;
      event_strobe_r <= '0;
      if (end_pop) begin
        report_r.valid <= 1'b1;
        report_r.slot <= end_head.slot;
        report_r.status[ST_ROAD_CAP] <= end_head.capped;
        report_r.status[ST_ENC_DEADLINE] <= end_head.deadline;
        report_r.count <= COMB_COUNT_W'(end_head.roads);
        event_strobe_r[EV_ROAD_CAP] <= end_head.capped;
      end
      // The count is shown for one cycle, so that a counter clear is not undone by a held value
      hwm_roads_r <= report_r.valid ? 16'(report_r.count) : '0;
    end
  end

  assign o_release = release_r;
  assign o_report = report_r;
  assign o_event_strobe = event_strobe_r;
  assign o_hwm_roads = hwm_roads_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  if (COUNT_LATENCY - 2 > 3 || LANE_LATENCY < 2 || ROAD_ID_W < BANK_W + INDEX_W || CAP < 4
      || CAP > ROAD_CAP || (1 << RANK_W) != CAP)
  begin : g_param_check
    $error("eam_road_enc: pipeline constants out of range");
  end

  logic [PATTERNS-1:0] all_flags;
  assign all_flags = i_flags;

  function automatic int unsigned flags_below(input logic [PATTERNS-1:0] flags,
                                              input int unsigned id);
    logic [PATTERNS-1:0] below = (PATTERNS'(1) << id) - PATTERNS'(1);
    return $countones(flags & below);
  endfunction

  // Edges out of reset, for the checks that look back into it
  logic [LANE_LATENCY-1:0] out_of_reset_r;  // bit n: the last n + 1 edges were out of reset

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_of_reset_r <= '0;
    end else begin
      out_of_reset_r <= out_of_reset_r << 1 | LANE_LATENCY'(1);
    end
  end

  // Output handshake
  a_road_hold :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) o_road_valid && !i_road_ready |=> o_road_valid && $stable(
      o_road
  ));

  // FIFO bounds
  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) fifo_push |-> fill_r < (FIFO_W + 1)'(FIFO_DEPTH) || fifo_pop);

  a_fifo_reserve :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) reserved_r <= (FIFO_W + 1)'(FIFO_DEPTH) && fill_r + (FIFO_W + 1)'(road_valid_r) <= reserved_r);

  // Flags and counts are in place when the issue starts and stay until the release
  a_count_ready :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) state_r == ENC_ISSUE |-> i_flag_full && 32'(total) == ($countones(
      all_flags
  ) > SUM_MAX ? SUM_MAX : $countones(
      all_flags
  )));

  a_release_full :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) o_release |-> i_flag_full && state_r == ENC_DRAIN);

  // Each lane emits the flag whose rank it was given, so every set flag leaves once and in order
  for (genvar lane = 0; lane < ROADS_PER_CYCLE; lane++) begin : g_lane_check
    a_road_is_flag :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) lane_valid[lane] |-> i_flags[lane_bank[lane]][lane_index[lane]]);

    a_road_rank :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) out_of_reset_r[LANE_LATENCY-1] && lane_valid[lane] |-> flags_below(
        all_flags, 32'({lane_bank[lane], lane_index[lane]})
    ) == 32'($past(
        issue_rank[lane], LANE_LATENCY
    )));

    a_lane_tag :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) lane_valid[lane] |-> tag_r[LANE_LATENCY-1].valid);

    a_mask_addr :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) lane_valid[lane] |-> o_mask_addr[lane_bank[lane]][lane] == lane_index[lane]);
  end

  // Lanes fill in order: a beat never holds only its upper road
  a_lane_order :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) push |-> push_beat.valid != 2'b10);

  // Roads issued and the cap flag match the flags of the event
  a_end_count :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) end_push && !aborted |-> 32'(issue_end.roads) == ($countones(
      all_flags
  ) > CAP ? CAP : $countones(
      all_flags
  )));

  a_end_cap :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) end_push |-> issue_end.capped == ($countones(
      all_flags
  ) > CAP));

  // Event ends: never more queued than last beats reserved, and the head matches the last beat
  logic [FIFO_W:0] ends_queued_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ends_queued_r <= '0;
    end else begin
      ends_queued_r <= ends_queued_r + (FIFO_W + 1)'(end_push) - (FIFO_W + 1)'(end_pop);
    end
  end

  a_end_queue_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) ends_queued_r <= reserved_r && (!end_push || ends_queued_r < (FIFO_W + 1)'(FIFO_DEPTH)));

  a_end_head :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) o_road_valid && o_road.last |-> ends_queued_r != '0 && end_head.slot == o_road.slot);

  // The report comes in the cycle after the last beat of its event is taken, never before
  a_report_after_last :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) out_of_reset_r[0] && report_r.valid |-> $past(
      end_pop
  ) && report_r.slot == $past(
      o_road.slot
  ));

  a_last_reported :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) end_pop |=> report_r.valid);

  a_hwm_after_report :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) report_r.valid |=> o_hwm_roads == 16'($past(
      report_r.count
  )));

  a_hwm_zero_otherwise :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) !report_r.valid |=> o_hwm_roads == '0);

  a_rank_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) issue |-> 32'(roads_r) == 32'(beat_r) * ROADS_PER_CYCLE);
`endif

endmodule
