// Bank test: match, flag buffer, mask port and usage counts against a pattern and count model.
module tb_eam_am_bank;
  import eam_pkg::*;

  parameter int PATTERNS = 64;
  parameter int COUNT_W = USAGE_COUNT_W;

  localparam int BANK_INDEX = 1;
  localparam int INDEX_W = $clog2(PATTERNS);
  localparam int ROWS = PATTERNS / 8;  // scan length in cycles
  localparam int READ_BOUND = ROWS + 4;  // request to answer, in cycles
  localparam int COUNT_MAX = (1 << COUNT_W) - 1;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int GROUP_PATTERNS = PATTERNS < 64 ? PATTERNS : 64;
  localparam int GROUPS = PATTERNS / GROUP_PATTERNS;
  localparam int HISTORY = 8;  // cycles kept by the gate monitor

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic test_mode = 1'b0;
  bcast_t [LAYERS-1:0] bcast;
  match_end_t match_end;
  table_write_t table_write;
  logic [PATTERNS-1:0] flags;
  logic flag_full;
  logic [SLOT_W-1:0] flag_slot;
  logic release_pulse;
  logic [ROADS_PER_CYCLE-1:0][INDEX_W-1:0] mask_addr;
  logic [ROADS_PER_CYCLE-1:0][LAYERS-1:0] mask;
  logic count_sweep;
  logic sweep_busy;
  logic copy_hold;
  logic count_read = 1'b0;
  logic [INDEX_W-1:0] count_addr = '0;
  logic count_valid;
  logic [COUNT_W-1:0] count_data;
  logic not_scanned;

  always #5 clk = ~clk;

  eam_am_bank #(
      .BANK_INDEX(BANK_INDEX),
      .PATTERNS  (PATTERNS),
      .COUNT_W   (COUNT_W)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_test_mode  (test_mode),
      .i_bcast      (bcast),
      .i_match_end  (match_end),
      .i_table_write(table_write),
      .o_flags      (flags),
      .o_flag_full  (flag_full),
      .o_flag_slot  (flag_slot),
      .i_release    (release_pulse),
      .i_mask_addr  (mask_addr),
      .o_mask       (mask),
      .i_count_sweep(count_sweep),
      .o_sweep_busy (sweep_busy),
      .o_copy_hold  (copy_hold),
      .i_count_read (count_read),
      .i_count_addr (count_addr),
      .o_count_valid(count_valid),
      .o_count_data (count_data),
      .o_not_scanned(not_scanned)
  );

  // ==========================================================================
  // MODEL
  // ==========================================================================
  // Time is counted in steps, one a clock edge. At step N the testbench drives the inputs of
  // cycle N and sees the outputs of cycle N - 1.
  logic [PATTERNS-1:0][LAYERS-1:0][PATTERN_WORD_W-1:0] words;
  logic [PATTERNS-1:0] loaded;
  logic [PATTERNS-1:0][LAYERS-1:0] seen;  // layers matched by the event being broadcast
  int counts[PATTERNS];
  int now = 0;
  int scan_first = -1;  // read cycles of the scan taken last
  int scan_last = -1;
  bit scan_due = 1'b0;  // a copy whose scan has not taken its flags
  logic [PATTERNS-1:0] due_flags;
  bit due_clear = 1'b0;
  bit carried_clear = 1'b0;  // clear of a skipped event, for the next event scanned
  int take_cycle = -1;
  int pulses_owed = 0;  // not-scanned pulses expected and not yet seen
  int copy_seen_cycle = -1;
  int copies_seen = 0;
  int due_index = 0;  // copy number of the due scan
  int take_of[int];  // take cycle by copy number
  bit read_waits = 1'b0;  // a request the bank holds, from the cycle after it
  bit scan_read_before = 1'b0;  // a scan read a row in the previous cycle
  int sweep_pulse = -1;  // cycle of the last sweep request
  int sweep_end = -1;  // first cycle without the last sweep
  int last_copy = -1;  // cycle of the last copy into the flag buffer
  bit sweep_seen = 1'b0;
  int reset_end = 0;  // first cycle out of reset

  int errors = 0;
  int checks = 0;

  // Cases reached, each required by the tests that aim at it
  int freeze_events = 0;
  int clear_events = 0;
  int masked_events = 0;
  int early_releases = 0;
  int late_releases = 0;
  int reads_in_scan = 0;
  int reads_in_sweep = 0;
  int sweeps = 0;
  int sweeps_in_scan = 0;
  int saturations = 0;
  int read_latency_max = 0;
  int copies_in_scan = 0;
  int sweeps_with_scan_due = 0;
  int sweeps_with_scan_queued = 0;  // a scan due behind one under way
  int takes_back_to_back = 0;
  int takes_with_read = 0;
  int reads_at_take = 0;
  int reads_at_last_row = 0;
  int reads_with_due_flag = 0;  // issued beside a take, where the due flag changes the count
  int reads_with_due_clear = 0;
  int skips = 0;
  int skips_with_clear = 0;
  int skips_beside_freeze = 0;
  int skips_one_cycle_early = 0;  // the take would have come in the cycle after the copy
  int takes_at_copy = 0;  // the take in the copy cycle wins
  int clears_carried_past_freeze = 0;
  int clears_outside_mask = 0;  // a clear scanned by an event that leaves the bank out
  int carried_clears_outside_mask = 0;  // the same with the clear of a skipped event
  int mask_changes = 0;
  int carried_clears_applied = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  function automatic bit word_matches(input logic [PATTERN_WORD_W-1:0] word,
                                      input logic [SS_W-1:0] ss);
    int ignored = int'(word[PATTERN_WORD_W-1-:DC_W]);
    if (ignored == 3) return 1'b1;
    return (word[SS_W-1:0] >> ignored) == (ss >> ignored);
  endfunction

  function automatic void model_superstrip(input int layer, input logic [SS_W-1:0] ss);
    for (int pattern = 0; pattern < PATTERNS; pattern++) begin
      if (word_matches(words[pattern][layer], ss)) seen[pattern][layer] = 1'b1;
    end
  endfunction

  function automatic logic [LAYERS-1:0] model_mask(input int pattern);
    logic [LAYERS-1:0] matched = seen[pattern];
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (words[pattern][layer][PATTERN_WORD_W-1-:DC_W] == DC_WILDCARD) matched[layer] = 1'b1;
    end
    return matched;
  endfunction

  function automatic void model_count(input logic [PATTERNS-1:0] event_flags, input bit clear);
    for (int pattern = 0; pattern < PATTERNS; pattern++) begin
      if (clear) begin
        counts[pattern] = int'(event_flags[pattern]);
      end else if (event_flags[pattern] && counts[pattern] == COUNT_MAX) begin
        saturations++;
      end else begin
        counts[pattern] += int'(event_flags[pattern]);
      end
    end
  endfunction

  function automatic bit in_scan(input int cycle);
    return cycle >= scan_first && cycle <= scan_last;
  endfunction

  // ==========================================================================
  // MONITOR AND READBACK AGENT
  // ==========================================================================
  // The monitor runs at the falling edge, once the sequence has acted on the rising edge and
  // the outputs of the cycle have settled, and it sees cycle `now`.
  bit reads_allowed = 1'b1;
  int read_percent = 0;
  int forced_pattern = -1;  // a read that the sequence asks for
  bit read_outstanding = 1'b0;
  int read_cycle = 0;
  int read_expected = 0;
  int read_pattern = 0;
  bit event_freeze = 1'b0;  // settings and flags of the event on its way to the copy
  bit event_clear = 1'b0;
  bit event_bank_on = 1'b1;
  bit last_bank_on = 1'b1;
  logic [PATTERNS-1:0] event_flags;
  bit reads_at_scan_edges = 1'b0;  // requests aimed at a scan's take and last row
  bit take_now = 1'b0;  // a scan takes its flags in this cycle
  bit take_history[HISTORY];  // take_now by cycle, for the gate monitor
  bit full_seen = 1'b0;
  bit zero_expected = 1'b0;  // reads right after a sweep

  // One cycle: take an answer, or send a request while none is outstanding
  task automatic readback_cycle();
    count_read <= 1'b0;
    if (read_outstanding) begin
      if (count_valid) begin
        int latency = now - read_cycle;
        check(latency <= READ_BOUND, $sformatf(
              "count of pattern %0d answered after %0d cycles, bound %0d",
              read_pattern,
              latency,
              READ_BOUND
              ));
        check(int'(count_data) == read_expected, $sformatf(
              "count of pattern %0d is %0d, expected %0d", read_pattern, count_data, read_expected
              ));
        check(!zero_expected || count_data == '0, $sformatf(
              "count of pattern %0d is %0d after a sweep", read_pattern, count_data));
        if (latency > read_latency_max) read_latency_max = latency;
        read_outstanding = 1'b0;
      end
    end else begin
      check(!count_valid, "count answer without a request");
      if (forced_pattern < 0 && reads_allowed && reads_at_scan_edges && $urandom_range(
              1
          ) == 0) begin
        if (scan_due && now >= scan_last - 1 && now <= scan_last + 1) begin
          forced_pattern = due_pattern();
          reads_at_last_row++;
        end else if (take_now) begin
          forced_pattern = $urandom_range(PATTERNS - 1);
          reads_at_take++;
        end
      end
      if (forced_pattern >= 0 || (reads_allowed && $urandom_range(99) < read_percent)) begin
        read_pattern = forced_pattern >= 0 ? forced_pattern : $urandom_range(PATTERNS - 1);
        forced_pattern = -1;
        read_outstanding = 1'b1;
        read_cycle = now;
        count_read <= 1'b1;
        count_addr <= INDEX_W'(read_pattern);
        if (in_scan(now)) reads_in_scan++;
        if (sweep_busy) reads_in_sweep++;
      end
    end
  endtask

  // A flagged pattern of the due scan more often than not, so that reads beside its take see the
  // flag
  function automatic int due_pattern();
    int pattern = $urandom_range(PATTERNS - 1);
    if (due_flags == '0 || $urandom_range(3) == 0) return pattern;
    while (!due_flags[pattern]) pattern = (pattern + 1) % PATTERNS;
    return pattern;
  endfunction

  // The bank's order of scans and reads. A copy makes a scan due, and the scan takes the flags in
  // the first cycle in which no scan reads or writes and no sweep is due or runs, whatever the
  // requests. A copy that finds a scan still due skips that event, unless the take is in the copy
  // cycle itself. A request waits from the cycle after it until such a cycle, which can be the take
  // cycle, or until a sweep answers it with zero. A read beside a take returns the count after
  // the event taken. A sweep drops a due scan and stops the scan under way.
  task automatic schedule_cycle();
    bit ram_free = !in_scan(now) && !scan_read_before;
    bit issue = read_waits && ram_free && !sweep_busy;
    take_now = scan_due && ram_free && !sweep_busy;
    if (sweep_busy) begin
      scan_due = 1'b0;
      carried_clear = 1'b0;
      if (scan_last >= now) scan_last = now - 1;
    end
    if (take_now) begin
      if (now == scan_last + 2) takes_back_to_back++;
      if (read_waits) takes_with_read++;
      if (issue && due_clear && counts[read_pattern] != int'(due_flags[read_pattern])) begin
        reads_with_due_clear++;
      end
      if (issue && !due_clear && due_flags[read_pattern] && counts[read_pattern] < COUNT_MAX) begin
        reads_with_due_flag++;
      end
      if (due_clear && carried_clear) carried_clears_applied++;
      carried_clear = 1'b0;
      scan_due = 1'b0;
      take_cycle = now;
      take_of[due_index] = now;
      scan_first = now + 1;
      scan_last = now + ROWS;

      // The sweep requested in this cycle stops the scan
      if (now != sweep_pulse) model_count(due_flags, due_clear);
    end
    if (read_waits && (issue || sweep_busy)) begin
      read_expected = counts[read_pattern];
      read_waits = 1'b0;
    end
  endtask

  // Copy of an event into the flag buffer, seen in the cycle after it. An event still due then is
  // skipped, counted as not scanned and its clear goes to the next event scanned.
  function automatic void model_copy();
    bit skipped = scan_due;
    if (in_scan(now)) copies_in_scan++;
    last_copy = now - 1;
    copy_seen_cycle = now;
    copies_seen++;
    if (take_cycle == now - 1) takes_at_copy++;
    if (event_bank_on != last_bank_on) mask_changes++;
    last_bank_on = event_bank_on;
    if (!event_freeze && !event_bank_on && (event_clear || (skipped && due_clear))) begin
      clears_outside_mask++;
      if (skipped && due_clear) carried_clears_outside_mask++;
    end
    if (skipped) begin
      skips++;
      pulses_owed++;
      if (due_clear) skips_with_clear++;
      if (event_freeze) skips_beside_freeze++;
      if (now == scan_last + 2) skips_one_cycle_early++;
      carried_clear = due_clear;
      scan_due = 1'b0;
    end
    if (event_freeze) begin
      pulses_owed++;
      if (carried_clear) clears_carried_past_freeze++;
    end else begin
      scan_due  = 1'b1;
      due_index = copies_seen - 1;
      due_flags = event_flags;
      due_clear = event_clear || carried_clear;
    end
  endfunction

  // One not-scanned pulse per skipped or frozen event, in the cycle after the copy, and the second
  // of a skip beside a frozen copy one cycle later
  function automatic void model_not_scanned();
    if (not_scanned) begin
      check(pulses_owed > 0, $sformatf("not-scanned pulse in cycle %0d without an event", now));
      pulses_owed--;
    end
    check(pulses_owed == 0 || (pulses_owed == 1 && now == copy_seen_cycle), $sformatf(
          "%0d not-scanned pulses missing in cycle %0d", pulses_owed, now));
  endfunction

  // The copy hold is the union of road_enc's hold and the sweep
  always @(negedge clk) begin
    if (!rst_n || now <= reset_end) begin
      take_now = 1'b0;
      count_read <= 1'b0;
      full_seen = 1'b0;
      scan_due = 1'b0;
      carried_clear = 1'b0;
      pulses_owed = 0;
      read_waits = 1'b0;
      scan_read_before = 1'b0;
    end else begin
      if (flag_full && !full_seen) model_copy();
      model_not_scanned();
      full_seen = flag_full;
      check(copy_hold == (flag_full || sweep_busy), $sformatf(
            "copy hold %b in cycle %0d, flag buffer full %b, sweep %b",
            copy_hold,
            now,
            flag_full,
            sweep_busy
            ));
      if (now == sweep_pulse + 1) check(sweep_busy, "sweep not busy after its request");
      schedule_cycle();
      check(u_dut.u_count.scan_take == take_now, $sformatf(
            "scan take %b in cycle %0d, expected %b, read waiting %b",
            u_dut.u_count.scan_take,
            now,
            take_now,
            read_waits
            ));
      readback_cycle();
      if (read_outstanding && read_cycle == now) read_waits = 1'b1;
      scan_read_before = in_scan(now);
    end
    if (sweep_seen && !sweep_busy) sweep_end = now;
    sweep_seen = sweep_busy;
    take_history[now%HISTORY] = take_now;
  end

  task automatic step();
    @(posedge clk);
    now++;
  endtask

  // ==========================================================================
  // BROADCAST
  // ==========================================================================
  // Random superstrips on every layer in every cycle, added to the model of the event under way.
  // None go out while patterns are loaded, because the model compares with the new words at once.
  // Each beat carries the bank enable bits of its event, and only beats with this bank's bit
  // count in it.
  // In the gate tests single beats go out at the cycles of a schedule instead.
  int bcast_percent = 0;
  bit beat_bank_on = 1'b1;
  int next_bank_on = -1;  // bank enable bit of the beats from the next end on, if set
  bit beats_scheduled = 1'b0;
  int scheduled_layer[int];  // by cycle
  logic [SS_W-1:0] scheduled_ss[int];
  bit beat_history[HISTORY];  // a beat valid in the bank, by cycle
  bcast_t [LAYERS-1:0] buses;

  always @(negedge clk) begin
    bit beat_in_bank;
    beat_in_bank = 1'b0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (beats_scheduled) begin
        buses[layer].valid = rst_n && scheduled_layer.exists(now) && scheduled_layer[now] == layer;
        buses[layer].ss = buses[layer].valid ? scheduled_ss[now] : SS_W'($urandom);
      end else begin
        buses[layer].valid = rst_n && $urandom_range(99) < bcast_percent;
        buses[layer].ss = SS_W'($urandom_range(15));
      end
      buses[layer].bank_enable = 16'($urandom) & ~(16'(1) << BANK_INDEX)
          | 16'(beat_bank_on) << BANK_INDEX;
      if (buses[layer].valid && beat_bank_on) begin
        model_superstrip(layer, buses[layer].ss);
        beat_in_bank = 1'b1;
      end
    end
    beat_history[now%HISTORY] = beat_in_bank;
    bcast <= buses;
  end

  // ==========================================================================
  // GATE MONITOR
  // ==========================================================================
  // A gate opens at the edge after the cycle of its enable, and in reset and test mode. The
  // enables are expected from what the testbench sent: a pattern write two cycles ahead, a beat
  // valid in the bank two cycles ahead (copy) or three (latches), the end three cycles ahead
  // (latches and flags), and the scan's take in the cycle before.
  logic [GROUPS-1:0] pattern_edge_seen = '0;
  logic [GROUPS-1:0] copy_edge_seen = '0;
  logic [GROUPS-1:0] latch_edge_seen = '0;
  logic [GROUPS-1:0] flag_edge_seen = '0;
  bit scan_edge_seen = 1'b0;
  bit end_history[HISTORY];
  int write_history[HISTORY];  // group written, or -1
  bit open_history[HISTORY];  // reset or test mode
  bit gate_checks_on = 1'b0;
  int pattern_edges[GROUPS];
  int closed_copy_edges = 0;
  int closed_latch_edges = 0;
  int open_in_test_mode = 0;
  int flag_edges_outside_mask = 0;

  for (genvar g = 0; g < GROUPS; g++) begin : g_gate_probe
    always @(posedge u_dut.g_group[g].pattern_clk) pattern_edge_seen[g] = 1'b1;
    always @(posedge u_dut.g_group[g].copy_clk) copy_edge_seen[g] = 1'b1;
    always @(posedge u_dut.g_group[g].latch_clk) latch_edge_seen[g] = 1'b1;
    always @(posedge u_dut.g_group[g].flag_clk) flag_edge_seen[g] = 1'b1;
  end

  always @(posedge u_dut.u_count.scan_clk) scan_edge_seen = 1'b1;

  function automatic int past(input int cycles);
    return (now - cycles + HISTORY) % HISTORY;
  endfunction

  always @(negedge clk) begin
    bit forced;
    bit copy_open;
    bit latch_open;
    bit flag_open;
    end_history[now%HISTORY]   = match_end.valid;
    write_history[now%HISTORY] = -1;
    if (table_write.valid && table_write.target == TGT_PATTERN
        && int'(table_write.addr) / PATTERNS == BANK_INDEX) begin
      write_history[now%HISTORY] = int'(table_write.addr) % PATTERNS / GROUP_PATTERNS;
    end
    open_history[now%HISTORY] = !rst_n || test_mode;

    if (gate_checks_on && now >= HISTORY) begin
      forced = open_history[past(1)];
      copy_open = forced || beat_history[past(2)];
      latch_open = forced || beat_history[past(3)] || end_history[past(3)];
      flag_open = forced || end_history[past(3)];
      for (int group = 0; group < GROUPS; group++) begin
        check(pattern_edge_seen[group] == (forced || write_history[past(2)] == group), $sformatf(
              "pattern gate of group %0d %s at cycle %0d",
              group,
              pattern_edge_seen[group] ? "open" : "closed",
              now
              ));
        check(copy_edge_seen[group] == copy_open, $sformatf(
              "copy gate of group %0d %s at cycle %0d",
              group,
              copy_edge_seen[group] ? "open" : "closed",
              now
              ));
        check(latch_edge_seen[group] == latch_open, $sformatf(
              "latch gate of group %0d %s at cycle %0d",
              group,
              latch_edge_seen[group] ? "open" : "closed",
              now
              ));
        check(flag_edge_seen[group] == flag_open, $sformatf(
              "flag gate of group %0d %s at cycle %0d",
              group,
              flag_edge_seen[group] ? "open" : "closed",
              now
              ));
        if (pattern_edge_seen[group] && !forced) pattern_edges[group]++;
      end
      check(scan_edge_seen == (forced || take_history[past(1)]), $sformatf(
            "scan gate %s at cycle %0d", scan_edge_seen ? "open" : "closed", now));
      if (!copy_open) closed_copy_edges++;
      if (!latch_open) closed_latch_edges++;
      if (forced && rst_n && !beat_history[past(2)] && !end_history[past(3)]) open_in_test_mode++;
      if (flag_open && !forced && !event_bank_on) flag_edges_outside_mask++;
    end
    pattern_edge_seen = '0;
    copy_edge_seen = '0;
    latch_edge_seen = '0;
    flag_edge_seen = '0;
    scan_edge_seen = 1'b0;

    // Reset discards the beats, ends, writes and takes in flight, so none of them may open a
    // gate after it
    if (!rst_n) begin
      for (int cycle = 0; cycle < HISTORY; cycle++) begin
        beat_history[cycle]  = 1'b0;
        end_history[cycle]   = 1'b0;
        write_history[cycle] = -1;
        take_history[cycle]  = 1'b0;
      end
    end
  end

  // ==========================================================================
  // DRIVERS
  // ==========================================================================
  task automatic idle_inputs();
    match_end <= '0;
    table_write <= '0;
    release_pulse <= 1'b0;
    count_sweep <= 1'b0;
  endtask

  task automatic write_pattern(input int road, input bit load,
                               input loader_target_e target = TGT_PATTERN);
    logic [PATTERN_W-1:0] value = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      value[layer*PATTERN_WORD_W+:PATTERN_WORD_W] = {
        2'($urandom_range(9) < 6 ? 0 : $urandom_range(3)), SS_W'($urandom_range(15))
      };
    end
    bcast_percent = 0;
    table_write <= '{
        valid: 1'b1,
        target: target,
        addr: LOADER_ADDR_W'(road),
        data: {23'($urandom), load, value}
    };
    if (target == TGT_PATTERN && road / PATTERNS == BANK_INDEX) begin
      words[road%PATTERNS]  = value;
      loaded[road%PATTERNS] = load;
    end
    step();
  endtask

  task automatic write_done();
    table_write <= '0;
    step();
    bcast_percent = 50;
  endtask

  task automatic load_bank(input int percent_loaded);
    for (int index = 0; index < PATTERNS; index++) begin
      write_pattern(BANK_INDEX * PATTERNS + index, $urandom_range(99) < percent_loaded);
    end
    write_done();
  endtask

  // A sweep request, after any readback in flight
  task automatic sweep_request();
    while (read_outstanding || forced_pattern >= 0) begin
      step();
    end
    count_sweep <= 1'b1;
    sweep_pulse   = now;
    reads_allowed = 1'b1;
    sweeps++;
    if (in_scan(now)) sweeps_in_scan++;
    if (scan_due) sweeps_with_scan_due++;
    if (scan_due && (in_scan(now) || scan_read_before)) sweeps_with_scan_queued++;
    for (int pattern = 0; pattern < PATTERNS; pattern++) counts[pattern] = 0;
    step();
    count_sweep <= 1'b0;
  endtask

  // Waits for the end of a sweep. It starts in the cycle after the request, or after a copy then
  // in flight, and writes one row a cycle whatever the scans.
  task automatic sweep_finish();
    int start = sweep_pulse + 1;
    while (sweep_end <= sweep_pulse && now <= sweep_pulse + 3 * ROWS + 16) begin
      step();
    end
    if (last_copy > sweep_pulse && last_copy <= sweep_pulse + 2) start = last_copy + 1;
    check(sweep_end == start + ROWS + 1 && sweep_end <= sweep_pulse + ROWS + 4, $sformatf(
          "sweep requested in cycle %0d ended in cycle %0d, expected %0d",
          sweep_pulse,
          sweep_end,
          start + ROWS + 1
          ));
  endtask

  typedef struct {
    int slot;
    int release_delay;  // cycles from the copy, or -1 to read every mask first
    int gap;  // broadcast cycles ahead of the end
    int majority_max;
    bit freeze;
    bit clear;
    bit bank_on;
    int sweep_at;  // cycle of the scan at which a sweep is requested, or -1
    int reset_at;  // cycle of the scan at which reset is applied, or -1
    int end_reset_at;  // cycle after the end at which reset is applied, or -1
    int reset_cycles;
    int end_at;  // earliest cycle of the end, or -1
  } event_t;

  // Ends an event once the flag buffer is free, checks the copy, flags and masks, releases it
  // and counts it in the model
  task automatic end_event(input event_t ev);
    logic [LAYERS-1:0] enabled = $urandom_range(4) != 0 ? '1 : LAYERS'($urandom);
    logic [2:0] majority = 3'($urandom_range(ev.majority_max));
    logic [PATTERNS-1:0] expected_flags;
    logic [PATTERNS-1:0][LAYERS-1:0] expected_masks;
    int latency = 0;
    int copy_cycle;
    int release_cycle;

    beat_bank_on = ev.bank_on;
    repeat (ev.gap) step();
    while (now < ev.end_at) step();
    while (copy_hold) begin
      step();
    end

    for (int pattern = 0; pattern < PATTERNS; pattern++) begin
      expected_masks[pattern] = model_mask(pattern);
      expected_flags[pattern] = loaded[pattern] && ev.bank_on &&
          $countones(expected_masks[pattern] & enabled) >= majority;
    end
    seen = '0;
    event_freeze = ev.freeze;
    event_clear = ev.clear;
    event_bank_on = ev.bank_on;
    event_flags = expected_flags;
    match_end <= '{
        valid: 1'b1,
        slot: SLOT_W'(ev.slot),
        enabled: enabled,
        majority: majority,
        bank_enable: 16'(ev.bank_on) << BANK_INDEX,
        count_freeze: ev.freeze,
        count_clear: ev.clear
    };

    // Requests meet the end on its way to the copy only in the test aimed at the scan's edges.
    // The next event's superstrips keep arriving, also in the end cycle.
    reads_allowed = reads_at_scan_edges;
    if (next_bank_on >= 0) beat_bank_on = next_bank_on != 0;
    step();
    match_end <= '0;

    // Reset with the end on its way to the copy
    if (ev.end_reset_at >= 0) begin
      repeat (ev.end_reset_at) step();
      apply_reset(ev.reset_cycles);
      return;
    end

    do begin
      step();
      latency++;
    end while (!flag_full && latency < 10);
    copy_cycle = now - 1;
    check(latency == BANK_LATENCY + 1, $sformatf(
          "flag buffer full %0d cycles after the end", latency));
    check(flags == expected_flags, $sformatf("flags %h, expected %h", flags, expected_flags));
    check(flag_slot == SLOT_W'(ev.slot), "flag slot");

    // The monitor counts the event once its scan takes the flags
    if (ev.freeze) begin
      freeze_events++;
    end else if (ev.clear) begin
      clear_events++;
    end
    if (!ev.bank_on) masked_events++;

    // A read outstanding across a sweep request may return either count, so none is sent ahead
    // of the sweep
    reads_allowed = ev.sweep_at < 0;

    if (ev.release_delay < 0) begin
      // Read every mask through both ports while matching goes on
      for (int pattern = 0; pattern <= PATTERNS; pattern += ROADS_PER_CYCLE) begin
        if (pattern < PATTERNS) begin
          for (int port = 0; port < ROADS_PER_CYCLE; port++) begin
            mask_addr[port] <= INDEX_W'(pattern + ROADS_PER_CYCLE - 1 - port);
          end
        end
        step();
        if (pattern > 0) begin
          for (int port = 0; port < ROADS_PER_CYCLE; port++) begin
            int read = pattern - ROADS_PER_CYCLE + ROADS_PER_CYCLE - 1 - port;
            check(mask[port] == expected_masks[read], $sformatf(
                  "mask of pattern %0d is %b, expected %b", read, mask[port], expected_masks[read]
                  ));
          end
        end
        check(flag_full && flags == expected_flags, "flag buffer changed before the release");
      end
    end else begin
      while (now - copy_cycle < ev.release_delay) begin
        if (now == copy_cycle + ev.sweep_at) sweep_request();
        else if (now == copy_cycle + ev.reset_at) break;
        else begin
          step();
        end
        check(flag_full && flags == expected_flags, "flag buffer changed before the release");
      end
    end

    // Reset in mid-scan: the counts restart from zero
    if (ev.reset_at >= 0) begin
      apply_reset(ev.reset_cycles);
      return;
    end

    release_cycle = now;
    if (ev.freeze || release_cycle >= scan_last) late_releases++;
    else early_releases++;
    release_pulse <= 1'b1;
    step();
    release_pulse <= 1'b0;

    // The step checks the hold against the scan window and the sweep, cycle by cycle
    while (flag_full || copy_hold || now - 1 <= release_cycle) begin
      if (now == copy_cycle + ev.sweep_at) begin
        sweep_request();
      end else begin
        step();
      end
      check(flags == expected_flags, "flag buffer changed before the next copy");
      check(!flag_full || now - 1 <= release_cycle, "flag buffer still full after the release");
      if (now > release_cycle + 4 * ROWS + 20) begin
        check(1'b0, "flag buffer never free after the release");
        break;
      end
    end
    if (ev.sweep_at >= 0) sweep_finish();
  endtask

  task automatic apply_reset(input int cycles = 3);
    bit reads_were_allowed = reads_allowed;
    rst_n <= 1'b0;
    idle_inputs();
    reads_allowed = 1'b0;
    repeat (cycles) step();
    rst_n <= 1'b1;
    reads_allowed = reads_were_allowed;
    loaded = '0;
    seen = '0;
    for (int pattern = 0; pattern < PATTERNS; pattern++) counts[pattern] = 0;
    scan_first = -1;
    scan_last = -1;
    last_copy = -1;
    read_outstanding = 1'b0;
    forced_pattern = -1;
    reset_end = now;

    // Every row is swept before the first copy
    step();
    check(sweep_busy && copy_hold, "no sweep after reset");
    sweep_pulse = now - 2;
    sweep_finish();
  endtask

  // Reads every count and compares it with the model
  task automatic read_all_counts();
    for (int pattern = 0; pattern < PATTERNS; pattern++) begin
      while (read_outstanding || forced_pattern >= 0) begin
        step();
      end
      forced_pattern = pattern;
      step();
    end
    while (read_outstanding || forced_pattern >= 0) begin
      step();
    end
  endtask

  int bank_off_percent = 10;

  function automatic event_t random_event(input int index, input int majority_max,
                                          input int freeze_percent, input int clear_percent,
                                          input int sweep_percent);
    event_t ev;
    ev.slot = index % SLOTS;
    ev.gap = $urandom_range(1, 20);
    ev.majority_max = majority_max;
    ev.freeze = $urandom_range(99) < freeze_percent;
    ev.clear = $urandom_range(99) < clear_percent;
    ev.bank_on = $urandom_range(99) >= bank_off_percent;
    case ($urandom_range(
        5
    ))
      0: ev.release_delay = 0;
      1: ev.release_delay = $urandom_range(1, ROWS - 2);
      2: ev.release_delay = $urandom_range(ROWS - 2, ROWS + 2);
      3: ev.release_delay = $urandom_range(ROWS + 2, 3 * ROWS);
      default: ev.release_delay = $urandom_range(3 * ROWS);
    endcase
    ev.sweep_at = $urandom_range(99) < sweep_percent ? $urandom_range(1, ROWS) : -1;
    ev.reset_at = -1;
    ev.end_reset_at = -1;
    ev.reset_cycles = 3;
    ev.end_at = -1;
    if (ev.sweep_at >= ev.release_delay) ev.sweep_at = -1;
    return ev;
  endfunction

  // ==========================================================================
  // TESTS
  // ==========================================================================
  // Match, flags and masks, with reads of every mask before each release
  task automatic test_match();
    event_t ev;
    load_bank(90);
    write_pattern(0, 1'b1);
    write_pattern(2 * PATTERNS + 5, 1'b1);
    write_pattern(BANK_INDEX * PATTERNS + 7, 1'b1, TGT_MODULE_MAP);
    write_done();

    for (int event_index = 0; event_index < 60; event_index++) begin
      ev = random_event(event_index, 6, 0, 0, 0);
      ev.release_delay = -1;
      end_event(ev);
      if (event_index == 30) begin
        // Reset clears the loaded bits only, so nothing flags until patterns are loaded again
        apply_reset();
        ev.slot = 0;
        end_event(ev);
        for (int index = 0; index < PATTERNS; index += 2) begin
          write_pattern(BANK_INDEX * PATTERNS + index, 1'b1);
        end
        write_done();
      end
    end
    read_all_counts();
  endtask

  // Random events with freeze, clear, sweeps and readback during the scans
  task automatic test_count(input int events, input int majority_max, input int clear_percent);
    event_t ev;
    read_percent = 20;
    read_all_counts();
    load_bank(90);
    for (int event_index = 0; event_index < events; event_index++) begin
      ev = random_event(event_index, majority_max, 15, clear_percent, 15);

      // Each case at least once, whatever the seed
      if (event_index == events / 8) begin
        ev.freeze = 1'b0;
        ev.sweep_at = 2;
        ev.release_delay = ROWS + 2;
      end
      if (event_index == events / 4) ev.bank_on = 1'b0;
      if (event_index == events * 3 / 4) begin
        ev.freeze = 1'b0;
        ev.clear  = 1'b1;
      end
      end_event(ev);
      if (event_index % 20 == 10) read_all_counts();
      if (event_index == events / 2) begin
        // A sweep while no scan runs, with reads during it
        repeat ($urandom_range(1, 10)) step();
        read_percent = 60;
        sweep_request();
        sweep_finish();
        read_percent = 20;
      end
    end
    read_all_counts();

    check(freeze_events > 0 && clear_events > 0 && masked_events > 0, $sformatf(
          "events: %0d frozen, %0d clearing, %0d outside the mask",
          freeze_events,
          clear_events,
          masked_events
          ));
    check(early_releases > 0 && late_releases > 0, $sformatf(
          "releases: %0d before the scan's end, %0d after", early_releases, late_releases));
    check(reads_in_scan > 0 && reads_in_sweep > 0 && sweeps_in_scan > 0, $sformatf(
          "%0d reads during scans, %0d during sweeps, %0d sweeps during scans",
          reads_in_scan,
          reads_in_sweep,
          sweeps_in_scan
          ));
  endtask

  // Reset at a random row of a scan, then zero counts and exact counts again
  task automatic test_count_reset();
    event_t ev;
    read_percent = 20;
    load_bank(90);
    for (int round = 0; round < 4; round++) begin
      for (int event_index = 0; event_index < 6; event_index++) begin
        end_event(random_event(event_index, 3, 0, 0, 0));
      end
      ev = random_event(round, 3, 0, 0, 0);
      ev.release_delay = 3 * ROWS;
      ev.reset_at = $urandom_range(1, ROWS - 1);
      end_event(ev);
      read_all_counts();
      load_bank(90);
      for (int event_index = 0; event_index < 6; event_index++) begin
        end_event(random_event(event_index, 3, 10, 5, 0));
      end
      read_all_counts();
    end
    check(reads_in_scan > 0, "no read during a scan");
  endtask

  // Resets of one, two and three cycles in mid-traffic, taken with the end of an event on its
  // way to the copy or early in the scan, while superstrips keep arriving, with the gate monitor
  // on
  int reset_lengths[4];
  int resets_with_beats = 0;  // resets that discard what is in flight
  int resets_with_ends = 0;
  int resets_with_takes = 0;
  bit rst_n_before = 1'b0;

  always @(negedge clk) begin
    if (!rst_n && rst_n_before) begin
      if (u_dut.bcast_any_r || u_dut.copy_valid_r != '0) resets_with_beats++;
      if (u_dut.end_r.valid || u_dut.end_valid_r) resets_with_ends++;
      if (u_dut.u_count.scan_take) resets_with_takes++;
    end
    rst_n_before = rst_n;
  end

  task automatic test_reset_short(input int rounds);
    event_t ev;
    read_percent   = 20;
    gate_checks_on = 1'b1;
    load_bank(90);
    // The reset meets a scan take only by chance, so rounds go on until one has, up to four
    // times the count asked for
    for (
        int round = 0; round < rounds || (resets_with_takes == 0 && round < 4 * rounds); round++
    ) begin
      for (int event_index = 0; event_index < 3; event_index++) begin
        end_event(random_event(event_index, 3, 10, 5, 0));
      end
      ev = random_event(round, 3, 0, 0, 0);
      ev.reset_cycles = round % 3 + 1;
      if (round % 2 == 0) begin
        ev.end_reset_at = $urandom_range(3);
      end else begin
        ev.release_delay = 3 * ROWS;
        ev.reset_at = $urandom_range(1, 4);
      end
      reset_lengths[ev.reset_cycles]++;
      end_event(ev);
      read_all_counts();
      load_bank(90);
    end
    read_all_counts();
    check(reset_lengths[1] > 0 && reset_lengths[2] > 0 && reset_lengths[3] > 0, $sformatf(
          "resets of one, two and three cycles: %0d, %0d, %0d",
          reset_lengths[1],
          reset_lengths[2],
          reset_lengths[3]
          ));
    check(resets_with_beats > 0 && resets_with_ends > 0 && resets_with_takes > 0, $sformatf(
          "resets with beats %0d, ends %0d, scan takes %0d in flight",
          resets_with_beats,
          resets_with_ends,
          resets_with_takes
          ));
    $display("resets with beats %0d, ends %0d, scan takes %0d in flight", resets_with_beats,
             resets_with_ends, resets_with_takes);
  endtask

  // Early releases and short gaps, so that each copy comes while the scan before it runs, with
  // requests at the cycle a scan takes its flags and ahead of a take behind a scan
  task automatic test_count_overlap(input int events);
    event_t ev;
    read_percent = 10;
    reads_at_scan_edges = 1'b1;
    load_bank(90);
    for (int event_index = 0; event_index < events; event_index++) begin
      ev = random_event(event_index, 4, 20, 10, 8);
      ev.gap = $urandom_range(1, 3);
      ev.release_delay = $urandom_range(3) == 0 ? $urandom_range(ROWS) : $urandom_range(2);
      if (ev.sweep_at >= ev.release_delay) ev.sweep_at = -1;

      // A sweep while a scan is due behind the one under way, because the two events ahead are
      // released at once. Every count reads zero after the sweep.
      if (event_index % 10 == 3 || event_index % 10 == 4) begin
        ev.freeze = 1'b0;
        ev.release_delay = 0;
        ev.sweep_at = -1;
      end
      if (event_index % 10 == 5) begin
        ev.freeze = 1'b0;
        ev.gap = 1;
        ev.sweep_at = 1;
        ev.release_delay = ROWS;
      end
      end_event(ev);
      if (event_index % 10 == 5) begin
        zero_expected = 1'b1;
        read_all_counts();
        zero_expected = 1'b0;
      end
      if (event_index % 40 == 20) read_all_counts();
    end
    read_all_counts();

    check(freeze_events > 0 && clear_events > 0 && sweeps_with_scan_queued > 0, $sformatf(
          "events: %0d frozen, %0d clearing, %0d sweeps with a scan due behind another",
          freeze_events,
          clear_events,
          sweeps_with_scan_queued
          ));
    check(copies_in_scan > 0 && takes_back_to_back > 0 && takes_with_read > 0, $sformatf(
          "%0d copies during a scan, %0d takes right after a scan, %0d takes with a read waiting",
          copies_in_scan,
          takes_back_to_back,
          takes_with_read
          ));
    check(reads_with_due_flag > 0 && reads_with_due_clear > 0, $sformatf(
          "reads beside a take: %0d with the due flag, %0d with the due clear",
          reads_with_due_flag,
          reads_with_due_clear
          ));
    check(reads_at_take > 0 && reads_at_last_row > 0 && read_latency_max == READ_BOUND, $sformatf(
          "%0d reads at a take, %0d at a last row, longest answer %0d cycles",
          reads_at_take,
          reads_at_last_row,
          read_latency_max
          ));
  endtask

  // Copies closer together than a scan, some aimed at the cycle the scan before them ends, with
  // skipped events carrying clears over frozen ones
  task automatic test_count_skip(input int events);
    event_t ev;
    read_percent = 10;
    load_bank(90);
    for (int event_index = 0; event_index < events; event_index++) begin
      ev = random_event(event_index, 4, 20, 30, 0);
      ev.gap = $urandom_range(1, 3);
      ev.release_delay = $urandom_range(4) == 0 ? $urandom_range(ROWS) : $urandom_range(2);

      // End in the cycle that puts the copy one cycle ahead of the take or on it
      if (scan_due && in_scan(now) && now < scan_last - 2 && $urandom_range(2) == 0) begin
        ev.gap = 0;
        ev.end_at = scan_last - int'($urandom_range(1));
      end

      // A clear due behind a scan, then a frozen event that skips it, then one that is scanned
      unique case (event_index % 12)
        8: begin
          ev.freeze = 1'b0;
          ev.release_delay = 0;
        end
        9: begin
          ev.freeze = 1'b0;
          ev.clear = 1'b1;
          ev.gap = 1;
          ev.end_at = -1;
          ev.release_delay = 0;
        end
        10: begin
          ev.freeze = 1'b1;
          ev.gap = 1;
          ev.end_at = -1;
        end
        11: ev.freeze = 1'b0;
        default: ;
      endcase
      end_event(ev);
      if (event_index % 50 == 25) read_all_counts();
    end
    read_all_counts();

    check(skips > 0 && skips_with_clear > 0 && skips_beside_freeze > 0, $sformatf(
          "%0d skipped events, %0d with a clear, %0d beside a frozen copy",
          skips,
          skips_with_clear,
          skips_beside_freeze
          ));
    check(skips_one_cycle_early > 0 && takes_at_copy > 0, $sformatf(
          "%0d skips one cycle ahead of the take, %0d takes in the copy cycle",
          skips_one_cycle_early,
          takes_at_copy
          ));
    check(clears_carried_past_freeze > 0 && carried_clears_applied > 0, $sformatf(
          "%0d carried clears past a frozen event, %0d applied",
          clears_carried_past_freeze,
          carried_clears_applied
          ));
  endtask

  // One event per 144 cycles, each ending in the bank within 141 cycles of its opening (input
  // closed within 137 cycles), so that no event is skipped. The first three are event A, closed
  // at 130 cycles, event B, opened at 144 and copied at about 163, and an event opened at 288
  // that ends at once.
  localparam int EVENT_CYCLES = 144;
  localparam int END_DELAY_MAX = 141;

  task automatic test_count_rate(input int events);
    event_t ev;
    int opening;
    int first_copy;
    int first_opening;
    read_percent = 5;
    load_bank(90);
    repeat (10) step();
    opening = now;
    first_opening = now;
    first_copy = copies_seen;
    for (int event_index = 0; event_index < events; event_index++) begin
      ev = random_event(event_index, 4, 10, 10, 0);
      ev.gap = 0;
      ev.release_delay = $urandom_range(100);
      unique case (event_index)
        0: ev.end_at = opening + 133;
        1: ev.end_at = opening + 17;
        2: ev.end_at = opening + 4;
        default: begin
          if (event_index % 4 == 0) ev.end_at = opening + END_DELAY_MAX;
          else if (event_index % 4 == 1) ev.end_at = opening + 4;
          else ev.end_at = opening + int'($urandom_range(4, END_DELAY_MAX));
        end
      endcase
      if (event_index < 2) ev.freeze = 1'b0;
      end_event(ev);
      opening += EVENT_CYCLES;
    end
    read_all_counts();

    check(skips == 0, $sformatf(
          "%0d events skipped at one event per %0d cycles", skips, EVENT_CYCLES));
    if (take_of.exists(first_copy) && take_of.exists(first_copy + 1)) begin
      $display("event A taken %0d cycles after its opening, event B %0d cycles after its own",
               take_of[first_copy] - first_opening,
               take_of[first_copy+1] - first_opening - EVENT_CYCLES);
      check(take_of[first_copy+1] >= take_of[first_copy] + ROWS + 2,
            "event B taken before the scan of event A ended");
    end else begin
      check(1'b0, "event A or event B not scanned");
    end
  endtask

  // Single beats on one layer, one, two or three cycles apart, in events whose masks leave the
  // bank in, out and in again, every pattern group written, and the gate monitor on. The next
  // event's first beats go out around each end, and copies close together skip events, some of
  // them carrying a clear into an event outside the mask. With test mode, test mode toggles at
  // random cycles.
  bit test_mode_toggles = 1'b0;
  int spacings[4];

  always @(posedge clk) begin
    if (test_mode_toggles && $urandom_range(19) == 0) test_mode <= !test_mode;
  end

  task automatic schedule_beats(input int first, input int beats, input int spacing,
                                output int last);
    int layer = $urandom_range(LAYERS - 1);
    int cycle = first;
    for (int beat = 0; beat < beats; beat++) begin
      int pattern = $urandom_range(PATTERNS - 1);
      scheduled_layer[cycle] = layer;

      // Mostly a superstrip of a pattern, so that latches set
      scheduled_ss[cycle] = $urandom_range(3) != 0 ? words[pattern][layer][SS_W-1:0] :
          SS_W'($urandom_range(15));
      if (beat > 0) spacings[spacing]++;
      last = cycle;
      cycle += spacing;
    end
  endtask

  task automatic test_gate(input int events, input bit toggle_test_mode);
    event_t ev;
    bit bank_on[$];
    int first;
    int last;
    int end_cycle;
    read_percent = 10;
    bank_off_percent = 40;
    load_bank(90);
    gate_checks_on = 1'b1;
    beats_scheduled = 1'b1;
    test_mode_toggles = toggle_test_mode;

    // In, out, out, in, then at random
    for (int event_index = 0; event_index <= events; event_index++) begin
      if (event_index % 8 < 4) bank_on.push_back(event_index % 8 == 0 || event_index % 8 == 3);
      else bank_on.push_back($urandom_range(99) >= bank_off_percent);
    end

    schedule_beats(now + 2, $urandom_range(1, 6), $urandom_range(1, 3), last);
    beat_bank_on = bank_on[0];
    for (int event_index = 0; event_index < events; event_index++) begin
      ev = random_event(event_index, 2, 10, 20, 0);
      ev.bank_on = bank_on[event_index];
      ev.gap = 0;
      ev.release_delay = $urandom_range(7) == 0 ? -1 : $urandom_range(3);
      end_cycle = last + $urandom_range(1, 3);
      ev.end_at = end_cycle;

      // The next event's beats start in the end cycle or up to two cycles after it
      first = end_cycle + $urandom_range(2);
      schedule_beats(first, $urandom_range(1, 6), $urandom_range(1, 3), last);
      next_bank_on = int'(bank_on[event_index+1]);
      end_event(ev);
      if (last < now) schedule_beats(now + 1, $urandom_range(1, 6), $urandom_range(1, 3), last);

      // A pattern write into a random group between events
      if (event_index % 16 == 8) begin
        write_pattern(BANK_INDEX * PATTERNS + $urandom_range(PATTERNS - 1), 1'b1);
        table_write <= '0;
        step();
        if (last < now) schedule_beats(now + 1, $urandom_range(1, 6), $urandom_range(1, 3), last);
      end
      if (event_index % 50 == 25) begin
        read_all_counts();
        if (last < now) schedule_beats(now + 1, $urandom_range(1, 6), $urandom_range(1, 3), last);
      end
    end
    next_bank_on = -1;
    beats_scheduled = 1'b0;
    test_mode_toggles = 1'b0;
    test_mode <= 1'b0;
    read_all_counts();

    for (int group = 0; group < GROUPS; group++) begin
      check(toggle_test_mode || pattern_edges[group] > 0, $sformatf(
            "pattern gate of group %0d never opened for a write", group));
    end
    check(spacings[1] > 0 && spacings[2] > 0 && spacings[3] > 0, $sformatf(
          "beats %0d, %0d and %0d times one, two and three cycles apart",
          spacings[1],
          spacings[2],
          spacings[3]
          ));
    check(masked_events > 0 && mask_changes > 0 && flag_edges_outside_mask > 0, $sformatf(
          "%0d events outside the mask, %0d mask changes, %0d copies outside the mask",
          masked_events,
          mask_changes,
          flag_edges_outside_mask
          ));
    // Scans of eight rows end before the next copy, so at 64 patterns no event is skipped
    check(clears_outside_mask > 0 && (ROWS < 16 || carried_clears_outside_mask > 0), $sformatf(
          "%0d clears outside the mask, %0d of them carried from a skipped event",
          clears_outside_mask,
          carried_clears_outside_mask
          ));
    check(closed_copy_edges > 0 && closed_latch_edges > 0, $sformatf(
          "%0d edges with the copy gates closed, %0d with the latch gates closed",
          closed_copy_edges,
          closed_latch_edges
          ));
    check(!toggle_test_mode || open_in_test_mode > 0, "no gate opened by test mode alone");
    $display("%0d clears outside the mask, %0d carried, %0d mask changes", clears_outside_mask,
             carried_clears_outside_mask, mask_changes);
    $display("%0d edges with the copy gates closed, %0d with the latch gates closed, %0d %s",
             closed_copy_edges, closed_latch_edges, open_in_test_mode, "opened by test mode alone");
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    string test;
    int power_up_cycles;
    test = "match";
    power_up_cycles = 3;
    void'($value$plusargs("TEST=%s", test));
    void'($value$plusargs("RESET_CYCLES=%d", power_up_cycles));
    mask_addr = '0;
    words = '0;
    apply_reset(power_up_cycles);

    case (test)
      "match": test_match();
      "count": test_count(120, 4, 5);
      "count_saturate": begin
        test_count(80, 1, 2);
        check(saturations > 0, "no count saturated");
      end
      "count_reset": test_count_reset();
      "reset_short": test_reset_short(24);
      "count_overlap": test_count_overlap(300);
      "count_skip": test_count_skip(300);
      "count_rate": test_count_rate(40);
      "gate": test_gate(400, 1'b0);
      "gate_test_mode": test_gate(400, 1'b1);
      default: check(1'b0, $sformatf("unknown test %s", test));
    endcase

    $display("%0d frozen, %0d clearing, %0d masked events, %0d sweeps, %0d saturating flags",
             freeze_events, clear_events, masked_events, sweeps, saturations);
    $display("%0d reads during scans, longest answer %0d cycles of %0d", reads_in_scan,
             read_latency_max, READ_BOUND);
    $display("%0d copies during scans, %0d scans back to back, %0d with a read waiting",
             copies_in_scan, takes_back_to_back, takes_with_read);
    $display(
        "%0d reads at a take, %0d at a last row, %0d sweeps with a scan due, %0d behind a scan",
        reads_at_take, reads_at_last_row, sweeps_with_scan_due, sweeps_with_scan_queued);
    $display("%0d reads beside a take with the due flag, %0d with the due clear",
             reads_with_due_flag, reads_with_due_clear);
    $display("%0d skipped events, %0d with a clear, %0d beside a frozen copy, %0d takes at a copy",
             skips, skips_with_clear, skips_beside_freeze, takes_at_copy);
    check(pulses_owed == 0, $sformatf("%0d not-scanned pulses missing at the end", pulses_owed));
    if (errors == 0 && checks > 0) begin
      $display("%0d checks", checks);
      $display("TEST PASSED");
    end else begin
      $error("%0d errors in %0d checks", errors, checks);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
