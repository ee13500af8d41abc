// Unit testbench of the combination builder against a model of the combination rules.
module tb_eam_comb
  import eam_pkg::*;
#(
    parameter int LANES = 4,
    parameter int COMB_CAP = 512,
    parameter int PATTERNS = 16384
);

  localparam int HEAD_ROWS = SUPERSTRIPS / SS_PER_ROW;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int STREAM_SLACK = 8;  // latency drift allowed over a stream of events
  localparam int STREAM_EVENTS = 8;

  // ==========================================================================
  // EVENTS AND THE MODEL
  // ==========================================================================
  class tb_event;
    string name;
    int slot;
    int number;
    bit [2:0] majority;
    bit [LAYERS-1:0] dead;
    bit [LAYERS-1:0] invalid;
    int roads[$];
    int stub_ss[LAYERS][$];
    coord_t stub_coord[LAYERS][$];
    int abort_after;  // cycles after the first road beat, negative for none
    int start_cycle;
    // expected results
    comb_t expected[$];
    int unfittable;
    int truncated;
    bit road_comb_cap;
    bit comb_cap;
    // observed
    int first_accept;
    int first_comb;
    int report_cycle;
    int issued;
    bit aborted;

    function new(string name, bit [2:0] majority);
      this.name = name;
      this.majority = majority;
      dead = '0;
      invalid = '0;
      abort_after = -1;
      start_cycle = 0;
      first_accept = -1;
      first_comb = -1;
      aborted = 0;
    endfunction

    // Adds a stub unless its superstrip already holds the cap
    function int add_stub(int layer, int ss);
      int in_ss;
      in_ss = 0;
      for (int i = 0; i < stub_ss[layer].size(); i++) if (stub_ss[layer][i] == ss) in_ss++;
      if (in_ss >= SS_CAP || stub_ss[layer].size() >= MAX_STUBS) return 0;
      stub_ss[layer].push_back(ss);
      stub_coord[layer].push_back(coord_t'(($bits(coord_t))'($urandom)));
      return 1;
    endfunction
  endclass

  logic [PATTERN_W:0] pattern_model[int];
  int next_road;

  function automatic logic [PATTERN_W:0] make_pattern(int ss[LAYERS], int dc[LAYERS]);
    logic [PATTERN_W:0] word;
    word = '0;
    word[PATTERN_W] = 1'b1;
    for (int layer = 0; layer < LAYERS; layer++) begin
      word[layer*PATTERN_WORD_W+:PATTERN_WORD_W] = {DC_W'(dc[layer]), SS_W'(ss[layer])};
    end
    return word;
  endfunction

  function automatic int add_road(tb_event e, int ss[LAYERS], int dc[LAYERS]);
    int id;
    id = next_road;
    next_road++;
    pattern_model[id] = make_pattern(ss, dc);
    e.roads.push_back(id);
    return id;
  endfunction

  // Usable stub indices of a road on one layer: ascending superstrip, newest first
  function automatic void usable_stubs(tb_event e, logic [PATTERN_W:0] word, int layer,
                                       ref int list[$]);
    int ss;
    int dc;
    int first;
    int width;
    list.delete();
    ss = int'(word[layer*PATTERN_WORD_W+:SS_W]);
    dc = int'(word[layer*PATTERN_WORD_W+SS_W+:DC_W]);
    if (e.dead[layer] || e.invalid[layer] || dc == 3) return;
    width = dc == 0 ? 1 : (dc == 1 ? 2 : 4);
    first = ss - (ss % width);
    for (int s = first; s < first + width; s++) begin
      for (int i = e.stub_ss[layer].size() - 1; i >= 0; i--) begin
        if (e.stub_ss[layer][i] == s) list.push_back(i);
      end
    end
  endfunction

  function automatic void model_event(tb_event e);
    int remaining;
    remaining = COMB_CAP;
    e.expected.delete();
    e.unfittable = 0;
    e.truncated = 0;
    e.road_comb_cap = 0;
    e.comb_cap = 0;
    foreach (e.roads[r]) begin
      int list[LAYERS][$];
      int count[LAYERS];
      int missing;
      int missing_layer;
      longint full;
      longint total;
      int wanted;
      int grant;
      missing = 0;
      missing_layer = -1;
      full = 1;
      for (int layer = 0; layer < LAYERS; layer++) begin
        usable_stubs(e, pattern_model[e.roads[r]], layer, list[layer]);
        count[layer] = list[layer].size();
        if (count[layer] == 0) begin
          missing++;
          missing_layer = layer;
        end else begin
          full *= count[layer];
        end
      end
      if (missing >= 2) begin
        e.unfittable++;
        continue;
      end
      total = full;
      if (missing == 0 && int'(e.majority) < LAYERS) begin
        for (int layer = 0; layer < LAYERS; layer++) total += full / longint'(count[layer]);
      end
      if (total > longint'(ROAD_COMB_CAP)) begin
        e.truncated++;
        e.road_comb_cap = 1;
      end
      wanted = total > longint'(ROAD_COMB_CAP) ? ROAD_COMB_CAP : int'(total);
      grant  = wanted > remaining ? remaining : wanted;
      if (grant < wanted) e.comb_cap = 1;
      remaining -= grant;
      for (int k = 0; k < grant; k++) begin
        comb_t c;
        int rest;
        int left;
        c = '0;
        c.slot = SLOT_W'(e.slot);
        c.road = ROAD_ID_W'(e.roads[r]);
        c.index = COMB_IDX_W'(k);
        left = -1;
        rest = k;
        if (longint'(k) >= full) begin
          rest = k - int'(full);
          for (int layer = 0; layer < LAYERS; layer++) begin
            int block;
            block = int'(full / longint'(count[layer]));
            if (rest < block) begin
              left = layer;
              break;
            end
            rest -= block;
          end
        end
        for (int layer = LAYERS - 1; layer >= 0; layer--) begin
          if (count[layer] != 0 && layer != left) begin
            int digit;
            digit = rest % count[layer];
            rest = rest / count[layer];
            c.present[layer] = 1'b1;
            c.stub[layer] = STUB_IDX_W'(list[layer][digit]);
            c.coord[layer] = e.stub_coord[layer][list[layer][digit]];
          end
        end
        if (left >= 0) begin
          c.left_out = 1'b1;
          c.set = SET_W'(1 + left);
        end else begin
          c.set = missing == 0 ? '0 : SET_W'(1 + missing_layer);
        end
        e.expected.push_back(c);
      end
    end
  endfunction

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
      .i_comb_ready(comb_ready),
      .o_report(report),
      .o_event_strobe(event_strobe),
      .o_hwm_combs(hwm_combs)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int cycle;
  int checks;
  int errors;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string text);
    errors++;
    $error("[%0d] %s", cycle, text);
  endtask

  // ==========================================================================
  // DATA ORGANIZER STAND-IN
  // ==========================================================================
  head_entry_t head_table[SLOTS][LAYERS][HEAD_ROWS][SS_PER_ROW];
  stub_entry_t stub_store[SLOTS][LAYERS][MAX_STUBS];
  head_read_t [DO_READ_LATENCY-1:0][LAYERS-1:0][1:0] head_pipe;
  stub_read_t [DO_READ_LATENCY-1:0][LAYERS-1:0][LANES-1:0] stub_pipe;
  logic [63:0] garbage;

  always @(posedge clk) begin
    head_pipe[0] <= head_read;
    stub_pipe[0] <= stub_read;
    for (int d = 1; d < DO_READ_LATENCY; d++) begin
      head_pipe[d] <= head_pipe[d-1];
      stub_pipe[d] <= stub_pipe[d-1];
    end
    garbage <= {$urandom, $urandom};
  end

  // Unrequested data is random so that a wrong cycle shows up
  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      for (int k = 0; k < 2; k++) begin
        head_read_t request;
        request = head_pipe[DO_READ_LATENCY-1][layer][k];
        for (int entry = 0; entry < SS_PER_ROW; entry++) begin
          head_row[layer][k][entry] = request.valid
              ? head_table[request.slot][layer][request.row][entry]
              : head_entry_t'(garbage[entry*11+:11]);
        end
      end
      for (int lane = 0; lane < LANES; lane++) begin
        stub_read_t request;
        request = stub_pipe[DO_READ_LATENCY-1][layer][lane];
        stub_data[layer][lane] = request.valid ? stub_store[request.slot][layer][request.index]
            : stub_entry_t'(($bits(stub_entry_t))'(garbage));
      end
    end
  end

  function automatic void load_slot(tb_event e);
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
  tb_event beat_event[$];
  tb_event pending[$];  // events in the unit, in order
  tb_event slot_owner[SLOTS];
  tb_event done[$];
  int ready_percent;

  always @(posedge clk) begin
    if (!rst_n) begin
      road_valid <= 1'b0;
    end else begin
      if (road_valid && road_ready) begin
        if (beat_event[0].first_accept < 0) beat_event[0].first_accept = cycle;
        void'(beats.pop_front());
        void'(beat_event.pop_front());
      end
      if (beats.size() != 0 && (!road_valid || road_ready)) begin
        road_valid <= 1'b1;
        road <= beats[0];
      end else if (road_valid && road_ready) begin
        road_valid <= 1'b0;
        road <= road_beat_t'(($bits(road_beat_t))'({$urandom, $urandom}));
      end
    end
  end

  always @(posedge clk) begin
    comb_ready <= ($urandom % 100) < ready_percent;
  end

  // Aborts hold until the unit reports the event
  always @(posedge clk) begin
    if (!rst_n) begin
      abort <= '0;
    end else begin
      foreach (pending[i]) begin
        if (pending[i].abort_after >= 0 && pending[i].first_accept >= 0
            && cycle >= pending[i].first_accept + pending[i].abort_after) begin
          abort[pending[i].slot] <= 1'b1;
          pending[i].aborted = 1'b1;
        end
      end
      if (report.valid) abort[report.slot] <= 1'b0;
    end
  end

  // ==========================================================================
  // CHECKER
  // ==========================================================================
  int next_lane;
  int strobe_unfittable;
  int strobe_truncated;
  int strobe_comb_cap;

  function automatic bit same_comb(comb_t a, comb_t b);
    return a == b;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      tb_event e;
      int valid_lanes;
      valid_lanes = 0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (comb[lane].valid) valid_lanes++;
        if ((comb[lane].valid || comb[lane].last) && !comb_ready) begin
          fail($sformatf("lane %0d issued while ready is low", lane));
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
          for (int i = 0; i < valid_lanes; i++) begin
            int lane;
            lane = (next_lane + i) % LANES;
            checks++;
            if (!comb[lane].valid) begin
              fail($sformatf("%s: lane %0d skipped in the rotation", e.name, lane));
            end else if (e.issued >= e.expected.size()) begin
              fail(
                  $sformatf(
                  "%s: combination %0d beyond the %0d expected", e.name, e.issued, e.expected.size()
                  ));
            end else if (!same_comb(comb[lane].comb, e.expected[e.issued])) begin
              fail($sformatf(
                   "%s: combination %0d on lane %0d is %p, expected %p",
                   e.name,
                   e.issued,
                   lane,
                   comb[lane].comb,
                   e.expected[e.issued]
                   ));
            end
            e.issued++;
          end
          next_lane = (next_lane + valid_lanes) % LANES;
          if (comb[0].last || report.valid) begin
            checks++;
            if (!(comb[0].last && report.valid)) fail("event end without its report or back");
            if (valid_lanes != 0) fail("event end shares a cycle with combinations");
            if (comb[0].comb.slot != SLOT_W'(e.slot) || report.slot != SLOT_W'(e.slot)) begin
              fail($sformatf(
                   "%s: end for slot %0d/%0d, expected %0d",
                   e.name,
                   comb[0].comb.slot,
                   report.slot,
                   e.slot
                   ));
            end
            if (!e.aborted && e.issued != e.expected.size()) begin
              fail($sformatf(
                   "%s: %0d combinations issued, expected %0d", e.name, e.issued, e.expected.size()
                   ));
            end
            if (int'(report.count) != e.issued) begin
              fail($sformatf("%s: report count %0d, issued %0d", e.name, report.count, e.issued));
            end
            if (report.status[ST_COMB_DEADLINE] != e.aborted
                || report.status[ST_ROAD_COMB_CAP] != e.road_comb_cap
                || (!e.aborted && report.status[ST_COMB_CAP] != e.comb_cap)
                || (report.status & ~(STATUS_W'(1) << ST_COMB_DEADLINE)
                    & ~(STATUS_W'(1) << ST_ROAD_COMB_CAP) & ~(STATUS_W'(1) << ST_COMB_CAP))
                    != '0) begin
              fail($sformatf(
                   "%s: report status %h (deadline %0d road cap %0d comb cap %0d)",
                   e.name,
                   report.status,
                   e.aborted,
                   e.road_comb_cap,
                   e.comb_cap
                   ));
            end
            e.report_cycle = cycle;
            next_lane = 0;
            slot_owner[e.slot] = null;
            done.push_back(e);
            void'(pending.pop_front());
          end
        end
      end
    end
  end

  // The high-water mark follows the report by one cycle
  int hwm_expected;
  bit hwm_check;

  always @(posedge clk) begin
    if (!rst_n) begin
      hwm_check <= 1'b0;
    end else begin
      hwm_check <= report.valid;
      hwm_expected <= int'(report.count);
      if (hwm_check) begin
        checks++;
        if (int'(hwm_combs) != hwm_expected) begin
          fail($sformatf("combination high-water mark %0d, expected %0d", hwm_combs, hwm_expected));
        end
      end
    end
  end

  // ==========================================================================
  // STIMULUS HELPERS
  // ==========================================================================
  int event_number;
  int next_slot;

  task automatic load_patterns();
    int ids[$];
    foreach (pattern_model[id]) ids.push_back(id);
    foreach (ids[i]) begin
      @(posedge clk);
      table_write <= '{
          valid: 1'b1,
          target: TGT_PATTERN,
          addr: LOADER_ADDR_W'(ids[i]),
          data: LOADER_DATA_W'(pattern_model[ids[i]])
      };
    end
    @(posedge clk);
    table_write <= '0;
  endtask

  task automatic check_readback(int id);
    logic [LOADER_DATA_W-1:0] expected;
    expected = pattern_model.exists(id) ? LOADER_DATA_W'(pattern_model[id]) : '0;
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
  task automatic issue_event(tb_event e, int start_cycle);
    road_beat_t beat;
    e.slot = next_slot;
    e.number = event_number;
    next_slot = (next_slot + 1) % SLOTS;
    event_number++;
    while (slot_owner[e.slot] != null) @(posedge clk);
    while (cycle < start_cycle) @(posedge clk);
    slot_owner[e.slot] = e;
    model_event(e);
    load_slot(e);
    snapshot[e.slot] <= '{majority: e.majority, dead_layers: e.dead, default: '0};
    slot_status[e.slot] <= '{invalid_layers: e.invalid, default: '0};
    @(posedge clk);
    e.start_cycle = cycle;
    pending.push_back(e);
    for (int i = 0; i < e.roads.size() || i == 0; i += 2) begin
      beat = '0;
      beat.slot = SLOT_W'(e.slot);
      for (int k = 0; k < 2; k++) begin
        if (i + k < e.roads.size()) begin
          beat.valid[k] = 1'b1;
          beat.road[k].id = ROAD_ID_W'(e.roads[i+k]);
          beat.road[k].matched = '1;
        end
      end
      beat.last = i + 2 >= e.roads.size();
      beats.push_back(beat);
      beat_event.push_back(e);
    end
  endtask

  task automatic wait_idle();
    while (pending.size() != 0 || beats.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic run_events(tb_event events[$], int spacing);
    int start;
    load_patterns();
    start = cycle + 2;
    foreach (events[i]) issue_event(events[i], start + i * spacing);
    wait_idle();
  endtask

  // Superstrips of one road: layer words with stubs placed by the caller
  function automatic void fill_layer(tb_event e, int layer, int ss, int stubs, int width);
    int placed;
    placed = 0;
    for (int n = 0; n < 64 && placed < stubs; n++) begin
      placed += e.add_stub(layer, ss - (ss % width) + (n % width));
    end
  endfunction

  // ==========================================================================
  // SCENARIOS
  // ==========================================================================
  int ss_next;

  function automatic int fresh_ss();
    int ss;
    ss = ss_next;
    ss_next = (ss_next + 4) % SUPERSTRIPS;
    return ss;
  endfunction

  // A road with its own superstrips and the given stubs per layer
  function automatic void simple_road(tb_event e, int counts[LAYERS], int dc[LAYERS]);
    int ss[LAYERS];
    for (int layer = 0; layer < LAYERS; layer++) begin
      int width;
      width = dc[layer] == 0 ? 1 : (dc[layer] == 1 ? 2 : 4);
      ss[layer] = fresh_ss() + (dc[layer] == 0 ? $urandom % 4 : 0);
      if (dc[layer] != 3) fill_layer(e, layer, ss[layer], counts[layer], width);
    end
    void'(add_road(e, ss, dc));
  endfunction

  task automatic directed_single_roads();
    tb_event events[$];
    tb_event e;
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
      simple_road(e, counts, dc);
      events.push_back(e);
    end

    // don't-care code 2 with 6 + 6 stubs in two superstrips
    e = new("don't-care 6 + 6", 3'd6);
    begin
      int ss[LAYERS];
      for (int layer = 0; layer < LAYERS; layer++) ss[layer] = fresh_ss();
      dc = '{0, 0, 2, 0, 0, 0};
      for (int n = 0; n < 6; n++) void'(e.add_stub(2, ss[2] + 1));
      for (int n = 0; n < 6; n++) void'(e.add_stub(2, ss[2] + 3));
      for (int layer = 0; layer < LAYERS; layer++) begin
        if (layer != 2) void'(e.add_stub(layer, ss[layer]));
      end
      void'(add_road(e, ss, dc));
    end
    events.push_back(e);

    // two missing layers, an empty event, and a road with every layer full
    e = new("two missing layers", 3'd4);
    counts = '{1, 0, 1, 1, 0, 1};
    dc = '{0, 0, 0, 0, 0, 0};
    simple_road(e, counts, dc);
    counts = '{2, 2, 2, 2, 2, 2};
    simple_road(e, counts, dc);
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
    tb_event events[$];
    tb_event e;
    int counts[LAYERS];
    int dc[LAYERS];
    dc = '{0, 0, 0, 1, 0, 0};

    // event cap: 40 roads of 16, with left-out roads past the cap
    e  = new("event cap", 3'd5);
    for (int r = 0; r < 40; r++) begin
      counts = '{1, 1, 1, 2 + r % 12, 1, 2};
      simple_road(e, counts, dc);
    end
    events.push_back(e);

    // road cap with left-out combinations cut in the middle
    e = new("road cap", 3'd5);
    counts = '{2, 1, 1, 1, 1, 5};
    simple_road(e, counts, '{0, 0, 0, 0, 0, 0});
    counts = '{1, 1, 1, 1, 1, 9};
    simple_road(e, counts, '{0, 0, 0, 0, 0, 1});
    events.push_back(e);
    run_events(events, 0);
  endtask

  // A heavy road of 16 then six light roads, 23 times, at majority 6
  function automatic tb_event heavy_light_event(string name);
    tb_event e;
    int heavy_ss[LAYERS];
    int light_ss[LAYERS];
    e = new(name, 3'd6);
    for (int layer = 0; layer < LAYERS; layer++) begin
      heavy_ss[layer] = 4 * layer;
      light_ss[layer] = 512 + 4 * layer;
    end
    for (int n = 0; n < 16; n++) void'(e.add_stub(0, heavy_ss[0] + n % 2));
    for (int layer = 1; layer < LAYERS; layer++) begin
      void'(e.add_stub(layer, heavy_ss[layer]));
    end
    for (int layer = 0; layer < LAYERS; layer++) void'(e.add_stub(layer, light_ss[layer]));
    for (int group = 0; group < 23; group++) begin
      void'(add_road(e, heavy_ss, '{1, 0, 0, 0, 0, 0}));
      for (int light = 0; light < 6; light++) void'(add_road(e, light_ss, '{0, 0, 0, 0, 0, 0}));
    end
    return e;
  endfunction

  // 239 single-combination roads, then 17 roads of 16
  function automatic tb_event light_heavy_event(string name);
    tb_event e;
    int heavy_ss[LAYERS];
    int light_ss[LAYERS];
    e = new(name, 3'd6);
    for (int layer = 0; layer < LAYERS; layer++) begin
      heavy_ss[layer] = 4 * layer;
      light_ss[layer] = 512 + 4 * layer;
    end
    for (int n = 0; n < 16; n++) void'(e.add_stub(5, heavy_ss[5] + n % 2));
    for (int layer = 0; layer < LAYERS - 1; layer++) void'(e.add_stub(layer, heavy_ss[layer]));
    for (int layer = 0; layer < LAYERS; layer++) void'(e.add_stub(layer, light_ss[layer]));
    for (int r = 0; r < 239; r++) void'(add_road(e, light_ss, '{0, 0, 0, 0, 0, 0}));
    for (int r = 0; r < 17; r++) void'(add_road(e, heavy_ss, '{0, 0, 0, 0, 0, 1}));
    return e;
  endfunction

  // Events of one kind issued every EVENT_PERIOD cycles from an idle unit
  task automatic stream(string name, int count, bit heavy_first, ref tb_event events[$]);
    events.delete();
    pattern_model.delete();
    next_road = 0;
    for (int i = 0; i < count; i++) begin
      tb_event e;
      e = heavy_first ? heavy_light_event($sformatf("%s %0d", name, i)) :
          light_heavy_event($sformatf("%s %0d", name, i));
      events.push_back(e);
      // the events share their patterns, so roads are renumbered from the first
      if (i != 0) begin
        foreach (e.roads[r]) e.roads[r] = events[0].roads[r];
        next_road = events[0].roads.size();
      end
    end
    run_events(events, EVENT_PERIOD);
  endtask

  // The first event starts from an idle unit and its light roads arrive at two
  // per cycle, so the rate is taken from the reports of the later events. The
  // backlog is the latency from the event's issue to its report.
  task automatic throughput_stream(string name, bit heavy_first);
    tb_event events[$];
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

  // Random roads over clustered stubs, with every don't-care code
  function automatic tb_event random_event(string name);
    tb_event e;
    int base;
    int roads;
    e = new(name, 3'($urandom_range(4, 6)));
    if ($urandom % 4 == 0) e.dead[$urandom%LAYERS] = 1'b1;
    if ($urandom % 4 == 0) e.invalid[$urandom%LAYERS] = 1'b1;
    base = 4 * ($urandom % 200);
    for (int layer = 0; layer < LAYERS; layer++) begin
      int stubs;
      stubs = $urandom_range(0, 40);
      for (int n = 0; n < stubs; n++) void'(e.add_stub(layer, base + $urandom % 24));
    end
    roads = $urandom_range(0, 120);
    for (int r = 0; r < roads; r++) begin
      int ss[LAYERS];
      int dc[LAYERS];
      for (int layer = 0; layer < LAYERS; layer++) begin
        ss[layer] = base + $urandom % 24;
        dc[layer] = $urandom % 10 < 6 ? 0 : ($urandom % 10 < 8 ? 1 : ($urandom % 4 == 0 ? 3 : 2));
      end
      next_road += $urandom % 3;
      void'(add_road(e, ss, dc));
    end
    return e;
  endfunction

  // Batches of eight keep the patterns of a batch within the small build
  task automatic random_events(int count, int spacing);
    for (int batch = 0; batch < count; batch += 8) begin
      tb_event events[$];
      pattern_model.delete();
      next_road = 0;
      for (int i = batch; i < batch + 8 && i < count; i++) begin
        events.push_back(random_event($sformatf("random %0d", i)));
      end
      run_events(events, spacing);
    end
  endtask

  task automatic aborted_events();
    tb_event events[$];
    tb_event e;
    pattern_model.delete();
    next_road = 0;
    e = heavy_light_event("abort mid-event");
    e.abort_after = 40;
    events.push_back(e);
    e = random_event("after abort");
    events.push_back(e);
    e = random_event("abort before the first road");
    e.abort_after = 0;
    events.push_back(e);
    e = random_event("after second abort");
    events.push_back(e);
    run_events(events, 0);
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    string test;
    tb_event events[$];
    int expected_unfittable;
    int expected_truncated;
    int expected_comb_cap;
    int possible_comb_cap;
    rst_n = 1'b0;
    road_valid = 1'b0;
    road = '0;
    snapshot = '0;
    slot_status = '0;
    table_write = '0;
    table_read = '0;
    comb_ready = 1'b1;
    ready_percent = 100;
    next_road = 0;
    ss_next = 0;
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
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    if (!$value$plusargs("TEST=%s", test)) test = "functional";
    if (test == "throughput") begin
      throughput_stream("heavy then light", 1'b1);
      throughput_stream("light then heavy", 1'b0);
    end else if (test != "functional") begin
      fail($sformatf("unknown test %s", test));
    end else begin
      directed_single_roads();
      foreach (pattern_model[id]) begin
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

    expected_unfittable = 0;
    expected_truncated  = 0;
    expected_comb_cap   = 0;
    possible_comb_cap   = 0;
    foreach (done[i]) begin
      // Unfittable and truncated roads strobe once per event
      expected_unfittable += int'(done[i].unfittable > 0);
      expected_truncated += int'(done[i].truncated > 0);
      expected_comb_cap += int'(done[i].comb_cap && !done[i].aborted);
      possible_comb_cap += int'(done[i].comb_cap);
    end
    repeat (600) @(posedge clk);
    checks++;
    if (strobe_unfittable != expected_unfittable || strobe_truncated != expected_truncated
        || strobe_comb_cap < expected_comb_cap || strobe_comb_cap > possible_comb_cap) begin
      fail($sformatf(
           "strobes: unfittable %0d/%0d, road cap %0d/%0d, comb cap %0d/%0d",
           strobe_unfittable,
           expected_unfittable,
           strobe_truncated,
           expected_truncated,
           strobe_comb_cap,
           expected_comb_cap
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

endmodule
