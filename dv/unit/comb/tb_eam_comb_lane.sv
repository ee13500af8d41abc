// Unit testbench of one combination lane against its own enumeration of each road.
module tb_eam_comb_lane
  import eam_pkg::*;
  import eam_comb_pkg::*;
#(
    parameter int LANES = 4
);

  localparam int LANE_BITS = $clog2(LANES);
  localparam int GROUP_W = INDEX_W - LANE_BITS;
  localparam int INDICES = 2 ** INDEX_W;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int RESET_CYCLES = 4;
  localparam int EVENTS = SLOTS;
  localparam int BUSY_LIMIT = 8;  // cycles from the last take to busy low

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic clk;
  logic rst_n;
  logic push;
  lane_road_t road;
  logic ready;
  logic [PENDING_W-1:0] pending;
  logic [SLOTS-1:0] abort;
  stub_read_t [LAYERS-1:0] stub_read;
  stub_entry_t [LAYERS-1:0] stub_data;
  logic [GROUP_W-1:0] group;
  logic [LANES-1:0] row_valid;
  slot_t [LANES-1:0] row_slot;
  logic row_take;
  comb_t [LANES-1:0] take_comb;
  logic [SLOTS-1:0] busy;

  eam_comb_lane #(
      .LANES(LANES)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_push(push),
      .i_road(road),
      .o_ready(ready),
      .o_pending(pending),
      .i_abort(abort),
      .o_stub_read(stub_read),
      .i_stub(stub_data),
      .i_group(group),
      .i_read_row(group[$clog2(WINDOW_DEPTH)-1:0]),
      .o_row_valid(row_valid),
      .o_row_slot(row_slot),
      .i_row_take(row_take),
      .o_take_comb(take_comb),
      .o_busy(busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int cycle;
  int errors;
  int checks;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string text);
    errors++;
    $error("[%0d] %s", cycle, text);
  endtask

  // ==========================================================================
  // DATA ORGANIZER STAND-IN
  // ==========================================================================
  stub_entry_t stub_store[SLOTS][LAYERS][MAX_STUBS];
  int stub_used[SLOTS][LAYERS];
  stub_read_t [LAYERS-1:0] stub_pipe;

  always @(posedge clk) stub_pipe <= stub_read;

  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      stub_data[layer] = stub_pipe[layer].valid
          ? stub_store[stub_pipe[layer].slot][layer][stub_pipe[layer].index]
          : stub_entry_t'($urandom);
    end
  end

  // ==========================================================================
  // ROADS AND THE MODEL
  // ==========================================================================
  // Each road's stubs are its own, stored list by list, and the model enumerates its
  // combinations from them: full combinations with the highest present layer fastest, then
  // the blocks that leave out one layer, lowest first.
  typedef struct {
    lane_road_t road;
    int event_number;
    int stubs[LAYERS][$];  // stub indices in list order
  } tb_road_t;

  typedef struct {
    int event_number;
    comb_t comb;
  } tb_comb_t;

  tb_road_t roads[$];
  int push_pause[$];
  tb_comb_t expected[int];  // by running index
  int event_first[EVENTS];  // running index of each event's first combination
  int event_end[EVENTS];  // one past its last
  int next_index;
  int event_number;
  bit event_open;

  function automatic int stubs_left(int slot);
    int least;
    least = MAX_STUBS;
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (MAX_STUBS - stub_used[slot][layer] < least) least = MAX_STUBS - stub_used[slot][layer];
    end
    return least;
  endfunction

  function automatic void start_event();
    if (event_open) begin
      event_end[event_number] = next_index;
      event_number++;
      next_index = ((next_index + LANES - 1) / LANES) * LANES % INDICES;
    end
    event_open = 1'b1;
    event_first[event_number] = next_index;
    event_end[event_number] = next_index;
  endfunction

  function automatic void close_events();
    if (event_open) event_end[event_number] = next_index;
    event_open = 1'b0;
  endfunction

  // lists[layer][list] gives each list's length, 0 for none; a layer without stubs is missing
  function automatic void add_road(int lists[LAYERS][SS_PER_ROW], int combs_wanted, int pause);
    tb_road_t r;
    int slot;
    int radix[LAYERS];
    int full;
    int total;
    int combs;
    bit all_present;

    slot = event_number % SLOTS;
    r.event_number = event_number;
    r.road = '0;
    r.road.slot = SLOT_W'(slot);
    r.road.road = ROAD_ID_W'($urandom);
    full = 1;
    all_present = 1'b1;
    for (int layer = 0; layer < LAYERS; layer++) begin
      int sum;
      sum = 0;
      for (int list = 0; list < SS_PER_ROW; list++) begin
        int length;
        length = lists[layer][list];
        r.road.layer[layer].row[list].count = SS_COUNT_W'(length);
        r.road.layer[layer].row[list].head = STUB_IDX_W'(stub_used[slot][layer]);
        for (int k = 0; k < length; k++) begin
          int index;
          index = stub_used[slot][layer]++;
          stub_store[slot][layer][index].coord = coord_t'($urandom);
          stub_store[slot][layer][index].has_next = k + 1 < length;
          stub_store[slot][layer][index].next = k + 1 < length ? STUB_IDX_W'(index + 1)
              : STUB_IDX_W'($urandom);
          r.stubs[layer].push_back(index);
        end
        sum += length;
      end
      r.road.layer[layer].present = sum != 0;
      radix[layer] = sum > FETCH_CAP ? FETCH_CAP : (sum == 0 ? 1 : sum);
      r.road.layer[layer].radix = sum == 0 ? '0 : RADIX_W'(radix[layer]);
      if (sum == 0) all_present = 1'b0;
      full *= radix[layer];
    end
    total = full;
    if (all_present) begin
      for (int layer = 0; layer < LAYERS; layer++) total += full / radix[layer];
    end
    combs = combs_wanted < total ? combs_wanted : total;
    if (combs > FETCH_CAP) combs = FETCH_CAP;
    r.road.combs = GRANT_W'(combs);
    r.road.first = INDEX_W'(next_index);

    for (int k = 0; k < combs; k++) begin
      tb_comb_t c;
      int digit[LAYERS];
      logic [LAYERS-1:0] present;
      int rest;
      int left;
      left = -1;
      rest = k;
      if (k >= full) begin
        rest = k - full;
        for (int layer = 0; layer < LAYERS; layer++) begin
          if (left < 0) begin
            if (rest < full / radix[layer]) left = layer;
            else rest -= full / radix[layer];
          end
        end
      end
      for (int layer = LAYERS - 1; layer >= 0; layer--) begin
        if (layer == left) begin
          digit[layer] = 0;
        end else begin
          digit[layer] = rest % radix[layer];
          rest = rest / radix[layer];
        end
      end
      c.event_number = event_number;
      c.comb = '0;
      c.comb.slot = r.road.slot;
      c.comb.road = r.road.road;
      c.comb.index = COMB_IDX_W'(k);
      c.comb.left_out = left >= 0;
      for (int layer = 0; layer < LAYERS; layer++) begin
        present[layer] = r.road.layer[layer].present && layer != left;
        if (present[layer]) begin
          int index;
          index = r.stubs[layer][digit[layer]];
          c.comb.stub[layer] = STUB_IDX_W'(index);
          c.comb.coord[layer] = stub_store[slot][layer][index].coord;
        end
      end
      c.comb.present = present;
      c.comb.set = '0;
      for (int layer = LAYERS - 1; layer >= 0; layer--) begin
        if (!present[layer]) c.comb.set = SET_W'(layer + 1);
      end
      expected[next_index] = c;
      next_index = (next_index + 1) % INDICES;
    end
    roads.push_back(r);
    push_pause.push_back(pause);
  endfunction

  // A road of one stub on every layer but the given ones
  function automatic void single_lists(output int lists[LAYERS][SS_PER_ROW]);
    for (int layer = 0; layer < LAYERS; layer++) begin
      for (int list = 0; list < SS_PER_ROW; list++) lists[layer][list] = list == 0 ? 1 : 0;
    end
  endfunction

  function automatic void random_road();
    int lists[LAYERS][SS_PER_ROW];
    int missing;
    int need;
    single_lists(lists);
    missing = $urandom_range(0, 2) == 0 ? $urandom_range(0, LAYERS - 1) : -1;
    need = 0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      int sum;
      sum = 0;
      for (int list = 0; list < SS_PER_ROW; list++) begin
        lists[layer][list] = 0;
        if ($urandom_range(0, 3) == 0 || list == 0) begin
          lists[layer][list] = $urandom_range(0, 3) == 0 ? $urandom_range(1, 8) :
              $urandom_range(1, 2);
        end
        sum += lists[layer][list];
      end
      if (layer == missing) begin
        for (int list = 0; list < SS_PER_ROW; list++) lists[layer][list] = 0;
        sum = 0;
      end
      if (sum > need) need = sum;
    end
    if (need + 2 > stubs_left(event_number % SLOTS)) start_event();
    add_road(lists, $urandom_range(1, 16), $urandom_range(0, 3) == 0 ? $urandom_range(0, 6) : 0);
  endfunction

  // ==========================================================================
  // ROAD SOURCE
  // ==========================================================================
  // The source and the merge stand-in decide at the falling edge from this cycle's outputs,
  // as the deal and the merge do from the lane's registers.
  int first_push;
  int pushed;
  int last_event_pushed;

  // Roads of an aborted event still reach the lane while the abort is high, as one dealt in
  // the abort's first cycle does, and never after it
  function automatic bit road_dropped();
    return roads.size() > 0 && event_dropped[roads[0].event_number] && !abort[roads[0].road.slot];
  endfunction

  always @(negedge clk) begin
    push <= 1'b0;
    if (rst_n && roads.size() > 0 && push_pause[0] == 0 && ready && !road_dropped()) begin
      push <= 1'b1;
      road <= roads[0].road;
    end else begin
      road <= lane_road_t'({$urandom, $urandom, $urandom});
    end
  end

  always @(posedge clk) begin
    if (rst_n && push) begin
      if (first_push < 0) first_push = cycle;
      last_event_pushed = roads[0].event_number;
      void'(roads.pop_front());
      void'(push_pause.pop_front());
      pushed++;
    end else if (rst_n && road_dropped()) begin
      void'(roads.pop_front());
      void'(push_pause.pop_front());
    end else if (rst_n && roads.size() > 0 && push_pause[0] > 0) begin
      push_pause[0]--;
    end
  end

  // ==========================================================================
  // MERGE STAND-IN
  // ==========================================================================
  // Takes group i_group once every combination of the group is in the lane's row, checks
  // them in the next cycle, when the lane's RAMs return them, and moves on. A group without
  // combinations is passed, and an aborted event's groups are passed once the lane is no
  // longer busy with it.
  int take_percent;
  int taken;
  int last_take;
  int aborted_event;
  bit [EVENTS-1:0] event_dropped;
  logic pass;
  tb_comb_t taken_want[LANES];
  logic [LANES-1:0] taken_need;
  int taken_group;

  always @(negedge clk) begin
    logic [LANES-1:0] need;
    bit any;
    int g;
    if (rst_n && row_take) begin
      for (int position = 0; position < LANES; position++) begin
        if (taken_need[position]) begin
          checks++;
          if (take_comb[position] !== taken_want[position].comb) begin
            fail($sformatf(
                 "group %0d position %0d: road %0h index %0d stubs %p, expected road %0h index %0d stubs %p",
                 taken_group,
                 position,
                 take_comb[position].road,
                 take_comb[position].index,
                 take_comb[position].stub,
                 taken_want[position].comb.road,
                 taken_want[position].comb.index,
                 taken_want[position].comb.stub
                 ));
          end
        end
      end
    end
    row_take <= 1'b0;
    pass <= 1'b0;
    if (rst_n) begin
      g = int'(group);
      need = '0;
      any = 1'b0;
      for (int position = 0; position < LANES; position++) begin
        int index;
        index = g * LANES + position;
        if (expected.exists(index) && !event_dropped[expected[index].event_number]) begin
          need[position] = 1'b1;
          any = 1'b1;
        end
      end
      for (int position = 0; position < LANES; position++) begin
        if (row_valid[position] && !need[position] && !abort[row_slot[position]]) begin
          fail($sformatf("group %0d position %0d valid with no combination there", g, position));
        end
      end
      if (any && (row_valid & need) == need && $urandom_range(1, 100) <= take_percent) begin
        taken_need  = need;
        taken_group = g;
        for (int position = 0; position < LANES; position++) begin
          if (need[position]) begin
            if (row_slot[position] !== SLOT_W'(expected[g*LANES+position].comb.slot)) begin
              fail($sformatf(
                   "group %0d position %0d shows slot %0d, expected %0d",
                   g,
                   position,
                   row_slot[position],
                   expected[g*LANES+position].comb.slot
                   ));
            end
            taken_want[position] = expected[g*LANES+position];
            expected.delete(g * LANES + position);
            taken++;
          end
        end
        row_take <= 1'b1;
        last_take = cycle;
      end else if (!any && groups_left(g)) begin
        pass <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      group <= '0;
    end else if (row_take || pass) begin
      group <= group + 1'b1;
    end
  end

  // Whether combinations remain at or past group g, so that an empty group can be passed
  function automatic bit groups_left(int g);
    foreach (expected[index]) begin
      if (!event_dropped[expected[index].event_number]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // ABORT
  // ==========================================================================
  // The abort of an event is held until the lane is no longer busy with its slot, and the
  // merge stand-in drops the event's combinations that it has not taken.
  task automatic abort_event(int e, int after);
    int slot;
    slot = e % SLOTS;
    wait (last_event_pushed >= e);
    repeat (after) @(posedge clk);
    @(posedge clk);
    abort[slot] <= 1'b1;
    event_dropped[e] = 1'b1;
    repeat (2) @(posedge clk);
    while (busy[slot]) @(posedge clk);
    foreach (expected[index]) begin
      if (expected[index].event_number == e) expected.delete(index);
    end
    @(posedge clk);
    abort[slot] <= 1'b0;
  endtask

  // Nothing of an aborted slot shows in the row after the abort's first two cycles
  int abort_age[SLOTS];
  always @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      abort_age[slot] <= abort[slot] ? abort_age[slot] + 1 : 0;
    end
    for (int position = 0; position < LANES; position++) begin
      if (rst_n && row_valid[position] && abort[row_slot[position]]
          && abort_age[row_slot[position]] > 1) begin
        fail($sformatf("aborted slot %0d still in the row", row_slot[position]));
      end
    end
  end

  // ==========================================================================
  // TESTS
  // ==========================================================================
  string test;
  int rate_limit;  // cycles allowed per combination, in hundredths, 0 for no check
  int rate_overhead;

  function automatic void build_random(int count);
    for (int k = 0; k < count; k++) begin
      random_road();
      if ($urandom_range(0, 40) == 0 && event_number < EVENTS - 1) start_event();
      if (event_number >= EVENTS - 1 && stubs_left(event_number % SLOTS) < 40) break;
    end
  endfunction

  // Roads of 16 whose layer-0 stubs sit in two lists of eight, walked side by side
  function automatic void build_two_lists(int count);
    int lists[LAYERS][SS_PER_ROW];
    for (int k = 0; k < count; k++) begin
      single_lists(lists);
      lists[0][0] = 8;
      lists[0][1] = 8;
      if (stubs_left(event_number % SLOTS) < 16) start_event();
      add_road(lists, 16, 0);
    end
  endfunction

  // A road of 8 on one list followed by 7 single roads, repeated. The single roads fill the
  // steps of the long list.
  function automatic void build_long_list(int count);
    int lists[LAYERS][SS_PER_ROW];
    for (int k = 0; k < count; k++) begin
      if (stubs_left(event_number % SLOTS) < 16) start_event();
      single_lists(lists);
      lists[1][0] = 8;
      add_road(lists, 8, 0);
      single_lists(lists);
      for (int single = 0; single < 7; single++) add_road(lists, 1, 0);
    end
  endfunction

  // Roads of 8 whose layer-2 stubs sit in one list
  function automatic void build_one_list(int count);
    int lists[LAYERS][SS_PER_ROW];
    for (int k = 0; k < count; k++) begin
      if (stubs_left(event_number % SLOTS) < 8) start_event();
      single_lists(lists);
      lists[2][0] = 8;
      add_road(lists, 8, 0);
    end
  endfunction

  initial begin
    int seed;
    int total;
    int span;
    rst_n = 1'b0;
    abort = '0;
    cycle = 0;
    errors = 0;
    checks = 0;
    first_push = -1;
    last_event_pushed = -1;
    take_percent = 100;
    rate_limit = 0;
    rate_overhead = 60;
    if (!$value$plusargs("TEST=%s", test)) test = "random";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    foreach (stub_used[slot, layer]) stub_used[slot][layer] = 0;
    event_number = 0;
    next_index = 0;
    event_open = 1'b0;
    event_dropped = '0;
    aborted_event = -1;
    start_event();

    case (test)
      "random": begin
        build_random(400);
      end
      "window": begin
        take_percent = 20;
        build_random(400);
      end
      "abort": begin
        build_random(400);
        aborted_event = event_number > 2 ? 2 : 0;
      end
      "lists": begin
        build_two_lists(48);
        rate_limit = 106;
      end
      "long_list": begin
        build_long_list(40);
        rate_limit = 115;
      end
      "one_list": begin
        build_one_list(64);
        rate_limit = 110;
      end
      default: begin
        fail($sformatf("unknown test %s", test));
      end
    endcase
    close_events();
    total = expected.size();
    $display("test %s: %0d roads, %0d combinations, %0d events", test, roads.size(), total,
             event_number + 1);

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    fork
      begin
        if (aborted_event >= 0) abort_event(aborted_event, 6);
      end
      begin
        while ((roads.size() > 0 || expected.size() > 0) && cycle < WATCHDOG_CYCLES) begin
          @(posedge clk);
        end
      end
    join

    if (expected.size() > 0) begin
      fail($sformatf("%0d combinations never taken, group %0d", expected.size(), group));
    end
    repeat (BUSY_LIMIT) @(posedge clk);
    if (busy != '0) fail($sformatf("busy %b after the last take", busy));
    if (pending != '0) fail($sformatf("pending %0d after the last take", pending));

    span = last_take - first_push + 1;
    $display("lane: %0d combinations taken in %0d cycles from the first road, %0d checks", taken,
             span, checks);
    if (rate_limit > 0 && span * 100 > taken * rate_limit + rate_overhead * 100) begin
      fail($sformatf(
           "%0d cycles for %0d combinations, limit %0d.%02d per combination plus %0d",
           span,
           taken,
           rate_limit / 100,
           rate_limit % 100,
           rate_overhead
           ));
    end
    if (checks == 0) fail("nothing checked");

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

endmodule
