// Unit testbench of the combination builder against a model of the combination rules.
module tb_eam_comb
  import eam_pkg::*;
  import tb_eam_comb_pkg::*;
#(
    parameter int LANES = 4,
    parameter int COMB_CAP = 512,
    parameter int PATTERNS = 16384,
    parameter int READY_LAG = 2  // cycles from the ready that allows a beat to the beat
);

  localparam int HEAD_ROWS = SUPERSTRIPS / SS_PER_ROW;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int QUIET_LIMIT = 1000;  // cycles with ready high, an event open and nothing moving
  localparam int STREAM_SLACK = 8;  // latency drift allowed over a stream of events
  localparam int STREAM_EVENTS = 8;
  localparam int STREAM_LENGTH = 24;
  localparam int STEADY_FROM = 2;  // first event of a stream in steady state
  localparam int ABORT_LAG = 1;  // cycles after the abort's first that may carry its combinations
  localparam int END_LIMIT = 200;  // last road beat taken to the marker of an idle unit
  localparam int QUEUED_DROP_LIMIT = 16;  // marker after the abort or the marker before it
  localparam int QUEUED_LEAST = 32;  // queue entries stored at that abort
  localparam int RESET_CYCLES = 6;
  localparam int HEAVY_ROADS = 17 * COMB_CAP / 512;  // roads of 16 in the light and heavy mixes
  localparam int STREAM_KINDS = 9;  // the mixes of the stream test

  // Further stream mixes
  localparam int MIX_TWO_LISTS = 9;
  localparam int MIX_TWO_LISTS_ENDS = 10;
  localparam int MIX_FOUR_BY_FOUR = 11;
  localparam int MIX_ONE_LIST_SINGLES = 12;
  localparam int MIX_CUT = 13;
  localparam int MIX_LEAVE_ONE_OUT = 14;
  localparam int MIX_RANDOM = 15;
  localparam int MIX_DEAL = 16;
  localparam int MIX_RUN_AHEAD = 17;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic clk;
  logic rst_n;
  road_beat_t road;
  logic road_valid;
  logic road_ready;
  snapshot_t [SLOTS-1:0] snapshot;
  slot_status_t [SLOTS-1:0] slot_status;
  logic [SLOTS-1:0] abort;
  head_read_t [LAYERS-1:0][1:0] head_read;
  head_row_t [LAYERS-1:0][1:0] head_row;
  stub_read_t [LAYERS-1:0][LANES-1:0] stub_read;
  stub_entry_t [LAYERS-1:0][LANES-1:0] stub_data;
  table_write_t table_write;
  table_read_t table_read;
  table_rdata_t table_rdata;
  comb_beat_t [LANES-1:0] comb;
  logic comb_ready;
  logic ready_flip;  // inverts the ready for a moment within a cycle
  stage_report_t report;
  logic [EV_STROBES-1:0] event_strobe;
  logic [15:0] hwm_combs;

  eam_comb #(
      .LANES(LANES),
      .COMB_CAP(COMB_CAP),
      .PATTERNS(PATTERNS)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_road(road),
      .i_road_valid(road_valid),
      .o_road_ready(road_ready),
      .i_snapshot(snapshot),
      .i_slot_status(slot_status),
      .i_abort(abort),
      .o_head_read(head_read),
      .i_head_row(head_row),
      .o_stub_read(stub_read),
      .i_stub(stub_data),
      .i_table_write(table_write),
      .i_table_read(table_read),
      .o_table_rdata(table_rdata),
      .o_comb(comb),
      .i_comb_ready(comb_ready ^ ready_flip),
      .o_report(report),
      .o_event_strobe(event_strobe),
      .o_hwm_combs(hwm_combs)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int cycle;
  int checks;
  int errors;
  comb_scenario scenario;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string text);
    errors++;
    $error("[%0d] %s", cycle, text);
  endtask

  // An event that no abort reached issues every combination of the model
  task automatic check_whole(comb_event event_item);
    checks++;
    if (event_item.aborted || event_item.issued != event_item.expected.size()) begin
      fail($sformatf(
           "%s: %0d of %0d combinations",
           event_item.name,
           event_item.issued,
           event_item.expected.size()
           ));
    end
  endtask

  // ==========================================================================
  // DATA ORGANIZER STAND-IN
  // ==========================================================================
  head_entry_t head_table[SLOTS][LAYERS][HEAD_ROWS][SS_PER_ROW];
  stub_entry_t stub_store[SLOTS][LAYERS][MAX_STUBS];
  head_read_t [HEAD_READ_LATENCY-1:0][LAYERS-1:0][1:0] head_pipe;
  stub_read_t [STUB_READ_LATENCY-1:0][LAYERS-1:0][LANES-1:0] stub_pipe;
  logic [63:0] garbage;

  always @(posedge clk) begin
    head_pipe[0] <= head_read;
    stub_pipe[0] <= stub_read;
    for (int d = 1; d < HEAD_READ_LATENCY; d++) begin
      head_pipe[d] <= head_pipe[d-1];
    end
    for (int d = 1; d < STUB_READ_LATENCY; d++) begin
      stub_pipe[d] <= stub_pipe[d-1];
    end
    garbage <= {$urandom, $urandom};
  end

  // Unrequested data is random so that a wrong cycle shows up
  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      for (int k = 0; k < 2; k++) begin
        head_read_t request;
        request = head_pipe[HEAD_READ_LATENCY-1][layer][k];
        for (int entry = 0; entry < SS_PER_ROW; entry++) begin
          head_row[layer][k][entry] = request.valid
              ? head_table[request.slot][layer][request.row][entry]
              : head_entry_t'(garbage[entry*11+:11]);
        end
      end
      for (int lane = 0; lane < LANES; lane++) begin
        stub_read_t request;
        request = stub_pipe[STUB_READ_LATENCY-1][layer][lane];
        stub_data[layer][lane] = request.valid ? stub_store[request.slot][layer][request.index]
            : stub_entry_t'(($bits(stub_entry_t))'(garbage));
      end
    end
  end

  function automatic void load_slot(comb_event e);
    for (int layer = 0; layer < LAYERS; layer++) begin
      for (int row = 0; row < HEAD_ROWS; row++) begin
        for (int entry = 0; entry < SS_PER_ROW; entry++) begin
          head_table[e.slot][layer][row][entry] = '{head: STUB_IDX_W'($urandom), count: '0};
        end
      end
      for (int index = 0; index < e.stub_ss[layer].size(); index++) begin
        int ss;
        head_entry_t head;
        ss = e.stub_ss[layer][index];
        head = head_table[e.slot][layer][ss/SS_PER_ROW][ss%SS_PER_ROW];
        stub_store[e.slot][layer][index].coord = e.stub_coord[layer][index];
        stub_store[e.slot][layer][index].has_next = head.count != 0;
        stub_store[e.slot][layer][index].next = head.count != 0 ? head.head : STUB_IDX_W'($urandom);
        head.head = STUB_IDX_W'(index);
        head.count++;
        head_table[e.slot][layer][ss/SS_PER_ROW][ss%SS_PER_ROW] = head;
      end
    end
  endfunction

  // ==========================================================================
  // ROAD SOURCE
  // ==========================================================================
  road_beat_t beats[$];
  int beat_pause[$];
  comb_event beat_event[$];
  comb_event pending[$];  // events in the unit, in order
  comb_event slot_owner[SLOTS];
  comb_event done[$];
  bit offer_in_reset;  // the source presents its next beat while reset is low

  always @(posedge clk) begin
    bit taken;
    taken = rst_n && road_valid && road_ready;
    if (rst_n && road_valid && !road_ready && beats[0].last) beat_event[0].last_held = 1'b1;
    if (taken) begin
      if (beat_event[0].first_accept < 0) beat_event[0].first_accept = cycle;
      if (beats[0].last) beat_event[0].last_accept = cycle;
      void'(beats.pop_front());
      void'(beat_pause.pop_front());
      void'(beat_event.pop_front());
    end
    if (!rst_n && !offer_in_reset) begin
      road_valid <= 1'b0;
    end else if (!road_valid || taken) begin
      if (beats.size() != 0 && beat_pause[0] == 0) begin
        road_valid <= 1'b1;
        road <= beats[0];
      end else begin
        road_valid <= 1'b0;
        road <= road_beat_t'(($bits(road_beat_t))'({$urandom, $urandom}));
        if (beats.size() != 0) beat_pause[0]--;
      end
    end
  end

  // ==========================================================================
  // READY
  // ==========================================================================
  // The ready is registered, as dup's is. A plan of fixed spans goes first, then a random
  // ready high for ready_percent of the cycles.
  typedef struct {
    bit level;
    int cycles;
  } ready_span_t;

  ready_span_t ready_plan[$];
  int ready_percent;
  logic [7:0] ready_history;

  always @(posedge clk) begin
    if (ready_plan.size() != 0) begin
      ready_span_t span;
      span = ready_plan.pop_front();
      comb_ready <= span.level;
      span.cycles--;
      if (span.cycles > 0) ready_plan.push_front(span);
    end else begin
      comb_ready <= ($urandom % 100) < ready_percent;
    end
    ready_history <= {ready_history[6:0], comb_ready};
  end

  // The ready of the cycle that decided this cycle's beats
  function automatic logic ready_allowing();
    return READY_LAG == 0 ? comb_ready : ready_history[READY_LAG-1];
  endfunction

  // A registered decision leaves o_comb unchanged when the ready flips within the cycle
  always @(negedge clk) begin
    if (READY_LAG > 0 && rst_n) begin
      comb_beat_t [LANES-1:0] held;
      held = comb;
      ready_flip = 1'b1;
      #1;
      if (comb !== held) fail("o_comb follows i_comb_ready within the cycle");
      ready_flip = 1'b0;
    end
  end

  // ==========================================================================
  // ABORTS
  // ==========================================================================
  // An abort holds until the unit reports the event, as the event manager's does. A flush
  // aborts every event in the unit at once.
  bit flush_request;

  always @(posedge clk) begin
    if (!rst_n) begin
      abort <= '0;
    end else begin
      foreach (pending[i]) begin
        comb_event e;
        bit due;
        e = pending[i];
        due = flush_request
            || (e.abort_after >= 0 && e.first_accept >= 0 && cycle >= e.first_accept + e.abort_after)
            || (e.abort_from_issue >= 0 && cycle >= e.start_cycle + e.abort_from_issue)
            || (e.abort_after_combs >= 0 && e.issued >= e.abort_after_combs);
        if (due && !e.aborted) begin
          abort[e.slot] <= 1'b1;
          e.aborted = 1'b1;
          e.abort_cycle = cycle + 1;
        end
      end
      flush_request = 1'b0;
      if (report.valid) abort[report.slot] <= 1'b0;
    end
  end

  // ==========================================================================
  // ABORTS AT A STAGE
  // ==========================================================================
  // An abort or flush placed in the cycle in which the target event's work is at a given stage
  // of the unit. The unit registers its abort, so the abort can be raised within the cycle from
  // that cycle's state. The checker and the model judge the outcome as for any other abort.
  typedef enum int {
    STAGE_COUNT,
    STAGE_GRANT,
    STAGE_QUEUE,
    STAGE_DEAL,
    STAGE_WALK,
    STAGE_CANDIDATE,
    STAGE_ISSUE,
    STAGE_READ,
    STAGE_STORE,
    STAGE_WINDOW,
    STAGE_MERGE,
    STAGE_TAKE,
    STAGE_BEAT,
    STAGE_END_WRITE,
    STAGE_END_ENTRY,
    STAGE_END_DECISION,
    STAGE_MARKER,
    STAGES
  } stage_t;

  wire [SLOTS-1:0] walk_slots[LANES];
  wire [SLOTS-1:0] candidate_slots[LANES];
  wire [SLOTS-1:0] issue_slots[LANES];
  wire [SLOTS-1:0] read_slots[LANES];
  wire [SLOTS-1:0] store_slots[LANES];
  wire [SLOTS-1:0] window_slots[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_probe
    logic [SLOTS-1:0] walking;
    logic [SLOTS-1:0] waiting;

    always_comb begin
      walking = '0;
      for (int layer = 0; layer < LAYERS; layer++) begin
        if (u_dut.g_lane[lane].u_lane.write[layer]) begin
          walking[u_dut.g_lane[lane].u_lane.road_r[u_dut.g_lane[lane].u_lane.write_buffer[layer]].slot]
              = 1'b1;
        end
      end
      waiting = '0;
      for (int spot = 0; spot < eam_comb_pkg::LANE_CANDIDATES; spot++) begin
        if (u_dut.g_lane[lane].u_lane.spot_valid_r[spot]) begin
          waiting[u_dut.g_lane[lane].u_lane.spot_r[spot].slot] = 1'b1;
        end
      end
    end

    assign walk_slots[lane] = walking;
    assign candidate_slots[lane] = waiting;
    assign issue_slots[lane] = u_dut.g_lane[lane].u_lane.issue
        ? SLOTS'(1) << u_dut.g_lane[lane].u_lane.spot_r[u_dut.g_lane[lane].u_lane.issue_spot].slot
        : '0;
    assign read_slots[lane] = u_dut.g_lane[lane].u_lane.read_valid_r
        ? SLOTS'(1) << u_dut.g_lane[lane].u_lane.read_r.slot : '0;
    assign store_slots[lane] = u_dut.g_lane[lane].u_lane.store
        ? SLOTS'(1) << u_dut.g_lane[lane].u_lane.store_comb_r.slot : '0;
    assign window_slots[lane] = u_dut.g_lane[lane].u_lane.window_busy;
  end

  bit stage_armed;
  stage_t stage_kind;
  int stage_skip;  // cycles at the stage to pass before the abort
  bit stage_flush;
  comb_event stage_event;

  function automatic bit at_stage(stage_t kind, int slot);
    bit hit;
    hit = 1'b0;
    case (kind)
      STAGE_COUNT: hit = u_dut.accept && int'(u_dut.i_road.slot) == slot;
      STAGE_GRANT: hit = u_dut.counted.valid && int'(u_dut.counted.slot) == slot;
      STAGE_QUEUE: hit = queued_entries(slot) != 0;
      STAGE_DEAL: begin
        for (int lane = 0; lane < LANES; lane++) begin
          hit |= u_dut.lane_push[lane] && int'(u_dut.lane_road[lane].slot) == slot;
        end
      end
      STAGE_WALK: foreach (walk_slots[lane]) hit |= walk_slots[lane][slot];
      STAGE_CANDIDATE: foreach (candidate_slots[lane]) hit |= candidate_slots[lane][slot];
      STAGE_ISSUE: foreach (issue_slots[lane]) hit |= issue_slots[lane][slot];
      STAGE_READ: foreach (read_slots[lane]) hit |= read_slots[lane][slot];
      STAGE_STORE: foreach (store_slots[lane]) hit |= store_slots[lane][slot];
      STAGE_WINDOW: foreach (window_slots[lane]) hit |= window_slots[lane][slot];
      STAGE_MERGE: hit = u_dut.u_merge.group_send && u_dut.u_merge.shown_slots[slot];
      STAGE_TAKE: hit = u_dut.u_merge.take_r && u_dut.u_merge.take_slots_r[slot];
      STAGE_BEAT: begin
        for (int lane = 0; lane < LANES; lane++) begin
          hit |= comb[lane].valid && int'(comb[lane].comb.slot) == slot;
        end
      end
      STAGE_END_WRITE: hit = u_dut.end_write && int'(u_dut.end_write_entry.slot) == slot;
      STAGE_END_ENTRY: hit = u_dut.end_valid && int'(u_dut.end_head.slot) == slot;
      STAGE_END_DECISION: hit = u_dut.u_merge.end_send && int'(u_dut.u_merge.i_end.slot) == slot;
      STAGE_MARKER: hit = u_dut.u_merge.marker_r && int'(u_dut.u_merge.marker_slot_r) == slot;
      default: hit = 1'b0;
    endcase
    return hit;
  endfunction

  function automatic void abort_now(comb_event e);
    if (!e.aborted) begin
      abort[e.slot] = 1'b1;
      e.aborted = 1'b1;
      e.abort_cycle = cycle;
    end
  endfunction

  always @(posedge clk) begin
    #1;
    if (rst_n && stage_armed && at_stage(stage_kind, stage_event.slot)) begin
      if (stage_skip > 0) begin
        stage_skip--;
      end else begin
        if (stage_flush) begin
          foreach (pending[i]) abort_now(pending[i]);
        end else begin
          abort_now(stage_event);
        end
        stage_armed = 1'b0;
      end
    end
  end

  // ==========================================================================
  // CHECKER
  // ==========================================================================
  int next_lane;
  int strobe_unfittable;
  int strobe_truncated;
  int strobe_comb_cap;
  bit in_reset_r;
  int hwm_model;  // combinations of the event last reported
  bit reset_rule;  // checks the outputs in reset, in the reset test

  always @(posedge clk) in_reset_r <= !rst_n;

  // A synchronous reset clears the outputs from its second cycle on
  always @(posedge clk) begin
    if (reset_rule && !rst_n && in_reset_r) begin
      if (road_ready) fail("road ready in reset");
      if (report.valid) fail("report in reset");
      for (int lane = 0; lane < LANES; lane++) begin
        if (comb[lane].valid || comb[lane].last) fail($sformatf("lane %0d issues in reset", lane));
      end
    end
  end

  task automatic check_end(comb_event e);
    bit cut;
    logic [STATUS_W-1:0] other;
    cut = report.status[ST_COMB_DEADLINE];
    other = report.status & ~(STATUS_W'(1) << ST_COMB_DEADLINE) & ~(STATUS_W'(1) << ST_ROAD_COMB_CAP)
        & ~(STATUS_W'(1) << ST_COMB_CAP);
    checks++;
    if (!(comb[0].last && report.valid))
      fail($sformatf("%s: marker without its report or back", e.name));
    if (comb[0].comb.slot != SLOT_W'(e.slot) || report.slot != SLOT_W'(e.slot)) begin
      fail($sformatf(
           "%s: marker or report for slot %0d/%0d while the event of slot %0d is open",
           e.name,
           comb[0].comb.slot,
           report.slot,
           e.slot
           ));
    end
    if (other != '0) fail($sformatf("%s: report status %h", e.name, report.status));
    if (cut && !e.aborted) fail($sformatf("%s: deadline bit without an abort", e.name));
    if (!cut && e.aborted && cycle > e.abort_cycle + ABORT_LAG) begin
      fail($sformatf("%s: no deadline bit, aborted in cycle %0d", e.name, e.abort_cycle));
    end
    if (!cut) begin
      if (e.issued != e.expected.size()) begin
        fail($sformatf(
             "%s: %0d combinations issued, expected %0d", e.name, e.issued, e.expected.size()));
      end
      if (int'(report.count) != e.issued) begin
        fail($sformatf("%s: report count %0d, issued %0d", e.name, report.count, e.issued));
      end
      if (report.status[ST_ROAD_COMB_CAP] != e.road_comb_cap
          || report.status[ST_COMB_CAP] != e.comb_cap) begin
        fail($sformatf(
             "%s: report status %h, road cap %0d comb cap %0d",
             e.name,
             report.status,
             e.road_comb_cap,
             e.comb_cap
             ));
      end
    end else if (int'(report.count) < e.issued || int'(report.count) > e.expected.size()) begin
      fail($sformatf(
           "%s: report count %0d of a cut event, %0d issued of %0d",
           e.name,
           report.count,
           e.issued,
           e.expected.size()
           ));
    end
    e.aborted = cut;
    e.report_cycle = cycle;
    hwm_model <= cut ? int'(report.count) : e.expected.size();
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      comb_event e;
      int valid_lanes;
      valid_lanes = 0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (comb[lane].valid) valid_lanes++;
        if ((comb[lane].valid || comb[lane].last) && ready_allowing() !== 1'b1) begin
          fail($sformatf("lane %0d issues %0d cycles after the ready was low", lane, READY_LAG));
        end
        if (comb[lane].last && lane != 0) fail($sformatf("event end on lane %0d", lane));
      end
      strobe_unfittable += int'(event_strobe[EV_UNFITTABLE_ROAD]);
      strobe_truncated += int'(event_strobe[EV_ROAD_COMB_CAP]);
      strobe_comb_cap += int'(event_strobe[EV_COMB_CAP]);

      if (valid_lanes != 0 || comb[0].last || report.valid) begin
        if (pending.size() == 0) begin
          fail("output with no event in the unit");
        end else begin
          e = pending[0];
          if (e.first_comb < 0 && valid_lanes != 0) e.first_comb = cycle;
          if (valid_lanes != 0 && comb[0].last) fail("event end shares a cycle with combinations");
          for (int i = 0; i < valid_lanes; i++) begin
            int lane;
            lane = (next_lane + i) % LANES;
            checks++;
            if (!comb[lane].valid) begin
              fail($sformatf("%s: lane %0d skipped in the rotation", e.name, lane));
            end else if (comb[lane].comb.slot != SLOT_W'(e.slot)) begin
              fail($sformatf(
                   "%s: combination of slot %0d while the event of slot %0d is open",
                   e.name,
                   comb[lane].comb.slot,
                   e.slot
                   ));
            end else if (e.issued >= e.expected.size()) begin
              fail(
                  $sformatf(
                  "%s: combination %0d beyond the %0d expected", e.name, e.issued, e.expected.size()
                  ));
            end else if (comb[lane].comb != e.expected[e.issued]) begin
              fail($sformatf(
                   "%s: combination %0d on lane %0d is %p, expected %p",
                   e.name,
                   e.issued,
                   lane,
                   comb[lane].comb,
                   e.expected[e.issued]
                   ));
            end
            if (e.aborted && e.abort_cycle >= 0 && cycle > e.abort_cycle + ABORT_LAG) begin
              fail($sformatf(
                   "%s: combination %0d issued %0d cycles after the abort",
                   e.name,
                   e.issued,
                   cycle - e.abort_cycle
                   ));
            end
            e.issued++;
          end
          next_lane = (next_lane + valid_lanes) % LANES;
          if (comb[0].last || report.valid) begin
            check_end(e);
            next_lane = 0;
            slot_owner[e.slot] = null;
            done.push_back(e);
            void'(pending.pop_front());
          end
        end
      end
    end
  end

  // The high-water mark shows the event's count in the cycle after its report and zero in every
  // other cycle. A cut event's count is the report's, which check_end bounds.
  bit hwm_check;

  always @(posedge clk) begin
    if (!rst_n) begin
      hwm_check <= 1'b0;
    end else begin
      hwm_check <= report.valid;
      if (hwm_check) begin
        checks++;
        if (int'(hwm_combs) != hwm_model) begin
          fail($sformatf("combination high-water mark %0d, expected %0d", hwm_combs, hwm_model));
        end
      end else if (hwm_combs != '0) begin
        fail($sformatf(
             "combination high-water mark %0d in a cycle without a report before it", hwm_combs));
      end
    end
  end

  // Nothing may wait for a later event: an open event with the ready high keeps moving
  int quiet_cycles;

  always @(posedge clk) begin
    bit moved;
    moved = (road_valid && road_ready) || report.valid;
    for (int lane = 0; lane < LANES; lane++) moved |= comb[lane].valid || comb[lane].last;
    if (!rst_n || pending.size() == 0 || moved || !comb_ready) begin
      quiet_cycles <= 0;
    end else begin
      quiet_cycles <= quiet_cycles + 1;
    end
    if (quiet_cycles == QUIET_LIMIT) begin
      fail($sformatf(
           "nothing moved for %0d cycles with the ready high, %s open with %0d of %0d combinations",
           QUIET_LIMIT,
           pending[0].name,
           pending[0].issued,
           pending[0].expected.size()
           ));
      $error("TEST FAILED");
      $finish;
    end
  end

  // ==========================================================================
  // STIMULUS HELPERS
  // ==========================================================================
  int event_number;
  int next_slot;

  task automatic load_patterns();
    int ids[$];
    foreach (scenario.pattern[id]) ids.push_back(id);
    foreach (ids[i]) begin
      @(posedge clk);
      table_write <= '{
          valid: 1'b1,
          target: TGT_PATTERN,
          addr: LOADER_ADDR_W'(ids[i]),
          data: LOADER_DATA_W'(scenario.pattern[ids[i]])
      };
    end
    @(posedge clk);
    table_write <= '0;
  endtask

  task automatic check_readback(int id);
    logic [LOADER_DATA_W-1:0] expected;
    expected = scenario.pattern.exists(id) ? LOADER_DATA_W'(scenario.pattern[id]) : '0;
    @(posedge clk);
    table_read <= '{valid: 1'b1, target: TGT_PATTERN, addr: LOADER_ADDR_W'(id)};
    @(posedge clk);
    table_read <= '0;
    repeat (8) begin
      @(posedge clk);
      if (table_rdata.valid) break;
    end
    checks++;
    if (!table_rdata.valid) begin
      fail($sformatf("no readback data for pattern %0d", id));
    end else if (table_rdata.data != expected) begin
      fail($sformatf("pattern %0d reads back %h", id, table_rdata.data));
    end
  endtask

  // Takes a slot, loads its data and queues the event's beats
  task automatic issue_event(comb_event e, int start_cycle);
    road_beat_t event_beats[$];
    int pauses[$];
    e.slot = next_slot;
    e.number = event_number;
    next_slot = (next_slot + 1) % SLOTS;
    event_number++;
    while (slot_owner[e.slot] != null) @(posedge clk);
    while (cycle < start_cycle) @(posedge clk);
    slot_owner[e.slot] = e;
    scenario.model(e, COMB_CAP);
    load_slot(e);
    snapshot[e.slot] <= '{majority: e.majority, dead_layers: e.dead, default: '0};
    slot_status[e.slot] <= '{invalid_layers: e.invalid, default: '0};
    @(posedge clk);
    e.start_cycle = cycle;
    pending.push_back(e);
    e.make_beats(event_beats, pauses);
    foreach (event_beats[i]) begin
      beats.push_back(event_beats[i]);
      beat_pause.push_back(pauses[i]);
      beat_event.push_back(e);
    end
  endtask

  task automatic wait_idle();
    while (pending.size() != 0 || beats.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic issue_events(comb_event events[$], int spacing);
    int start;
    start = cycle + 2;
    foreach (events[i]) issue_event(events[i], start + i * spacing);
    wait_idle();
  endtask

  task automatic run_events(comb_event events[$], int spacing);
    load_patterns();
    issue_events(events, spacing);
  endtask

  // ==========================================================================
  // DIRECTED CASES
  // ==========================================================================
  task automatic directed_single_roads();
    comb_event events[$];
    comb_event e;
    int counts[LAYERS];
    int dc[LAYERS];

    // every kind of single road
    for (int kind = 0; kind < 14; kind++) begin
      e = new($sformatf("single road kind %0d", kind), 3'd5);
      counts = '{1, 1, 1, 1, 1, 1};
      dc = '{0, 0, 0, 0, 0, 0};
      case (kind)
        0: e.majority = 3'd6;
        1: counts = '{2, 1, 3, 1, 1, 2};
        2: begin
          e.majority = 3'd6;
          counts = '{2, 1, 3, 1, 1, 2};
        end
        3: e.dead = 6'b000100;
        4: e.invalid = 6'b100000;
        5: dc[1] = 3;
        6: counts[4] = 0;
        7: begin
          dc = '{1, 0, 2, 0, 1, 0};
          counts = '{2, 1, 3, 1, 1, 1};
        end
        8: begin
          e.dead = 6'b000001;
          counts[3] = 0;
        end
        9: begin
          dc[0] = 3;
          dc[5] = 3;
        end
        10: counts = '{1, 1, 1, 1, 1, 20};
        11: counts = '{4, 4, 1, 1, 1, 1};
        12: begin
          e.majority = 3'd4;
          counts = '{1, 2, 1, 2, 1, 1};
        end
        default: counts = '{8, 8, 8, 8, 8, 8};
      endcase
      if (kind == 10) dc[5] = 2;
      scenario.simple_road(e, counts, dc);
      events.push_back(e);
    end

    // don't-care code 2 with 6 + 6 stubs in two superstrips
    e = new("don't-care 6 + 6", 3'd6);
    begin
      int ss[LAYERS];
      for (int layer = 0; layer < LAYERS; layer++) ss[layer] = scenario.fresh_ss();
      dc = '{0, 0, 2, 0, 0, 0};
      for (int n = 0; n < 6; n++) void'(e.add_stub(2, ss[2] + 1));
      for (int n = 0; n < 6; n++) void'(e.add_stub(2, ss[2] + 3));
      for (int layer = 0; layer < LAYERS; layer++) begin
        if (layer != 2) void'(e.add_stub(layer, ss[layer]));
      end
      void'(scenario.add_road(e, ss, dc));
    end
    events.push_back(e);

    // two missing layers, an empty event, and a road with every layer full
    e = new("two missing layers", 3'd4);
    counts = '{1, 0, 1, 1, 0, 1};
    dc = '{0, 0, 0, 0, 0, 0};
    scenario.simple_road(e, counts, dc);
    counts = '{2, 2, 2, 2, 2, 2};
    scenario.simple_road(e, counts, dc);
    events.push_back(e);
    e = new("empty event", 3'd5);
    events.push_back(e);

    run_events(events, 0);
    foreach (events[i]) begin
      if (events[i].name == "don't-care 6 + 6" && events[i].expected.size() != 12) begin
        fail("model gives the don't-care road other than 12 combinations");
      end
    end
  endtask

  task automatic directed_caps();
    comb_event events[$];
    comb_event e;
    int counts[LAYERS];
    int dc[LAYERS];
    dc = '{0, 0, 0, 1, 0, 0};

    // event cap: 40 roads of 16, with left-out roads past the cap
    e  = new("event cap", 3'd5);
    for (int r = 0; r < 40; r++) begin
      counts = '{1, 1, 1, 2 + r % 12, 1, 2};
      scenario.simple_road(e, counts, dc);
    end
    events.push_back(e);

    // road cap with left-out combinations cut in the middle
    e = new("road cap", 3'd5);
    counts = '{2, 1, 1, 1, 1, 5};
    scenario.simple_road(e, counts, '{0, 0, 0, 0, 0, 0});
    counts = '{1, 1, 1, 1, 1, 9};
    scenario.simple_road(e, counts, '{0, 0, 0, 0, 0, 1});
    events.push_back(e);
    run_events(events, 0);
  endtask

  // ==========================================================================
  // STREAMS
  // ==========================================================================
  // Events of one kind issued every EVENT_PERIOD cycles from an idle unit
  task automatic stream(string name, int count, bit heavy_first, ref comb_event events[$]);
    events.delete();
    scenario.clear();
    for (int i = 0; i < count; i++) begin
      comb_event e;
      e = heavy_first ? scenario.heavy_light($sformatf("%s %0d", name, i)) :
          scenario.light_heavy($sformatf("%s %0d", name, i));
      events.push_back(e);
      // the events share their patterns, so roads are renumbered from the first
      if (i != 0) begin
        foreach (e.roads[r]) e.roads[r] = events[0].roads[r];
        scenario.next_road = events[0].roads.size();
      end
    end
    run_events(events, EVENT_PERIOD);
  endtask

  // The first event starts from an idle unit and its light roads arrive at two
  // per cycle, so the rate is taken from the reports of the later events. The
  // backlog is the latency from the event's issue to its report.
  task automatic throughput_stream(string name, bit heavy_first);
    comb_event events[$];
    int span;
    int first_latency;
    int worst_latency;
    real per_event;
    stream(name, STREAM_EVENTS, heavy_first, events);
    foreach (events[i]) begin
      int latency;
      latency = events[i].report_cycle - events[i].start_cycle;
      $display(
          "%s: %0d roads, %0d combinations, latency %0d cycles, enumerator %0d, %0d after the previous",
          events[i].name, events[i].roads.size(), events[i].expected.size(), latency,
          events[i].report_cycle - events[i].first_comb,
          i == 0 ? 0 : events[i].report_cycle - events[i-1].report_cycle);
      if (i == 1) first_latency = latency;
      if (i >= 1 && latency > worst_latency) worst_latency = latency;
    end
    span = events[STREAM_EVENTS-1].report_cycle - events[0].report_cycle;
    per_event = real'(span) / real'(STREAM_EVENTS - 1);
    $display("%s: %.2f cycles per event over %0d events, latency %0d to %0d cycles", name,
             per_event, STREAM_EVENTS - 1, first_latency,
             events[STREAM_EVENTS-1].report_cycle - events[STREAM_EVENTS-1].start_cycle);
    checks++;
    if (span > EVENT_PERIOD * (STREAM_EVENTS - 1)) begin
      fail($sformatf("%s: %.2f cycles per event, over %0d", name, per_event, EVENT_PERIOD));
    end
    checks++;
    if (worst_latency > first_latency + STREAM_SLACK) begin
      fail($sformatf(
           "%s: latency grows from %0d to %0d cycles, the backlog builds up",
           name,
           first_latency,
           worst_latency
           ));
    end
  endtask

  function automatic string stream_name(int kind);
    case (kind)
      0: return "roads of 5";
      1: return "roads of 3";
      2: return "singles then roads of 16";
      3: return "roads of 16 then singles";
      4: return "a road of 16 and 14 singles, repeated";
      5: return "roads of 8 on one list";
      6: return "roads of 16";
      MIX_TWO_LISTS: return "roads of 16 on two lists among singles";
      MIX_TWO_LISTS_ENDS: return "a road of 16 on two lists first and last";
      MIX_FOUR_BY_FOUR: return "roads of 16 as 4 x 4";
      MIX_ONE_LIST_SINGLES: return "roads of 8 on one list and singles";
      MIX_CUT: return "a road cut at the grant";
      MIX_LEAVE_ONE_OUT: return "leave-one-out roads";
      MIX_RANDOM: return "random kinds at the caps";
      MIX_DEAL:
      return LANES == 2 ? "a single, a road of 16 and 12 singles, repeated"
          : "a single, a road of 16 and four empty roads, repeated";
      MIX_RUN_AHEAD: return "roads of 8 on one list among roads of 16";
      default: return "random at the caps";
    endcase
  endfunction

  // Mixes whose events all take the same time alone
  function automatic bit uniform_mix(int kind);
    return kind < STREAM_KINDS - 2 || (kind >= MIX_TWO_LISTS_ENDS && kind <= MIX_ONE_LIST_SINGLES)
        || kind == MIX_DEAL || kind == MIX_RUN_AHEAD;
  endfunction

  // Sizes repeated in order until the event reaches its cap, the last road cut at the grant
  function automatic void repeat_to_cap(ref int sizes[$], input int unit[$]);
    int total;
    total = 0;
    for (int r = 0; total < COMB_CAP && sizes.size() < ROAD_CAP; r++) begin
      sizes.push_back(unit[r%unit.size()]);
      total += unit[r%unit.size()] > 16 ? 16 : unit[r%unit.size()];
    end
  endfunction

  function automatic int kind_size(int size);
    return size > 16 ? 16 : size;
  endfunction

  // Leave-one-out roads at majority 5: a road of a x b stubs on layers 0 and 1 yields a x b full
  // combinations and a + b + 4ab that leave one layer out, 16 at most
  function automatic int leave_one_out_size(int size);
    return size == 1 ? 7 : (size == 2 ? 13 : 16);
  endfunction

  // Road kinds of the random mixes
  function automatic int random_kind();
    case ($urandom % 12)
      0, 1, 2: return 1;
      3: return $urandom_range(2, 4);
      4: return $urandom_range(5, 10);
      5: return 8;
      6: return $urandom % 2 == 0 ? 11 : 13;
      7: return 16;
      8: return TWO_LISTS;
      9: return FOUR_BY_FOUR;
      10: return NO_COMBS;
      default: return $urandom_range(12, 16);
    endcase
  endfunction

  // One event of a stream kind, scaled to the build's cap
  function automatic comb_event stream_event(int kind, string name);
    int sizes[$];
    int total;
    bit one_list;
    bit leave_one_out;
    comb_event e;
    one_list = kind == 5 || kind == MIX_ONE_LIST_SINGLES || kind == MIX_RUN_AHEAD;
    leave_one_out = kind == MIX_LEAVE_ONE_OUT;
    total = 0;
    case (kind)
      0: repeat (COMB_CAP / 5) sizes.push_back(5);
      1: repeat (COMB_CAP / 3) sizes.push_back(3);
      2: begin
        repeat (COMB_CAP - 1 - 16 * HEAVY_ROADS) sizes.push_back(1);
        repeat (HEAVY_ROADS) sizes.push_back(16);
      end
      3: begin
        repeat (HEAVY_ROADS) sizes.push_back(16);
        repeat (COMB_CAP - 1 - 16 * HEAVY_ROADS) sizes.push_back(1);
      end
      4: begin
        repeat (COMB_CAP / 30) begin
          sizes.push_back(16);
          repeat (14) sizes.push_back(1);
        end
      end
      5: repeat (COMB_CAP / 8) sizes.push_back(8);
      6: repeat (COMB_CAP / 16) sizes.push_back(16);

      // two-list roads among singles, a random run of singles after each
      MIX_TWO_LISTS: begin
        while (total < COMB_CAP && sizes.size() < ROAD_CAP) begin
          sizes.push_back(TWO_LISTS);
          total += 16;
          repeat ($urandom_range(
              2, 14
          )) begin
            if (total < COMB_CAP && sizes.size() < ROAD_CAP) begin
              sizes.push_back(1);
              total++;
            end
          end
        end
      end

      // a two-list road first and last, singles and two-list roads between
      MIX_TWO_LISTS_ENDS: begin
        int middle;
        int heavy;
        middle = COMB_CAP - 32 < ROAD_CAP - 2 ? COMB_CAP - 32 : ROAD_CAP - 2;
        heavy  = (COMB_CAP - 32 - middle) / 15;
        repeat (middle) sizes.push_back(1);
        repeat (heavy) sizes[$urandom%sizes.size()] = TWO_LISTS;
        sizes.push_front(TWO_LISTS);
        sizes.push_back(TWO_LISTS);
      end
      MIX_FOUR_BY_FOUR: repeat (COMB_CAP / 16) sizes.push_back(FOUR_BY_FOUR);
      MIX_ONE_LIST_SINGLES: repeat_to_cap(sizes, '{8, 1});

      // the cap falls inside a road of 16 or 13, with roads past it
      MIX_CUT: begin
        int cut_kinds[5] = '{TWO_LISTS, FOUR_BY_FOUR, 16, 13, TWO_LISTS};
        int cut;
        int into;
        cut  = cut_kinds[$urandom%5];
        into = $urandom_range(1, kind_size(cut) - 1);
        while (total < COMB_CAP - into) begin
          int size;
          size = $urandom_range(1, 16);
          if (size > COMB_CAP - into - total) size = COMB_CAP - into - total;
          sizes.push_back(size);
          total += size;
        end
        sizes.push_back(cut);
        repeat ($urandom_range(1, 4)) sizes.push_back($urandom_range(1, 16));
      end

      // majority 5, every layer present
      MIX_LEAVE_ONE_OUT: begin
        int past;
        past = $urandom_range(0, 20);
        while (total < COMB_CAP + past && sizes.size() < ROAD_CAP) begin
          int size;
          size = $urandom % 3 == 0 ? 1 : ($urandom % 2 == 0 ? 2 : $urandom_range(3, 4));
          sizes.push_back(size);
          total += leave_one_out_size(size);
        end
      end

      MIX_RANDOM: begin
        int past;
        past = $urandom_range(0, 24);
        leave_one_out = $urandom % 4 == 0;
        while (total < COMB_CAP + past && sizes.size() < ROAD_CAP) begin
          int size;
          size = random_kind();
          sizes.push_back(size);
          if (size != NO_COMBS) begin
            total += leave_one_out ? leave_one_out_size(kind_size(size)) : kind_size(size);
          end
        end
      end
      MIX_DEAL: begin
        if (LANES == 2) repeat_to_cap(sizes, '{1, 16, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1});
        else repeat_to_cap(sizes, '{1, 16, NO_COMBS, NO_COMBS, NO_COMBS, NO_COMBS});
      end
      MIX_RUN_AHEAD: repeat_to_cap(sizes, '{8, FOUR_BY_FOUR, 16, FOUR_BY_FOUR, 8, 8, FOUR_BY_FOUR});
      default: scenario.sizes_at_cap(sizes, COMB_CAP);
    endcase
    e = scenario.sized_event(name, sizes, one_list);
    if (leave_one_out) e.majority = 3'd5;
    return e;
  endfunction

  // An event keeps up when its latency in the stream, from its issue to its marker, stays
  // within STREAM_SLACK of its latency in an idle unit. The slack also covers the jitter of the
  // first and last marker in the mean spacing. Occupancy runs from the event's first road
  // taken, or from the previous marker where that came later, to its own marker.
  task automatic stream_figures(string name, comb_event events[$], int alone[$], bit check_rate,
                                bit uniform);
    int  worst_wait;
    int  worst_occupancy;
    int  span;
    int  intervals;
    real per_event;
    worst_wait = 0;
    worst_occupancy = 0;
    foreach (events[i]) begin
      int latency;
      int occupancy;
      int from;
      from = events[i].first_accept;
      if (i != 0 && events[i-1].report_cycle > from) from = events[i-1].report_cycle;
      occupancy = events[i].report_cycle - from;
      latency   = events[i].report_cycle - events[i].start_cycle;
      $display(
          "%s: %0d roads, %0d combinations, first road to marker %0d, occupancy %0d, %0d after the previous, latency %0d, %0d alone",
          events[i].name, events[i].roads.size(), events[i].expected.size(),
          events[i].report_cycle - events[i].first_accept, occupancy,
          i == 0 ? 0 : events[i].report_cycle - events[i-1].report_cycle, latency,
          alone[i%alone.size()]);
      checks++;
      if (latency > alone[i%alone.size()] + STREAM_SLACK) begin
        fail($sformatf(
             "%s: latency %0d cycles in the stream, %0d alone",
             events[i].name,
             latency,
             alone[i%alone.size()]
             ));
      end
      if (latency - alone[i%alone.size()] > worst_wait)
        worst_wait = latency - alone[i%alone.size()];
      if (i >= STEADY_FROM && occupancy > worst_occupancy) worst_occupancy = occupancy;
    end

    // Mixed events differ in their own latency, which is taken out of the marker spacing
    intervals = events.size() - STEADY_FROM;
    span = events[events.size()-1].report_cycle - events[STEADY_FROM-1].report_cycle;
    if (!uniform) begin
      span -= alone[(events.size()-1)%alone.size()] - alone[(STEADY_FROM-1)%alone.size()];
    end
    per_event = real'(span) / real'(intervals);
    $display("%s: %.2f cycles per event in steady state%s, occupancy up to %0d, waits up to %0d",
             name, per_event, uniform ? "" : " (own latencies taken out)", worst_occupancy,
             worst_wait);
    if (check_rate) begin
      checks++;
      if (span > EVENT_PERIOD * intervals + STREAM_SLACK) begin
        fail($sformatf("%s: %.2f cycles per event", name, per_event));
      end
    end
  endtask

  // Each mix runs alone first, then the stream repeats the mixes with fresh stubs. The pattern
  // table holds up to PATTERNS / ROAD_CAP mixes.
  task automatic mix_stream(int kind);
    comb_event mixes[$];
    comb_event events[$];
    int alone[$];
    scenario.clear();
    for (int i = 0; i < STREAM_LENGTH && i < PATTERNS / ROAD_CAP; i++) begin
      mixes.push_back(stream_event(kind, $sformatf("%s alone %0d", stream_name(kind), i)));
    end
    load_patterns();
    foreach (mixes[i]) begin
      comb_event one[$];
      one.push_back(mixes[i]);
      issue_events(one, 0);
      alone.push_back(mixes[i].report_cycle - mixes[i].start_cycle);
    end
    for (int i = 0; i < STREAM_LENGTH; i++) begin
      events.push_back(scenario.sized_again(
                       $sformatf("%s %0d", stream_name(kind), i), mixes[i%mixes.size()]));
    end
    issue_events(events, EVENT_PERIOD);
    foreach (events[i]) begin
      checks++;
      if (events[i].aborted) fail($sformatf("%s: cut at its deadline", events[i].name));
    end
    stream_figures(stream_name(kind), events, alone,
                   kind < STREAM_KINDS - 2 || kind >= MIX_TWO_LISTS, uniform_mix(kind));
  endtask

  task automatic stream_kinds();
    for (int kind = 0; kind < STREAM_KINDS; kind++) mix_stream(kind);
  endtask

  // ==========================================================================
  // RANDOM EVENTS
  // ==========================================================================
  // Batches of eight keep the patterns of a batch within the small build
  task automatic random_events(int count, int spacing);
    for (int batch = 0; batch < count; batch += 8) begin
      comb_event events[$];
      scenario.clear();
      for (int i = batch; i < batch + 8 && i < count; i++) begin
        events.push_back(scenario.random_event($sformatf("random %0d", i)));
      end
      run_events(events, spacing);
    end
  endtask

  // Random events at random distances, then random events at the caps back to back
  task automatic order_cases();
    for (int batch = 0; batch < 3; batch++) begin
      comb_event events[$];
      int start;
      scenario.clear();
      for (int i = 0; i < 8; i++) begin
        events.push_back(scenario.random_event($sformatf("random %0d.%0d", batch, i)));
      end
      load_patterns();
      start = cycle + 2;
      foreach (events[i]) begin
        start += $urandom_range(0, 200);
        issue_event(events[i], start);
      end
      wait_idle();
    end
    for (int batch = 0; batch < 2; batch++) begin
      comb_event events[$];
      scenario.clear();
      for (int i = 0; i < 8; i++) begin
        string name;
        name = $sformatf("at the caps %0d.%0d", batch, i);
        events.push_back(stream_event(STREAM_KINDS - 1, name));
      end
      run_events(events, 0);
    end
  endtask

  task automatic aborted_events();
    comb_event events[$];
    comb_event e;
    scenario.clear();
    e = scenario.heavy_light("abort mid-event");
    e.abort_after = 40;
    events.push_back(e);
    e = scenario.random_event("after abort");
    events.push_back(e);
    e = scenario.random_event("abort before the first road");
    e.abort_after = 0;
    events.push_back(e);
    e = scenario.random_event("after second abort");
    events.push_back(e);
    run_events(events, 0);
  endtask

  // ==========================================================================
  // ROW CLOSING
  // ==========================================================================
  function automatic comb_event paused_pair(int pause);
    comb_event e;
    e = scenario.sized_event($sformatf("roads of 3 and 3, %0d cycles apart", pause), '{3, 3}, 1'b0);
    e.roads_per_beat = '{1, 1};
    e.beat_pause[1] = pause;
    return e;
  endfunction

  task automatic row_cases();
    comb_event events[$];
    comb_event e;
    int sizes[$];
    int pauses[4] = '{20, 57, 113, 200};
    scenario.clear();

    // two roads of one group, apart by a pause
    foreach (pauses[i]) events.push_back(paused_pair(pauses[i]));

    // one road a beat, with pauses ahead of some
    repeat (14) sizes.push_back($urandom_range(1, 7));
    e = scenario.sized_event("one road a beat with pauses", sizes, 1'b0);
    foreach (sizes[i]) begin
      e.roads_per_beat.push_back(1);
      if ($urandom % 2 == 0) e.beat_pause[i] = $urandom_range(20, 200);
    end
    events.push_back(e);

    // the end on a beat of its own, after a pause
    e = scenario.sized_event("end after a pause", '{5}, 1'b0);
    e.trailing_last = 1'b1;
    e.beat_pause[1] = 150;
    events.push_back(e);
    e = scenario.sized_event("after the paused end", '{16, 3, 16}, 1'b0);
    events.push_back(e);
    run_events(events, 0);

    // an event that ends within a group, then a long gap before the next
    for (int round = 0; round < 2; round++) begin
      comb_event alone[$];
      ready_percent = round == 0 ? 100 : 50;
      e = scenario.sized_event($sformatf("ends within a group %0d", round), '{3, 2, 2}, 1'b0);
      alone.push_back(e);
      run_events(alone, 0);
      checks++;
      if (round == 0 && e.report_cycle - e.last_accept > END_LIMIT) begin
        fail($sformatf(
             "%s: marker %0d cycles after the last road", e.name, e.report_cycle - e.last_accept));
      end
      repeat (QUIET_LIMIT + 500) @(posedge clk);
      alone.delete();
      e = scenario.sized_event($sformatf("after the gap %0d", round), '{7, 1, 16}, 1'b0);
      alone.push_back(e);
      run_events(alone, 0);
    end
    ready_percent = 100;
  endtask

  // ==========================================================================
  // STALLS
  // ==========================================================================
  function automatic void push_ready(bit level, int cycles);
    ready_span_t span;
    span.level  = level;
    span.cycles = cycles;
    ready_plan.push_back(span);
  endfunction

  task automatic stall_cases();
    comb_event events[$];
    int kinds[4] = '{6, 2, 5, 8};
    scenario.clear();
    foreach (kinds[i]) events.push_back(stream_event(kinds[i], $sformatf("long stalls %0d", i)));
    load_patterns();
    push_ready(1'b1, 40);
    push_ready(1'b0, 400);
    push_ready(1'b1, 5);
    push_ready(1'b0, 250);
    for (int i = 0; i < 200; i++) push_ready(1'(i % 2), 1);
    push_ready(1'b0, 600);
    for (int i = 0; i < 60; i++) push_ready(1'(i % 2), $urandom_range(1, 80));
    issue_events(events, 0);
    ready_plan.delete();

    // random on and off under heavy roads
    events.delete();
    scenario.clear();
    for (int i = 0; i < 8; i++) begin
      events.push_back(stream_event(
                       i % 2 == 0 ? 5 : STREAM_KINDS - 1, $sformatf("random ready %0d", i)));
    end
    ready_percent = 25;
    run_events(events, 0);
    ready_percent = 100;
    random_events(8, 0);
  endtask

  // ==========================================================================
  // EVENT ENDS
  // ==========================================================================
  function automatic comb_event empty_event(string name);
    comb_event e;
    e = new(name, 3'd5);
    return e;
  endfunction

  function automatic comb_event wildcard_event(string name);
    comb_event e;
    e = new(name, 3'd5);
    repeat (9) scenario.simple_road(e, '{1, 1, 1, 1, 1, 1}, '{3, 3, 3, 3, 3, 3});
    return e;
  endfunction

  function automatic comb_event unfittable_event(string name);
    comb_event e;
    e = new(name, 3'd4);
    repeat (7) scenario.simple_road(e, '{1, 0, 2, 1, 0, 1}, '{0, 0, 0, 0, 0, 0});
    scenario.simple_road(e, '{1, 1, 1, 1, 1, 1}, '{3, 0, 0, 3, 0, 0});
    return e;
  endfunction

  // Roads past the cap, granted nothing
  function automatic comb_event past_cap_event(string name);
    int sizes[$];
    repeat (COMB_CAP / 16 + 6) sizes.push_back(16);
    return scenario.sized_event(name, sizes, 1'b0);
  endfunction

  task automatic end_cases();
    for (int round = 0; round < 3; round++) begin
      comb_event events[$];
      scenario.clear();
      ready_percent = round == 2 ? 60 : 100;
      events.push_back(stream_event(STREAM_KINDS - 1, "full before empty"));
      events.push_back(empty_event("empty"));
      events.push_back(stream_event(6, "full after empty"));
      events.push_back(wildcard_event("wildcard roads"));
      events.push_back(stream_event(2, "full after wildcards"));
      events.push_back(unfittable_event("unfittable roads"));
      events.push_back(stream_event(STREAM_KINDS - 1, "full after unfittable"));
      events.push_back(empty_event("empty twice, first"));
      events.push_back(empty_event("empty twice, second"));
      events.push_back(past_cap_event("roads past the cap"));
      events.push_back(wildcard_event("wildcards after the cap"));
      events.push_back(stream_event(0, "full at the end"));
      foreach (events[i]) events[i].name = $sformatf("%s, round %0d", events[i].name, round);
      run_events(events, round == 1 ? EVENT_PERIOD : 0);
    end
    ready_percent = 100;
  endtask

  // ==========================================================================
  // ABORTS
  // ==========================================================================
  task automatic abort_cases();
    comb_event events [$];
    comb_event e;
    comb_event front;
    comb_event behind;

    // aborted before its roads arrive, behind a full event
    scenario.clear();
    events.push_back(stream_event(6, "full before the early abort"));
    e = stream_event(STREAM_KINDS - 1, "aborted before its roads");
    e.abort_from_issue = 0;
    e.beat_pause[0] = 40;
    events.push_back(e);
    events.push_back(stream_event(2, "after the early abort"));
    run_events(events, 0);
    checks++;
    if (e.issued != 0) fail($sformatf("%s: %0d combinations issued", e.name, e.issued));

    // aborted in the middle of its combinations, while its roads still arrive and after
    events.delete();
    scenario.clear();
    e = stream_event(2, "aborted after 100 combinations");
    e.abort_after_combs = 100;
    events.push_back(e);
    events.push_back(stream_event(6, "after the first mid abort"));
    e = stream_event(0, "aborted past half its combinations");
    e.abort_after_combs = COMB_CAP / 2 + 44;
    events.push_back(e);
    events.push_back(stream_event(5, "after the second mid abort"));
    run_events(events, 0);

    // aborted while its roads are counted, behind an event still at work
    events.delete();
    scenario.clear();
    events.push_back(stream_event(6, "full in front of the counted abort"));
    e = stream_event(STREAM_KINDS - 1, "aborted in the count stage");
    e.abort_after = 2;
    events.push_back(e);
    events.push_back(stream_event(3, "after the counted abort"));
    run_events(events, 0);

    // the event in front aborted while the next one's roads are counted
    events.delete();
    scenario.clear();
    e = stream_event(6, "aborted in front");
    e.abort_after_combs = 60;
    events.push_back(e);
    events.push_back(stream_event(2, "counted behind the abort"));
    run_events(events, 0);

    // a flush of two events at once, and the event after it
    events.delete();
    scenario.clear();
    front  = stream_event(6, "flushed at work");
    behind = stream_event(STREAM_KINDS - 1, "flushed while counted");
    events.push_back(front);
    events.push_back(behind);
    e = stream_event(0, "after the flush");
    events.push_back(e);
    load_patterns();
    issue_event(front, cycle);
    issue_event(behind, cycle);
    while (front.issued < 100) @(posedge clk);
    flush_request = 1'b1;
    @(posedge clk);
    @(posedge clk);
    checks++;
    if (!front.aborted || !behind.aborted) fail("flush did not reach both events");
    issue_event(e, cycle);
    wait_idle();

    // aborted while the ready is low, then released
    events.delete();
    scenario.clear();
    e = stream_event(6, "aborted in a stall");
    e.abort_after = 60;
    events.push_back(e);
    events.push_back(stream_event(STREAM_KINDS - 1, "after the stalled abort"));
    load_patterns();
    push_ready(1'b1, 45);
    push_ready(1'b0, 300);
    issue_events(events, 0);
    ready_plan.delete();

    // at every distance from the first road, over random events
    for (int distance = 0; distance < 24; distance += 3) begin
      events.delete();
      scenario.clear();
      e = stream_event(distance % 2 == 0 ? 6 : 1, $sformatf("aborted %0d cycles in", distance));
      e.abort_after = distance;
      events.push_back(e);
      events.push_back(scenario.random_event($sformatf("after the abort at %0d", distance)));
      run_events(events, 0);
    end
    aborted_events();
  endtask

  // ==========================================================================
  // EVENT CHANGES
  // ==========================================================================
  // Each event starts with a road of 16 and ends in roads of 8 on one list, whose groups lie
  // 16, 32 or 48 groups into the event, and the next event follows at once
  function automatic comb_event slow_end_event(string name, int windows);
    int sizes[$];
    int first;
    int singles;
    int first_kinds[3] = '{TWO_LISTS, FOUR_BY_FOUR, 16};
    first   = first_kinds[$urandom%3];
    singles = 16 * LANES * windows - 16 + $urandom_range(0, 2 * LANES) - LANES;
    sizes.push_back(first);
    repeat (singles) sizes.push_back(1);
    repeat ($urandom_range(2, 4)) sizes.push_back(8);
    return scenario.sized_event(name, sizes, 1'b1);
  endfunction

  task automatic event_change_cases();
    for (int round = 0; round < 8; round++) begin
      comb_event events[$];
      scenario.clear();
      ready_percent = round == 7 ? 70 : 100;
      for (int i = 0; i < 8; i++) begin
        events.push_back(slow_end_event($sformatf("slow end %0d.%0d", round, i), 1 + (round + i) % 3
                         ));
      end
      run_events(events, round == 6 ? EVENT_PERIOD : 0);
    end
    ready_percent = 100;
  endtask

  // ==========================================================================
  // HELD LAST ROADS
  // ==========================================================================
  // Events of heavy roads, then singles, back to back under a long stall fill the lanes and then
  // the road input, so that the last road of a later event waits for a lane while its end has
  // passed the grant. A last beat held at the port shows that the case arose.
  task automatic last_road_cases();
    int held;
    int heavy;
    int singles;
    heavy = COMB_CAP / 32 - 1;
    singles = ROAD_CAP - heavy - 1 < COMB_CAP - 16 * heavy - 16 ? ROAD_CAP - heavy - 1
        : COMB_CAP - 16 * heavy - 16;
    held = 0;
    for (int round = 0; round < 6; round++) begin
      comb_event events[$];
      scenario.clear();
      for (int i = 0; i < SLOTS; i++) begin
        int sizes[$];
        comb_event e;
        repeat (heavy) sizes.push_back(round % 3 == 2 ? 8 : TWO_LISTS);
        repeat (singles) sizes.push_back(1);
        sizes.push_back(i % 2 == 0 ? 1 : $urandom_range(2, 16));
        e = scenario.sized_event($sformatf("held last road %0d.%0d", round, i), sizes,
                                 round % 3 == 2);
        if ((sizes.size() % 2 == 0) == (round % 2 == 0)) e.roads_per_beat.push_back(1);
        events.push_back(e);
      end
      load_patterns();
      if (round < 4) begin
        push_ready(1'b1, 10 + 30 * round);
        push_ready(1'b0, 1500);
      end else begin
        ready_percent = 20;
      end
      issue_events(events, 0);
      ready_plan.delete();
      ready_percent = 100;
      foreach (events[i]) held += int'(events[i].last_held);
    end
    $display("last road beat held at the port in %0d events", held);
    checks++;
    if (held == 0) fail("no last road waited at the port, so none waited for a lane");
  endtask

  // ==========================================================================
  // ABORTS WITH WAITING EVENTS
  // ==========================================================================
  // A heavy event is aborted, or everything is flushed, while the next event's roads are all in
  // the unit, and the events after it must come out whole
  task automatic abort_waiting_cases();
    int waiting;
    waiting = 0;
    for (int round = 0; round < 8; round++) begin
      comb_event events[$];
      comb_event front;
      comb_event next;
      comb_event after [$];
      scenario.clear();
      ready_percent = round >= 6 ? 70 : 100;
      front = stream_event(round % 2 == 0 ? MIX_RUN_AHEAD : MIX_TWO_LISTS,
                           $sformatf("aborted front %0d", round));
      next =
          stream_event(round % 3 == 0 ? MIX_FOUR_BY_FOUR : 6, $sformatf("waiting next %0d", round));
      after.push_back(stream_event(MIX_DEAL, $sformatf("first after %0d", round)));
      after.push_back(stream_event(STREAM_KINDS - 1, $sformatf("second after %0d", round)));
      case (round % 4)
        0: front.abort_after_combs = COMB_CAP / 2;
        1: front.abort_after_combs = COMB_CAP - 3 * LANES;
        2: begin
          front.abort_from_issue = 90;
          next.abort_from_issue  = 30;
        end
        default: ;
      endcase
      load_patterns();
      issue_event(front, cycle);
      issue_event(next, cycle);
      if (round % 4 == 3) begin
        while (front.issued < COMB_CAP / 3 + 16 * round) @(posedge clk);
        flush_request = 1'b1;
        @(posedge clk);
        @(posedge clk);
        checks++;
        if (!front.aborted || !next.aborted) fail("flush did not reach both events");
      end else begin
        while (front.report_cycle < 0) @(posedge clk);
      end
      foreach (after[i]) issue_event(after[i], cycle);
      wait_idle();
      $display("%s: aborted in cycle %0d, %0d of %0d issued; %s last road taken in cycle %0d",
               front.name, front.abort_cycle, front.issued, front.expected.size(), next.name,
               next.last_accept);
      if (front.abort_cycle >= 0 && next.last_accept >= 0 && next.last_accept < front.abort_cycle) begin
        waiting++;
      end
      foreach (after[i]) check_whole(after[i]);
    end
    ready_percent = 100;
    checks++;
    if (waiting < 4) begin
      fail($sformatf(
           "the next event's roads were all taken before the abort in %0d rounds only", waiting));
    end
  endtask

  // ==========================================================================
  // ABORT OF QUEUED ROADS
  // ==========================================================================
  // A stall holds a heavy event in the lanes, so that most roads of the event behind it wait in
  // the road queue, with the roads of a third event behind those. The middle event is aborted
  // and the stall ends in the same cycle. Its marker must follow the heavy event's marker, or
  // the abort where that came later, within QUEUED_DROP_LIMIT cycles, and the third event must
  // come out whole.
  function automatic int queued_entries(int slot);
    int count;
    int stored;
    count  = 0;
    stored = int'(eam_comb_pkg::QUEUE_W'(u_dut.u_queue.write_r - u_dut.u_queue.read_r));
    for (int k = 0; k < stored; k++) begin
      int position;
      position = (int'(u_dut.u_queue.read_r) + k) % eam_comb_pkg::QUEUE_DEPTH;
      if (int'(u_dut.u_queue.shadow_slot_r[position]) == slot) count++;
    end
    return count;
  endfunction

  task automatic abort_queued_cases();
    int middles[4] = '{2, 3, 2, 2};
    int nexts[4] = '{6, 5, MIX_FOUR_BY_FOUR, 0};
    int longest;
    longest = 0;
    foreach (middles[round]) begin
      comb_event heavy;
      comb_event middle;
      comb_event next;
      comb_event later[2];
      int queued;
      int took;
      scenario.clear();
      heavy  = stream_event(6, $sformatf("heavy before the queued abort %0d", round));
      middle = stream_event(middles[round], $sformatf("aborted in the queue %0d", round));
      next   = stream_event(nexts[round], $sformatf("after the queued abort %0d", round));
      load_patterns();
      push_ready(1'b1, 10);
      push_ready(1'b0, 100000);
      issue_event(heavy, cycle);
      issue_event(middle, cycle);
      issue_event(next, cycle);
      while (next.last_accept < 0) @(posedge clk);
      repeat (24) @(posedge clk);
      queued = queued_entries(middle.slot);
      middle.abort_from_issue = cycle - middle.start_cycle;
      @(posedge clk);
      ready_plan.delete();
      wait_idle();
      took = middle.report_cycle - (heavy.report_cycle > middle.abort_cycle ? heavy.report_cycle
          : middle.abort_cycle);
      $display("%s: %0d of its entries stored at the abort, marker %0d cycles after the %s",
               middle.name, queued, took,
               heavy.report_cycle > middle.abort_cycle ? "heavy event's marker" : "abort");
      if (took > longest) longest = took;
      checks += 3;
      if (queued < QUEUED_LEAST) begin
        fail($sformatf("%s: only %0d of its entries stored at the abort", middle.name, queued));
      end
      if (took > QUEUED_DROP_LIMIT) begin
        fail($sformatf(
             "%s: marker %0d cycles late, more than %0d", middle.name, took, QUEUED_DROP_LIMIT));
      end
      if (!middle.aborted) fail($sformatf("%s: no deadline bit", middle.name));
      later[0] = heavy;
      later[1] = next;
      foreach (later[i]) check_whole(later[i]);
    end
    $display("queued aborts: longest marker %0d cycles late", longest);
  endtask

  // ==========================================================================
  // ABORTS AT EVERY STAGE
  // ==========================================================================
  // Each stage takes an abort of the event at work, with the next event's roads waiting behind
  // it, and a flush of both. Two more events follow the target's marker and must come out whole.
  function automatic string stage_name(stage_t kind);
    case (kind)
      STAGE_COUNT: return "count";
      STAGE_GRANT: return "grant";
      STAGE_QUEUE: return "queue";
      STAGE_DEAL: return "deal";
      STAGE_WALK: return "walk";
      STAGE_CANDIDATE: return "candidate";
      STAGE_ISSUE: return "issue";
      STAGE_READ: return "read";
      STAGE_STORE: return "store";
      STAGE_WINDOW: return "window";
      STAGE_MERGE: return "merge";
      STAGE_TAKE: return "take";
      STAGE_BEAT: return "beat";
      STAGE_END_WRITE: return "end write";
      STAGE_END_ENTRY: return "end entry";
      STAGE_END_DECISION: return "end decision";
      default: return "marker";
    endcase
  endfunction

  function automatic int stage_skip_range(stage_t kind);
    case (kind)
      STAGE_COUNT, STAGE_GRANT: return 3;
      STAGE_DEAL: return 2;
      STAGE_QUEUE: return 20;
      STAGE_END_WRITE, STAGE_END_ENTRY, STAGE_END_DECISION, STAGE_MARKER: return 0;
      default: return 40;
    endcase
  endfunction

  task automatic abort_stage_cases();
    int targets[3] = '{6, MIX_TWO_LISTS, 4};
    for (int kind = 0; kind < STAGES; kind++) begin
      for (int flush = 0; flush < 2; flush++) begin
        stage_t stage;
        string how;
        comb_event target;
        comb_event next;
        comb_event after[2];
        stage = stage_t'(kind);
        how   = flush ? "flushed" : "aborted";
        scenario.clear();
        // Roads wait in the queue only once the lanes' road buffers are full, so the queue's
        // target has the most roads
        target = stream_event(
            stage == STAGE_QUEUE ? 4 : targets[(kind+flush)%3],
            $sformatf(
                "%s at the %s", how, stage_name(stage))
        );
        next = stream_event(
            kind % 2 == 0 ? MIX_FOUR_BY_FOUR : 2,
            $sformatf(
                "waiting behind the %s %s", stage_name(stage), how)
        );
        after[0] =
            stream_event(MIX_DEAL, $sformatf("first after the %s %s", stage_name(stage), how));
        after[1] =
            scenario.random_event($sformatf("second after the %s %s", stage_name(stage), how));
        load_patterns();

        // A stall holds the roads in the queue and the combinations in the windows
        if (stage == STAGE_QUEUE || stage == STAGE_WINDOW) begin
          push_ready(1'b1, 20);
          push_ready(1'b0, 200);
        end
        stage_kind  = stage;
        stage_skip  = $urandom_range(0, stage_skip_range(stage));
        stage_flush = flush;
        stage_event = target;

        // Armed once both events are in the unit, so that a flush reaches both
        issue_event(target, cycle);
        issue_event(next, cycle);
        stage_armed = 1'b1;
        while (target.report_cycle < 0) @(posedge clk);
        ready_plan.delete();
        foreach (after[i]) issue_event(after[i], cycle);
        wait_idle();
        $display("%s: aborted in cycle %0d, %0d of %0d issued, marker in cycle %0d%s", target.name,
                 target.abort_cycle, target.issued, target.expected.size(), target.report_cycle,
                 target.aborted ? " with the deadline bit" : "");

        checks++;
        if (stage_armed || target.abort_cycle < 0) begin
          fail($sformatf("%s: the stage was not reached", target.name));
          stage_armed = 1'b0;
        end

        // An abort ahead of the end's decision cuts the event
        if (stage != STAGE_TAKE && stage != STAGE_BEAT && stage != STAGE_MARKER) begin
          checks++;
          if (!target.aborted) fail($sformatf("%s: no deadline bit", target.name));
        end
        checks++;
        if (flush && next.abort_cycle != target.abort_cycle) begin
          fail($sformatf("%s: not flushed with the target", next.name));
        end else if (!flush && (next.aborted || next.issued != next.expected.size())) begin
          fail($sformatf("%s: %0d of %0d combinations", next.name, next.issued, next.expected.size()
               ));
        end
        foreach (after[i]) check_whole(after[i]);
      end
    end
  endtask

  // ==========================================================================
  // RUN AHEAD
  // ==========================================================================
  // Slow lists of one lane hold the merge while the others write ahead, first at full rate, then
  // under stalls that fill the windows before the merge resumes
  task automatic run_ahead_cases();
    mix_stream(MIX_RUN_AHEAD);
    for (int round = 0; round < 3; round++) begin
      comb_event events[$];
      scenario.clear();
      for (int i = 0; i < 8; i++) begin
        events.push_back(stream_event(
                         i % 2 == 0 ? MIX_RUN_AHEAD : MIX_ONE_LIST_SINGLES,
                         $sformatf(
                             "run ahead under stalls %0d.%0d", round, i)
                         ));
      end
      load_patterns();
      if (round < 2) begin
        for (int span = 0; span < 40; span++) begin
          push_ready(1'b0, 20 + 20 * round + $urandom % 20);
          push_ready(1'b1, $urandom_range(4, 30));
        end
      end else begin
        ready_percent = 50;
      end
      issue_events(events, 0);
      ready_plan.delete();
      ready_percent = 100;
    end
  endtask

  // ==========================================================================
  // RESET
  // ==========================================================================
  // Sized roads below the cap, so that no strobe of an event lost to the reset is counted
  function automatic comb_event below_cap_event(string name);
    int sizes [$];
    int total;
    total = 0;
    while (total < COMB_CAP - 24 && sizes.size() < ROAD_CAP - 1) begin
      sizes.push_back($urandom_range(1, 8));
      total += sizes[$];
    end
    return scenario.sized_event(name, sizes, 1'b0);
  endfunction

  task automatic reset_cases();
    for (int round = 0; round < 3; round++) begin
      comb_event lost [$];
      comb_event after[$];
      scenario.clear();
      for (int i = 0; i < 3; i++) begin
        lost.push_back(below_cap_event($sformatf("lost to reset %0d.%0d", round, i)));
        after.push_back(below_cap_event($sformatf("after reset %0d.%0d", round, i)));
      end
      load_patterns();
      ready_percent = round == 1 ? 50 : 100;
      foreach (lost[i]) issue_event(lost[i], cycle);
      while (lost[round].first_comb < 0) @(posedge clk);
      repeat (5 + 20 * round) @(posedge clk);

      // reset, then clear the testbench once the source has stopped
      rst_n <= 1'b0;
      @(posedge clk);
      @(posedge clk);
      pending.delete();
      beats.delete();
      beat_pause.delete();
      beat_event.delete();
      foreach (slot_owner[s]) slot_owner[s] = null;
      next_lane = 0;

      // the next event's first beat waits at the port through the end of the reset
      offer_in_reset = 1'b1;
      issue_event(after[0], cycle);
      repeat (RESET_CYCLES) @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
      checks++;
      if (!road_valid || !road_ready) begin
        fail($sformatf(
             "road beat not taken in the first cycle after reset (valid %0d ready %0d)",
             road_valid,
             road_ready
             ));
      end
      offer_in_reset = 1'b0;
      for (int i = 1; i < 3; i++) issue_event(after[i], cycle);
      wait_idle();
      foreach (after[i]) begin
        checks++;
        if (after[i].report_cycle < 0) fail($sformatf("%s: no marker", after[i].name));
      end
    end
    ready_percent = 100;
  endtask

  // ==========================================================================
  // ONE-CYCLE RESETS
  // ==========================================================================
  localparam int PULSE_ROUNDS = 9;
  localparam int READBACK_LIMIT = 64;

  typedef enum int {
    PULSE_AFTER_COMB,
    PULSE_AT_MARKER,
    PULSE_ANY_CYCLE
  } pulse_kind_t;

  // Every output valid low, sampled at the end of a cycle of reset or the cycle after it
  task automatic check_quiet(string when);
    checks++;
    if (report.valid) fail($sformatf("report %s", when));
    if (event_strobe != '0) fail($sformatf("event strobe %h %s", event_strobe, when));
    if (table_rdata.valid) fail($sformatf("readback data %s", when));
    for (int lane = 0; lane < LANES; lane++) begin
      if (comb[lane].valid || comb[lane].last) fail($sformatf("lane %0d issues %s", lane, when));
    end
    for (int layer = 0; layer < LAYERS; layer++) begin
      for (int k = 0; k < 2; k++) begin
        if (head_read[layer][k].valid) fail($sformatf("head read on layer %0d %s", layer, when));
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (stub_read[layer][lane].valid) fail($sformatf("stub read on layer %0d %s", layer, when));
      end
    end
  endtask

  // issue_event without its waits, for an event whose first beat is due in the next cycle
  function automatic void queue_event(comb_event e);
    road_beat_t event_beats[$];
    int pauses[$];
    e.slot = next_slot;
    e.number = event_number;
    next_slot = (next_slot + 1) % SLOTS;
    event_number++;
    slot_owner[e.slot] = e;
    scenario.model(e, COMB_CAP);
    load_slot(e);
    snapshot[e.slot] = '{majority: e.majority, dead_layers: e.dead, default: '0};
    slot_status[e.slot] = '{invalid_layers: e.invalid, default: '0};
    e.start_cycle = cycle;
    pending.push_back(e);
    e.make_beats(event_beats, pauses);
    foreach (event_beats[i]) begin
      beats.push_back(event_beats[i]);
      beat_pause.push_back(pauses[i]);
      beat_event.push_back(e);
    end
  endfunction

  task automatic wait_readback(int id);
    logic [LOADER_DATA_W-1:0] expected;
    int waited;
    expected = scenario.pattern.exists(id) ? LOADER_DATA_W'(scenario.pattern[id]) : '0;
    waited   = 0;
    while (!table_rdata.valid && waited < READBACK_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    checks++;
    if (!table_rdata.valid) begin
      fail($sformatf("no readback data for pattern %0d after reset", id));
    end else if (table_rdata.data != expected) begin
      fail($sformatf(
           "pattern %0d reads back %h after reset, expected %h", id, table_rdata.data, expected));
    end
  endtask

  // Called 1 ns after a clock edge: reset is low for the rest of this cycle only. In the first
  // cycle after it the next event's first beat is offered, or a pattern is written, and a
  // pattern is read.
  task automatic one_cycle_reset(comb_event next, bit offer_beat, int write_id,
                                 logic [PATTERN_W:0] write_word, int read_id);
    rst_n = 1'b0;
    pending.delete();
    beats.delete();
    beat_pause.delete();
    beat_event.delete();
    foreach (slot_owner[s]) slot_owner[s] = null;
    next_lane = 0;
    @(posedge clk);
    check_quiet("in a one-cycle reset");

    #1;
    rst_n = 1'b1;
    table_read = '{valid: 1'b1, target: TGT_PATTERN, addr: LOADER_ADDR_W'(read_id)};
    if (write_id >= 0) begin
      table_write = '{
          valid: 1'b1,
          target: TGT_PATTERN,
          addr: LOADER_ADDR_W'(write_id),
          data: LOADER_DATA_W'(write_word)
      };
    end
    if (offer_beat) begin
      queue_event(next);
      road_valid = 1'b1;
      road = beats[0];
    end
    @(posedge clk);
    check_quiet("in the first cycle after a one-cycle reset");
    if (offer_beat) begin
      checks++;
      if (!road_valid || !road_ready) begin
        fail("road beat not taken in the first cycle after a one-cycle reset");
      end
    end

    #1;
    table_read  = '0;
    table_write = '0;
    wait_readback(read_id);
    if (!offer_beat) issue_event(next, cycle);
  endtask

  task automatic reset_pulse_cases();
    for (int round = 0; round < PULSE_ROUNDS; round++) begin
      pulse_kind_t kind;
      comb_event lost[$];
      comb_event after[$];
      int small_sizes[$];
      int dc_all[LAYERS];
      int ss_any[LAYERS];
      int write_id;
      int read_id;
      logic [PATTERN_W:0] write_word;
      bit offer_beat;

      kind = pulse_kind_t'(round % 3);
      scenario.clear();
      for (int i = 0; i < 3; i++) begin
        lost.push_back(below_cap_event($sformatf("lost to pulse %0d.%0d", round, i)));
      end
      repeat ($urandom_range(1, 6)) small_sizes.push_back($urandom_range(1, 8));
      after.push_back(scenario.sized_event($sformatf("after pulse %0d.0", round), small_sizes, 1'b0
                      ));
      for (int i = 1; i < 3; i++) begin
        after.push_back(below_cap_event($sformatf("after pulse %0d.%0d", round, i)));
      end
      load_patterns();

      // At a marker the pattern of the next event's first road is written in the first cycle
      // after the reset, over a word of wildcards that would give the road no combinations
      offer_beat = kind != PULSE_AT_MARKER;
      write_id = -1;
      write_word = '0;
      read_id = kind == PULSE_ANY_CYCLE ? PATTERNS + round : lost[round%3].roads[0];
      if (!offer_beat) begin
        write_id = after[0].roads[0];
        write_word = scenario.pattern[write_id];
        dc_all = '{3, 3, 3, 3, 3, 3};
        ss_any = '{0, 0, 0, 0, 0, 0};
        @(posedge clk);
        table_write <= '{
            valid: 1'b1,
            target: TGT_PATTERN,
            addr: LOADER_ADDR_W'(write_id),
            data: LOADER_DATA_W'(scenario.make_pattern(ss_any, dc_all))
        };
        @(posedge clk);
        table_write <= '0;
      end

      ready_percent = round % 2 == 1 ? 60 : 100;
      foreach (lost[i]) issue_event(lost[i], cycle);
      while (lost[0].first_comb < 0) @(posedge clk);
      repeat ($urandom_range(0, 60)) @(posedge clk);
      #1;
      case (kind)
        PULSE_AFTER_COMB: begin
          bit sent;
          sent = 1'b0;
          while (!sent) begin
            for (int lane = 0; lane < LANES; lane++) sent |= comb[lane].valid;
            @(posedge clk);
            #1;
          end
        end
        PULSE_AT_MARKER: begin
          while (!comb[0].last) begin
            @(posedge clk);
            #1;
          end
        end
        default: begin
          repeat ($urandom_range(0, 300)) @(posedge clk);
          #1;
        end
      endcase
      one_cycle_reset(after[0], offer_beat, write_id, write_word, read_id);

      for (int i = 1; i < 3; i++) issue_event(after[i], cycle);
      wait_idle();
      foreach (after[i]) begin
        checks++;
        if (after[i].report_cycle < 0) fail($sformatf("%s: no marker", after[i].name));
        check_whole(after[i]);
      end
      if (write_id >= 0) check_readback(write_id);
    end
    ready_percent = 100;
  endtask

  // ==========================================================================
  // READBACKS DURING A ROAD STREAM
  // ==========================================================================
  // Light events back to back keep a beat at the road port in every cycle with room in the
  // queue, so a road cycle is refused only for a readback.
  // comb's table port register and pending register come ahead of the wait
  localparam int READBACK_BOUND = eam_comb_pkg::READBACK_WAIT + eam_comb_pkg::READBACK_LATENCY + 2;
  localparam int READBACK_EVENTS = 6;
  localparam int READBACK_ROADS = 240;  // roads of one combination per event
  localparam int READBACK_LEAST = 8;  // readbacks with a beat offered in every cycle of the wait
  localparam int READBACK_GIVE_UP = 4000;

  bit count_refusals;
  int refused_cycles;

  always @(posedge clk) begin
    if (count_refusals && rst_n && road_valid && !road_ready) refused_cycles++;
  end

  task automatic stream_readback(int id, ref int busy_readbacks, ref int held_cycles);
    logic [LOADER_DATA_W-1:0] expected;
    bit busy;
    int waited;
    int refused;
    expected = id < PATTERNS ? LOADER_DATA_W'(scenario.pattern[id]) : '0;
    @(posedge clk);
    table_read <= '{valid: 1'b1, target: TGT_PATTERN, addr: LOADER_ADDR_W'(id)};
    @(posedge clk);
    table_read <= '0;
    busy = 1'b1;
    waited = 0;
    refused = 0;
    while (waited < READBACK_GIVE_UP) begin
      @(posedge clk);
      waited++;
      if (table_rdata.valid) break;
      busy &= road_valid;
      if (road_valid && !road_ready) begin
        refused++;
        if (waited <= eam_comb_pkg::READBACK_WAIT) begin
          fail($sformatf("road refused %0d cycles into the readback of pattern %0d", waited, id));
        end
      end
    end
    checks++;
    if (!table_rdata.valid) begin
      fail($sformatf("no readback data for pattern %0d in %0d cycles", id, waited));
    end else if (waited > READBACK_BOUND) begin
      fail($sformatf(
           "readback of pattern %0d took %0d cycles, bound %0d", id, waited, READBACK_BOUND));
    end else if (table_rdata.data != expected) begin
      fail($sformatf("pattern %0d reads back %h, expected %h", id, table_rdata.data, expected));
    end
    checks++;
    if (refused > 1) fail($sformatf("readback of pattern %0d cost %0d road cycles", id, refused));
    busy_readbacks += int'(busy && id < PATTERNS);
    held_cycles += refused;
  endtask

  task automatic readback_stream_cases();
    comb_event events[$];
    int ids[$];
    int busy_readbacks;
    int held_cycles;
    int readbacks;
    scenario.clear();
    for (int i = 0; i < READBACK_EVENTS; i++) begin
      int sizes[$];
      repeat (READBACK_ROADS) sizes.push_back(1);
      events.push_back(scenario.sized_event($sformatf("readback stream %0d", i), sizes, 1'b0));
    end
    load_patterns();
    foreach (scenario.pattern[id]) ids.push_back(id);
    busy_readbacks = 0;
    held_cycles = 0;
    readbacks = 0;
    refused_cycles = 0;
    count_refusals = 1'b1;
    fork
      issue_events(events, 0);
      begin
        while (beats.size() == 0) @(posedge clk);
        while (beats.size() > 2 * READBACK_BOUND) begin
          int id;
          id = $urandom_range(0, 7) == 0 ? PATTERNS + $urandom_range(0, 15) :
              ids[$urandom_range(0, ids.size()-1)];
          stream_readback(id, busy_readbacks, held_cycles);
          readbacks++;
          repeat ($urandom_range(0, 12)) @(posedge clk);
        end
      end
    join
    count_refusals = 1'b0;
    $display("%0d readbacks, %0d with a beat waiting throughout, %0d road cycles held", readbacks,
             busy_readbacks, held_cycles);
    checks++;
    if (busy_readbacks < READBACK_LEAST) begin
      fail($sformatf("only %0d pattern readbacks met a busy road port", busy_readbacks));
    end
    checks++;
    if (refused_cycles != held_cycles) begin
      fail($sformatf(
           "%0d road cycles refused, %0d of them for readbacks", refused_cycles, held_cycles));
    end
    foreach (events[i]) check_whole(events[i]);
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    string test;
    comb_event events[$];
    int expected_unfittable;
    int possible_unfittable;
    int expected_truncated;
    int possible_truncated;
    int expected_comb_cap;
    int possible_comb_cap;
    scenario = new(PATTERNS);
    rst_n = 1'b0;
    road_valid = 1'b0;
    road = '0;
    snapshot = '0;
    slot_status = '0;
    table_write = '0;
    table_read = '0;
    comb_ready = 1'b1;
    ready_flip = 1'b0;
    ready_percent = 100;
    offer_in_reset = 1'b0;
    flush_request = 1'b0;
    in_reset_r = 1'b0;
    count_refusals = 1'b0;
    checks = 0;
    errors = 0;
    cycle = 0;
    next_lane = 0;
    next_slot = 0;
    event_number = 0;
    strobe_unfittable = 0;
    strobe_truncated = 0;
    strobe_comb_cap = 0;
    foreach (slot_owner[s]) slot_owner[s] = null;
    if (!$value$plusargs("TEST=%s", test)) test = "functional";
    reset_rule = test == "reset";
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (test)
      "functional": begin
        directed_single_roads();
        foreach (scenario.pattern[id]) begin
          if (id % 3 == 0) check_readback(id);
        end
        check_readback(PATTERNS + 5);
        directed_caps();
        stream("heavy then light", 3, 1'b1, events);
        stream("light then heavy", 3, 1'b0, events);
        ready_percent = 60;
        random_events(24, 0);
        stream("light then heavy under backpressure", 2, 1'b0, events);
        ready_percent = 100;
        random_events(24, EVENT_PERIOD);
        aborted_events();
      end
      "throughput": begin
        throughput_stream("heavy then light", 1'b1);
        throughput_stream("light then heavy", 1'b0);
      end
      "stream": stream_kinds();
      "two_lists": mix_stream(MIX_TWO_LISTS);
      "two_lists_ends": mix_stream(MIX_TWO_LISTS_ENDS);
      "four_by_four": mix_stream(MIX_FOUR_BY_FOUR);
      "one_list_singles": mix_stream(MIX_ONE_LIST_SINGLES);
      "cut": mix_stream(MIX_CUT);
      "leave_one_out": mix_stream(MIX_LEAVE_ONE_OUT);
      "random": mix_stream(MIX_RANDOM);
      "deal": mix_stream(MIX_DEAL);
      "event_change": event_change_cases();
      "last_road": last_road_cases();
      "abort_waiting": abort_waiting_cases();
      "abort_queued": abort_queued_cases();
      "abort_stages": abort_stage_cases();
      "run_ahead": run_ahead_cases();
      "order": begin
        order_cases();
        ready_percent = 70;
        order_cases();
      end
      "rows": row_cases();
      "stall": stall_cases();
      "event_end": end_cases();
      "abort": abort_cases();
      "reset": reset_cases();
      "reset_pulse": reset_pulse_cases();
      "readback_stream": readback_stream_cases();
      default: fail($sformatf("unknown test %s", test));
    endcase

    // Unfittable and truncated roads strobe once per event. A cut event may strobe or not.
    expected_unfittable = 0;
    possible_unfittable = 0;
    expected_truncated  = 0;
    possible_truncated  = 0;
    expected_comb_cap   = 0;
    possible_comb_cap   = 0;
    foreach (done[i]) begin
      expected_unfittable += int'(done[i].unfittable > 0 && !done[i].aborted);
      possible_unfittable += int'(done[i].unfittable > 0);
      expected_truncated += int'(done[i].truncated > 0 && !done[i].aborted);
      possible_truncated += int'(done[i].truncated > 0);
      expected_comb_cap += int'(done[i].comb_cap && !done[i].aborted);
      possible_comb_cap += int'(done[i].comb_cap);
    end
    repeat (600) @(posedge clk);
    checks++;
    if (strobe_unfittable < expected_unfittable || strobe_unfittable > possible_unfittable
        || strobe_truncated < expected_truncated || strobe_truncated > possible_truncated
        || strobe_comb_cap < expected_comb_cap || strobe_comb_cap > possible_comb_cap) begin
      fail($sformatf(
           "strobes: unfittable %0d (%0d to %0d), road cap %0d (%0d to %0d), comb cap %0d (%0d to %0d)",
           strobe_unfittable,
           expected_unfittable,
           possible_unfittable,
           strobe_truncated,
           expected_truncated,
           possible_truncated,
           strobe_comb_cap,
           expected_comb_cap,
           possible_comb_cap
           ));
    end
    $display("%0d events, %0d checks, %0d errors", done.size(), checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog: %0d cycles", WATCHDOG_CYCLES);
    $error("TEST FAILED");
    $finish;
  end

  // comb takes its reset from a register, which holds any value until the first clock edge, so
  // its assertions start after the second edge. This block stands last, so that the random
  // seeds of the blocks above stay as they were.
  initial begin
    $assertoff(0, u_dut);
    repeat (2) @(posedge clk);
    $asserton(0, u_dut);
  end

endmodule
