// Road encoder test environment for one array size, with its own reset and flag source.
module tb_eam_road_enc_env
  import eam_pkg::*;
#(
    parameter int BANKS = 2,
    parameter int PATTERNS_PER_BANK = 64,
    parameter string NAME = "small"
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors,
    output int   o_checks
);

  localparam int PATTERNS = BANKS * PATTERNS_PER_BANK;
  localparam int INDEX_W = $clog2(PATTERNS_PER_BANK);
  localparam int GROUP_FLAGS = 16;
  localparam int RATE_BEATS = ROAD_CAP / ROADS_PER_CYCLE;
  localparam int OCCUPANCY_LIMIT = 138;  // flag buffer held for 256 roads

  typedef enum int {
    ABORT_NONE,
    ABORT_BEFORE,
    ABORT_DURING,
    ABORT_AFTER    // due after the last road was issued
  } abort_mode_e;

  class expected_event;
    string label;
    int slot;
    int flags_set;
    int ids[$];
    logic [LAYERS-1:0] matched[$];
    abort_mode_e abort_mode;
    int abort_delay;
    bit measure;
    int start_cycle;
    int release_cycle;
  endclass

  // ==========================================================================
  // DUT AND FLAG SOURCE
  // ==========================================================================
  logic rst_n = 1'b0;
  logic [BANKS-1:0][PATTERNS_PER_BANK-1:0] flags;
  logic [BANKS-1:0][PATTERNS_PER_BANK-1:0][LAYERS-1:0] masks;
  logic flag_full;
  logic [SLOT_W-1:0] flag_slot;
  logic release_pulse;
  logic [BANKS-1:0][ROADS_PER_CYCLE-1:0][INDEX_W-1:0] mask_addr;
  logic [BANKS-1:0][ROADS_PER_CYCLE-1:0][LAYERS-1:0] mask_data;
  logic [SLOTS-1:0] abort;
  road_beat_t road;
  logic road_valid;
  logic road_ready;
  stage_report_t report;
  logic [EV_STROBES-1:0] event_strobe;
  logic [15:0] hwm_roads;

  eam_road_enc #(
      .BANKS(BANKS),
      .PATTERNS_PER_BANK(PATTERNS_PER_BANK)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_flags       (flags),
      .i_flag_full   (flag_full),
      .i_flag_slot   (flag_slot),
      .o_release     (release_pulse),
      .o_mask_addr   (mask_addr),
      .i_mask        (mask_data),
      .i_abort       (abort),
      .o_road        (road),
      .o_road_valid  (road_valid),
      .i_road_ready  (road_ready),
      .o_report      (report),
      .o_event_strobe(event_strobe),
      .o_hwm_roads   (hwm_roads)
  );

  // Mask port of the banks: registered read of the bank-local index
  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int lane = 0; lane < ROADS_PER_CYCLE; lane++) begin
        mask_data[bank][lane] <= masks[bank][mask_addr[bank][lane]];
      end
    end
  end

  // ==========================================================================
  // CHECK BOOKKEEPING
  // ==========================================================================
  int errors = 0;
  int checks = 0;
  int cycle = 0;

  assign o_errors = errors;
  assign o_checks = checks;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("[%s] %s", NAME, what);
    end
  endfunction

  always @(posedge i_clk) cycle <= cycle + 1;

  // ==========================================================================
  // READY AND MONITORS
  // ==========================================================================
  int ready_percent = 100;
  bit hold_ready = 1'b0;

  always @(posedge i_clk) begin
    road_ready <= !hold_ready && $urandom_range(99) < ready_percent;
  end

  road_beat_t beats[$];  // beats of the event on the output
  int beat_cycles[$];
  road_beat_t done_beats[$][$];
  int done_first[$];
  int done_last[$];
  stage_report_t reports[$];
  int report_cycles[$];
  int release_cycles[$];
  road_beat_t held_beat;
  logic held;
  logic report_seen;
  logic [COMB_COUNT_W-1:0] report_count;

  always @(posedge i_clk) begin
    if (!rst_n) begin
      held <= 1'b0;
      report_seen <= 1'b0;
    end else begin
      // Handshake rules
      if (held) begin
        check(road_valid && road == held_beat, "road beat changed while stalled");
      end
      held <= road_valid && !road_ready;
      held_beat <= road;

      if (road_valid && road_ready) begin
        beats.push_back(road);
        beat_cycles.push_back(cycle);
        if (road.last) begin
          done_beats.push_back(beats);
          done_first.push_back(beat_cycles[0]);
          done_last.push_back(cycle);
          beats.delete();
          beat_cycles.delete();
        end
      end

      // Report, release, strobes and high-water mark
      if (release_pulse) begin
        release_cycles.push_back(cycle);
      end
      check(
          event_strobe == (EV_STROBES'(report.valid && report.status[ST_ROAD_CAP]) << EV_ROAD_CAP),
          "event strobe differs from the report");
      // The mark shows a report's count in the next cycle alone and is zero in every other
      check(hwm_roads == 16'(report_seen ? report_count : '0), $sformatf(
            "road high-water mark %0d, expected %0d", hwm_roads, report_seen ? report_count : 0));
      report_seen  <= report.valid;
      report_count <= report.count;
      if (report.valid) begin
        reports.push_back(report);
        report_cycles.push_back(cycle);
      end
    end
  end

  // ==========================================================================
  // SCOREBOARD
  // ==========================================================================
  expected_event expected[$];
  int events_checked = 0;

  function automatic void compare_event(input expected_event exp, input road_beat_t got_beats[$],
                                        input int first_cycle, input int last_cycle,
                                        input stage_report_t got_report, input int report_cycle,
                                        input int release_cycle);
    int got_ids[$];
    logic [LAYERS-1:0] got_matched[$];
    int emit = exp.ids.size();
    bit deadline = got_report.status[ST_ENC_DEADLINE];
    logic [STATUS_W-1:0] other_status;

    foreach (got_beats[beat]) begin
      road_beat_t item = got_beats[beat];
      check(item.slot == SLOT_W'(exp.slot), $sformatf(
            "%s: beat slot %0d, expected %0d", exp.label, item.slot, exp.slot));
      check(item.valid != 2'b10, $sformatf("%s: upper road without lower road", exp.label));
      if (beat < got_beats.size() - 1) begin
        check(item.valid == 2'b11, $sformatf(
              "%s: beat %0d before the last is not full", exp.label, beat));
      end
      for (int lane = 0; lane < ROADS_PER_CYCLE; lane++) begin
        if (item.valid[lane]) begin
          got_ids.push_back(int'(item.road[lane].id));
          got_matched.push_back(item.road[lane].matched);
        end
      end
    end

    // Roads against the model: all of them, or a prefix when the encoder was aborted
    if (exp.abort_mode == ABORT_NONE || exp.abort_mode == ABORT_AFTER || !deadline) begin
      check(exp.abort_mode != ABORT_BEFORE, $sformatf(
            "%s: pre-aborted event without deadline", exp.label));
      check(got_ids.size() == emit, $sformatf(
            "%s: %0d roads, expected %0d", exp.label, got_ids.size(), emit));
    end else begin
      check(got_ids.size() <= emit, $sformatf(
            "%s: %0d roads after abort, more than %0d", exp.label, got_ids.size(), emit));
      if (exp.abort_mode == ABORT_BEFORE) begin
        check(got_ids.size() == 0, $sformatf(
              "%s: %0d roads from a pre-aborted event", exp.label, got_ids.size()));
      end else begin
        check(
            got_ids.size() <= 2 * exp.abort_delay, $sformatf(
            "%s: %0d roads after an abort at cycle %0d", exp.label, got_ids.size(), exp.abort_delay
            ));
      end
    end
    foreach (got_ids[road_index]) begin
      if (road_index < emit) begin
        check(
            got_ids[road_index] == exp.ids[road_index] &&
                  got_matched[road_index] == exp.matched[road_index],
            $sformatf(
            "%s: road %0d is %0d/%b, expected %0d/%b",
            exp.label,
            road_index,
            got_ids[road_index],
            got_matched[road_index],
            exp.ids[road_index],
            exp.matched[road_index]
            ));
      end
    end

    // Report
    other_status = got_report.status;
    other_status[ST_ROAD_CAP] = 1'b0;
    other_status[ST_ENC_DEADLINE] = 1'b0;
    check(got_report.slot == SLOT_W'(exp.slot), $sformatf("%s: report slot", exp.label));
    check(int'(got_report.count) == got_ids.size(), $sformatf(
          "%s: report count %0d, emitted %0d", exp.label, got_report.count, got_ids.size()));
    check(got_report.status[ST_ROAD_CAP] == (exp.flags_set > ROAD_CAP), $sformatf(
          "%s: cap status %0b with %0d flags",
          exp.label,
          got_report.status[ST_ROAD_CAP],
          exp.flags_set
          ));
    check(!deadline || exp.abort_mode != ABORT_NONE, $sformatf(
          "%s: deadline without abort", exp.label));
    check(!deadline || exp.abort_mode != ABORT_AFTER, $sformatf(
          "%s: deadline after the last road was issued", exp.label));

    // Order: release, then the last beat, then the report
    check(
        report_cycle > last_cycle, $sformatf(
        "%s: report in cycle %0d, last beat taken in cycle %0d", exp.label, report_cycle, last_cycle
        ));
    check(release_cycle <= report_cycle && release_cycle >= exp.start_cycle, $sformatf(
          "%s: release in cycle %0d, report in cycle %0d", exp.label, release_cycle, report_cycle));
    check(other_status == '0 && got_report.invalid == '0, $sformatf(
          "%s: stray report bits", exp.label));

    // Rate and occupancy at the cap without backpressure
    if (exp.measure) begin
      $display(
          "[%s] %s: %0d beats from cycle %0d to %0d (%0d cycles apart), flag buffer held %0d cycles",
          NAME, exp.label, got_beats.size(), first_cycle, last_cycle, last_cycle - first_cycle,
          release_cycle - exp.start_cycle + 1);
      check(got_beats.size() == RATE_BEATS && last_cycle - first_cycle == RATE_BEATS - 1, $sformatf(
            "%s: %0d roads took %0d cycles", exp.label, ROAD_CAP, last_cycle - first_cycle + 1));
      check(release_cycle - exp.start_cycle + 1 <= OCCUPANCY_LIMIT, $sformatf(
            "%s: flag buffer held %0d cycles", exp.label, release_cycle - exp.start_cycle + 1));
    end
    events_checked++;
  endfunction

  always @(posedge i_clk) begin
    if (rst_n && done_beats.size() > 0 && reports.size() > 0) begin
      if (expected.size() == 0) begin
        check(1'b0, "output for an event that was never presented");
      end else begin
        compare_event(expected[0], done_beats[0], done_first[0], done_last[0], reports[0],
                      report_cycles[0], release_cycles[0]);
        void'(expected.pop_front());
      end
      void'(done_beats.pop_front());
      void'(done_first.pop_front());
      void'(done_last.pop_front());
      void'(reports.pop_front());
      void'(report_cycles.pop_front());
      void'(release_cycles.pop_front());
    end
  end

  // ==========================================================================
  // STIMULUS
  // ==========================================================================
  logic [BANKS-1:0][PATTERNS_PER_BANK-1:0] next_flags;
  logic [BANKS-1:0][PATTERNS_PER_BANK-1:0][LAYERS-1:0] next_masks;
  int next_slot = 0;
  int presented = 0;
  int shuffle[PATTERNS];
  int densities[5] = '{2, 10, 30, 100, 500};  // per mille
  int readies[3] = '{100, 75, 30};

  function automatic void set_flag(input int id);
    next_flags[id/PATTERNS_PER_BANK][id%PATTERNS_PER_BANK] = 1'b1;
  endfunction

  function automatic void new_masks();
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int index = 0; index < PATTERNS_PER_BANK; index++) begin
        next_masks[bank][index] = LAYERS'($urandom);
      end
    end
  endfunction

  function automatic void flags_density(input int per_mille);
    next_flags = '0;
    for (int id = 0; id < PATTERNS; id++) begin
      if ($urandom_range(999) < per_mille) set_flag(id);
    end
  endfunction

  // count distinct flags drawn from [low, low + span)
  function automatic void flags_count(input int count, input int low, input int span);
    next_flags = '0;
    for (int index = 0; index < span; index++) shuffle[index] = low + index;
    for (int index = 0; index < count && index < span; index++) begin
      int pick = index + $urandom_range(span - index - 1);
      int swap = shuffle[pick];
      shuffle[pick]  = shuffle[index];
      shuffle[index] = swap;
      set_flag(swap);
    end
  endfunction

  function automatic void flags_one_per_group();
    next_flags = '0;
    for (int group = 0; group < PATTERNS / GROUP_FLAGS; group++) begin
      set_flag(group * GROUP_FLAGS + $urandom_range(GROUP_FLAGS - 1));
    end
  endfunction

  function automatic expected_event model(input string label, input abort_mode_e abort_mode,
                                          input int abort_delay, input bit measure);
    expected_event exp = new();
    exp.label = label;
    exp.abort_mode = abort_mode;
    exp.abort_delay = abort_delay;
    exp.measure = measure;
    exp.flags_set = 0;
    for (int id = 0; id < PATTERNS; id++) begin
      if (next_flags[id/PATTERNS_PER_BANK][id%PATTERNS_PER_BANK]) begin
        exp.flags_set++;
        if (exp.ids.size() < ROAD_CAP) begin
          exp.ids.push_back(id);
          exp.matched.push_back(next_masks[id/PATTERNS_PER_BANK][id%PATTERNS_PER_BANK]);
        end
      end
    end
    return exp;
  endfunction

  // Loads next_flags into the encoder's buffer at the next edge and expects the event
  task automatic present(input expected_event exp, input int slot);
    @(posedge i_clk);
    flags <= next_flags;
    masks <= next_masks;
    flag_full <= 1'b1;
    flag_slot <= SLOT_W'(slot);
    exp.start_cycle = cycle + 1;
    expected.push_back(exp);
    presented++;
  endtask

  // Presents next_flags to the encoder and holds them until the release
  task automatic run_event(input string label, input int ready,
                           input abort_mode_e abort_mode = ABORT_NONE, input int abort_delay = 0);
    expected_event exp;
    int slot = next_slot % SLOTS;
    int waited = 0;
    bit measure = ready == 100 && abort_mode == ABORT_NONE && !hold_ready;
    new_masks();
    exp = model(label, abort_mode, abort_delay, 1'b0);
    exp.measure = measure && exp.flags_set >= ROAD_CAP;
    exp.slot = slot;
    next_slot++;

    // Backpressure changes apply to whole events only
    if (ready != ready_percent) begin
      wait_idle();
      ready_percent <= ready;
    end
    if (abort_mode == ABORT_BEFORE) begin
      abort[slot] <= 1'b1;
    end
    present(exp, slot);

    // Release: the banks drop the buffer and may refill it at once, so scramble it
    do begin
      @(posedge i_clk);
      waited++;
      if (abort_mode == ABORT_DURING && waited == abort_delay) begin
        abort[slot] <= 1'b1;
      end
    end while (!release_pulse);
    flag_full <= 1'b0;
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int index = 0; index < PATTERNS_PER_BANK; index++) begin
        flags[bank][index] <= 1'($urandom);
        masks[bank][index] <= LAYERS'($urandom);
      end
    end
    abort[slot] <= 1'b0;
    repeat ($urandom_range(3)) @(posedge i_clk);
  endtask

  // Holds the output from the release on and lets the deadline fall due while the last beats
  // wait. The abort stays up until the report, as the event manager holds it, and the next
  // event is presented behind this one at once.
  task automatic run_held_end(input string label, input int hold_cycles);
    expected_event exp;
    int slot = next_slot % SLOTS;
    while (hold_ready) @(posedge i_clk);
    new_masks();
    exp = model(label, ABORT_AFTER, 0, 1'b0);
    exp.slot = slot;
    next_slot++;
    if (ready_percent != 100) begin
      wait_idle();
      ready_percent <= 100;
    end
    present(exp, slot);
    do @(posedge i_clk); while (!release_pulse);
    hold_ready = 1'b1;
    flag_full <= 1'b0;
    fork
      begin
        repeat (4) @(posedge i_clk);
        abort[slot] <= 1'b1;
        repeat (hold_cycles) @(posedge i_clk);
        hold_ready = 1'b0;
        for (int guard = 0; guard < 2000; guard++) begin
          @(posedge i_clk);
          if (report.valid && report.slot == SLOT_W'(slot)) break;
        end
        abort[slot] <= 1'b0;
      end
    join_none
  endtask

  task automatic wait_idle();
    int guard = 0;
    while ((expected.size() != 0 || road_valid) && guard < 20000) begin
      @(posedge i_clk);
      guard++;
    end
    check(guard < 20000, "encoder output did not drain");
  endtask

  task automatic apply_reset(input int cycles);
    rst_n <= 1'b0;
    flag_full <= 1'b0;
    abort <= '0;
    repeat (cycles) @(posedge i_clk);
    expected.delete();
    done_beats.delete();
    done_first.delete();
    done_last.delete();
    reports.delete();
    report_cycles.delete();
    release_cycles.delete();
    beats.delete();
    beat_cycles.delete();
    check(!road_valid && !release_pulse && !report.valid, "outputs active during reset");
    rst_n <= 1'b1;
  endtask

  initial begin
    o_done = 1'b0;
    flags = '0;
    masks = '0;
    flag_full = 1'b0;
    flag_slot = '0;
    abort = '0;
    apply_reset(4);

    // Directed patterns
    next_flags = '0;
    run_event("empty", 100);
    flags_count(1, 0, 1);
    run_event("first road", 100);
    flags_count(1, PATTERNS - 1, 1);
    run_event("last road", 70);
    flags_count(3, PATTERNS - GROUP_FLAGS, GROUP_FLAGS);
    run_event("three in the last group", 100);
    next_flags = '1;
    run_event("flood", 100);
    next_flags = '1;
    run_event("flood, backpressure", 40);
    flags_one_per_group();
    run_event("one per group", 100);
    flags_one_per_group();
    run_event("one per group, backpressure", 60);
    for (int bank = 0; bank < BANKS; bank += BANKS - 1) begin
      next_flags = '0;
      next_flags[bank] = '1;
      run_event($sformatf("bank %0d full", bank), 100);
      if (PATTERNS_PER_BANK >= ROAD_CAP + 1) begin
        flags_count(ROAD_CAP, bank * PATTERNS_PER_BANK, PATTERNS_PER_BANK);
        run_event($sformatf("256 in bank %0d", bank), 100);
        flags_count(ROAD_CAP + 1, bank * PATTERNS_PER_BANK, PATTERNS_PER_BANK);
        run_event($sformatf("257 in bank %0d", bank), 80);
      end
    end
    if (PATTERNS > ROAD_CAP + 1) begin
      for (int count = ROAD_CAP - 1; count <= ROAD_CAP + 1; count++) begin
        flags_count(count, 0, PATTERNS);
        run_event($sformatf("%0d spread", count), 100);
      end
    end

    // Random densities with and without backpressure
    foreach (densities[pick]) begin
      for (int trial = 0; trial < 3; trial++) begin
        flags_density(densities[pick]);
        run_event($sformatf("density %0d/1000, ready %0d%%", densities[pick], readies[trial]),
                  readies[trial]);
      end
    end

    // Aborts
    flags_density(100);
    run_event("abort before", 100, ABORT_BEFORE);
    next_flags = '1;
    run_event("flood, abort before", 50, ABORT_BEFORE);
    next_flags = '1;
    run_event("flood, abort at 20", 100, ABORT_DURING, 20);
    next_flags = '1;
    run_event("flood, abort at 60", 50, ABORT_DURING, 60);
    for (int trial = 0; trial < 6; trial++) begin
      automatic int delay = $urandom_range(1, 150);
      flags_density(30 * (trial + 1));
      run_event($sformatf("abort at %0d", delay), 60, ABORT_DURING, delay);
    end
    next_flags = '0;
    run_event("empty after aborts", 100);

    // Deadline while the end of an event waits at the output, another event behind it
    next_flags = '1;
    run_held_end("flood, deadline while the end waits", 40);
    flags_density(100);
    run_event("behind a waiting end", 100);
    flags_count(3, 0, PATTERNS);
    run_held_end("three roads, deadline while the end waits", 40);
    next_flags = '0;
    run_held_end("empty, deadline while the end waits", 40);
    flags_density(30);
    run_event("behind a waiting empty event", 100);

    // Reset in the middle of an event, then an event in the first cycle after it
    wait_idle();
    next_flags = '1;
    new_masks();
    ready_percent <= 50;
    @(posedge i_clk);
    flags <= next_flags;
    masks <= next_masks;
    flag_full <= 1'b1;
    flag_slot <= '0;
    repeat (40) @(posedge i_clk);
    apply_reset(3);
    flags_density(50);
    new_masks();
    begin
      automatic expected_event exp = model("first cycle after reset", ABORT_NONE, 0, 1'b0);
      exp.slot = 5;
      flags <= next_flags;
      masks <= next_masks;
      flag_full <= 1'b1;
      flag_slot <= 3'd5;
      exp.start_cycle = cycle + 1;
      expected.push_back(exp);
      presented++;
      do @(posedge i_clk); while (!release_pulse);
      flag_full <= 1'b0;
    end
    next_slot  = 6;
    next_flags = '1;
    run_event("flood after reset", 100);

    wait_idle();
    repeat (4) @(posedge i_clk);
    check(events_checked == presented, $sformatf(
          "%0d events checked of %0d", events_checked, presented));
    check(reports.size() == 0 && done_beats.size() == 0 && release_cycles.size() == 0, $sformatf(
          "%0d reports, %0d closed events and %0d releases left over",
          reports.size(),
          done_beats.size(),
          release_cycles.size()
          ));
    $display("[%s] %0d events checked, %0d checks, %0d errors", NAME, events_checked, checks,
             errors);
    o_done = 1'b1;
  end

endmodule
