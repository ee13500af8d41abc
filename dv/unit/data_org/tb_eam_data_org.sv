// Unit testbench of the data organizer against a list and broadcast model.
`timescale 1ns / 1ps

module tb_eam_data_org;
  import eam_pkg::*;

  localparam int LANES = 4;
  localparam int ROWS = SUPERSTRIPS / SS_PER_ROW;
  localparam int STUB_LIMIT = BROADCAST_DEPTH - SLOTS;
  localparam int END_GAP = BANK_LATENCY + 1;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int COORD_W = $bits(coord_t);
  localparam int RNG_STREAMS = LAYERS + 2;
  localparam int RNG_OPENER = LAYERS;
  localparam int RNG_MISC = LAYERS + 1;

  typedef enum int {
    GEN_HAZARD,
    GEN_RANDOM,
    GEN_OVERFLOW_LEAD,
    GEN_OVERFLOW_FILL,
    GEN_ABORT_SLOW,
    GEN_LATE_JOIN,
    GEN_JOIN_AFTER_FINISH
  } gen_e;

  // Where a layer's end of an event goes
  typedef enum int {
    END_ALONE,
    END_ON_STUB,  // the last stub carries it
    END_ON_START  // the layer's next START carries it
  } end_place_e;

  localparam int LATE_LAYER = 5;
  localparam int LATE_AHEAD = 3;  // events the late layer lets open before it joins
  localparam int FINISHED_EVENTS = 2;  // events finished by an abort before the late layer joins
  localparam int FINISHED_JOIN_GAP = 300;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  ss_token_t [LAYERS-1:0] token;
  snapshot_t [SLOTS-1:0] snapshot;
  slot_status_t [SLOTS-1:0] slot_status;
  logic [SLOTS-1:0] slot_busy;
  logic [SLOTS-1:0] input_closed;
  logic [SLOTS-1:0][LAYERS-1:0] joined;
  logic [SLOTS-1:0] abort;
  bcast_t [LAYERS-1:0] bcast;
  match_end_t match_end;
  logic flags_full = 1'b0;
  head_read_t [LAYERS-1:0][1:0] head_read;
  head_row_t [LAYERS-1:0][1:0] head_row;
  stub_read_t [LAYERS-1:0][LANES-1:0] stub_read;
  stub_entry_t [LAYERS-1:0][LANES-1:0] stub;
  stage_report_t [LAYERS-1:0] report;
  layer_strobes_t [LAYERS-1:0] strobe;
  logic [15:0] hwm_fifo;

  always #1 clk = ~clk;

  eam_data_org #(
      .LANES(LANES)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_token(token),
      .i_snapshot(snapshot),
      .i_slot_status(slot_status),
      .i_slot_busy(slot_busy),
      .i_input_closed(input_closed),
      .i_joined(joined),
      .i_abort(abort),
      .o_bcast(bcast),
      .o_match_end(match_end),
      .i_flags_full(flags_full),
      .i_head_read(head_read),
      .o_head_row(head_row),
      .i_stub_read(stub_read),
      .o_stub(stub),
      .o_report(report),
      .o_strobe(strobe),
      .o_hwm_fifo(hwm_fifo)
  );

  // ==========================================================================
  // DRIVEN STATE
  // ==========================================================================
  ss_token_t token_drive[LAYERS];
  bit joined_drive[SLOTS][LAYERS];
  bit busy_drive[SLOTS];
  bit closed_drive[SLOTS];
  bit abort_drive[SLOTS];
  head_read_t head_read_drive[2];
  stub_read_t stub_read_drive[LANES];

  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      token[layer] = token_drive[layer];
      for (int port = 0; port < 2; port++) begin
        head_read[layer][port] = head_read_drive[port];
      end
      for (int lane = 0; lane < LANES; lane++) begin
        stub_read[layer][lane] = stub_read_drive[lane];
      end
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_busy[slot] = busy_drive[slot];
      input_closed[slot] = closed_drive[slot];
      abort[slot] = abort_drive[slot];
      for (int layer = 0; layer < LAYERS; layer++) begin
        joined[slot][layer] = joined_drive[slot][layer];
      end
    end
  end

  // ==========================================================================
  // RANDOM NUMBERS
  // ==========================================================================
  // One xorshift stream per process keeps stimulus independent of scheduling
  int unsigned rng_state[RNG_STREAMS];

  function automatic int unsigned next_random(int stream);
    int unsigned x = rng_state[stream];
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    rng_state[stream] = x;
    return x;
  endfunction

  function automatic int pick(int stream, int low, int high);
    return low + int'(next_random(stream) % int'(high - low + 1));
  endfunction

  function automatic bit chance(int stream, int percent);
    return int'(next_random(stream) % 100) < percent;
  endfunction

  // ==========================================================================
  // EVENTS, ONE PER SLOT
  // ==========================================================================
  int event_of_slot[SLOTS];
  bit [LAYERS-1:0] ev_join[SLOTS];
  bit [LAYERS-1:0] ev_dead[SLOTS];
  bit [LAYERS-1:0] ev_invalid[SLOTS];
  bit ev_abort_prefix[SLOTS];  // broadcast may stop early
  int stub_ss[SLOTS][LAYERS][$];
  int stub_coord[SLOTS][LAYERS][$];
  int stub_gap[SLOTS][LAYERS][$];
  int start_gap[SLOTS][LAYERS];
  int join_lead[SLOTS][LAYERS];  // cycles from the join to the START token
  bit start_sent[SLOTS][LAYERS];
  int end_gap[SLOTS][LAYERS];
  end_place_e end_place[SLOTS][LAYERS];
  int late_ahead;  // events the late layer waits for, zero for none
  int overflow_after[SLOTS][LAYERS];  // stored stubs pushed before an overflow

  // Model
  int exp_count[SLOTS][LAYERS][SUPERSTRIPS];
  int exp_head[SLOTS][LAYERS][SUPERSTRIPS];
  int exp_stored[SLOTS][LAYERS];
  int exp_coord[SLOTS][LAYERS][MAX_STUBS];
  int exp_next[SLOTS][LAYERS][MAX_STUBS];
  int exp_bcast[SLOTS][LAYERS][$];
  int exp_capped[SLOTS][LAYERS];
  bit [LAYERS-1:0] exp_overflow[SLOTS];

  // Run control
  int events_opened;
  int events_checked;
  int phase_events;
  int phase_base;
  int slot_base;
  bit slot_free[SLOTS];
  int layer_progress[LAYERS];
  int ends_sent[SLOTS];
  int match_order[$];
  int readback_queue[$];
  bit hold_full;
  bit abandon;
  bit quick_start;
  int fill_running[LAYERS];

  // Results
  int checks;
  int errors;
  longint cycle;
  int strobe_capped[LAYERS];
  int strobe_overflow[LAYERS];
  int exp_strobe_capped[LAYERS];
  int exp_strobe_overflow[LAYERS];
  bit [STATUS_W-1:0] report_status[SLOTS];
  bit [LAYERS-1:0] report_invalid[SLOTS];
  int hwm_peak;
  int match_ends;
  int ends_on_stub;
  int ends_on_start;

  function automatic bit same_list(int observed_list[$], int expected_list[$], bit prefix);
    if (prefix ? observed_list.size() > expected_list.size()
        : observed_list.size() != expected_list.size()) begin
      return 1'b0;
    end
    for (int k = 0; k < observed_list.size(); k++) begin
      if (observed_list[k] != expected_list[k]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit any_capped(int slot);
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (exp_capped[slot][layer] != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // ==========================================================================
  // STIMULUS
  // ==========================================================================
  function automatic int draw_gap(int stream);
    int roll = pick(stream, 0, 99);
    if (roll < 55) return 0;
    if (roll < 90) return pick(stream, 1, 4);
    return pick(stream, 5, 20);
  endfunction

  function automatic void add_stub(int slot, int layer, int ss, int gap);
    stub_ss[slot][layer].push_back(ss);
    stub_coord[slot][layer].push_back(int'(next_random(RNG_OPENER) & ((1 << COORD_W) - 1)));
    stub_gap[slot][layer].push_back(gap);
  endfunction

  function automatic void generate_event(int slot, int number, gen_e mode);
    int joiners;
    for (int layer = 0; layer < LAYERS; layer++) begin
      stub_ss[slot][layer].delete();
      stub_coord[slot][layer].delete();
      stub_gap[slot][layer].delete();
      start_gap[slot][layer] = pick(RNG_OPENER, 0, 6);
      join_lead[slot][layer] = pick(RNG_OPENER, 1, 6);
      start_sent[slot][layer] = 1'b0;
      end_gap[slot][layer] = pick(RNG_OPENER, 0, 3);
      end_place[slot][layer] = END_ALONE;
      overflow_after[slot][layer] = -1;
    end
    ev_dead[slot] = '0;
    ev_join[slot] = '1;
    ev_invalid[slot] = '0;
    ev_abort_prefix[slot] = 1'b0;

    case (mode)
      GEN_HAZARD: begin
        // Layer 0: the four superstrips of one row back to back, then reversed
        for (int rep = 0; rep < 3; rep++) begin
          for (int k = 0; k < SS_PER_ROW; k++) add_stub(slot, 0, 400 + k, 0);
          for (int k = SS_PER_ROW - 1; k >= 0; k--) add_stub(slot, 0, 400 + k, 0);
        end
        // Layer 1: one superstrip at distances 1 to 5 cycles
        for (int gap = 0; gap <= 4; gap++) begin
          add_stub(slot, 1, 77, gap);
        end
        for (int gap = 4; gap >= 0; gap--) begin
          add_stub(slot, 1, 78, gap);
          add_stub(slot, 1, 77, gap);
        end
        // Layer 2: two neighbours of one row alternating at each distance
        for (int gap = 0; gap <= 4; gap++) begin
          add_stub(slot, 2, 512, gap);
          add_stub(slot, 2, 513, gap);
          add_stub(slot, 2, 515, gap);
        end
        // Layer 3: cap of one superstrip, with a neighbour in the same row
        for (int k = 0; k < 11; k++) begin
          add_stub(slot, 3, 5, k % 3);
          if (k % 2 == 0) add_stub(slot, 3, 6, 0);
        end
        for (int k = 0; k < 9; k++) add_stub(slot, 3, 6, 0);
        // Layer 4: a row at the top of the range and one at the bottom
        for (int k = 0; k < 20; k++) begin
          add_stub(slot, 4, k % 2 == 0 ? 1023 - (k % 4) : k % 4, k % 5);
        end
        // Layer 5 never joins
        ev_join[slot][5] = 1'b0;
        ev_invalid[slot][5] = 1'b1;
        // Every last stub ends its event, layer 3's past the cap of its superstrip
        for (int layer = 0; layer < 5; layer++) end_place[slot][layer] = END_ON_STUB;
      end

      GEN_RANDOM: begin
        for (int layer = 0; layer < LAYERS; layer++) begin
          if (chance(RNG_OPENER, 8)) begin
            ev_dead[slot][layer] = 1'b1;
            ev_join[slot][layer] = 1'b0;
          end else if (chance(RNG_OPENER, 10)) begin
            ev_join[slot][layer] = 1'b0;
            ev_invalid[slot][layer] = 1'b1;  // skipped
          end else if (chance(RNG_OPENER, 10)) begin
            ev_invalid[slot][layer] = 1'b1;  // bad trailer
          end
        end
        if (ev_join[slot] == '0) begin
          ev_join[slot][0] = 1'b1;
          ev_dead[slot][0] = 1'b0;
          ev_invalid[slot][0] = 1'b0;
        end
        for (int layer = 0; layer < LAYERS; layer++) begin
          int stubs;
          int base;
          int width;
          if (!ev_join[slot][layer]) continue;
          stubs = chance(RNG_OPENER, 20) ? MAX_STUBS : pick(RNG_OPENER, 0, 60);
          base  = pick(RNG_OPENER, 0, SUPERSTRIPS - 1);
          width = chance(RNG_OPENER, 50) ? pick(RNG_OPENER, 1, 12) : pick(RNG_OPENER, 16, 200);
          for (int k = 0; k < stubs; k++) begin
            add_stub(slot, layer, (base + pick(RNG_OPENER, 0, width - 1)) % SUPERSTRIPS, draw_gap(
                     RNG_OPENER));
          end
          if (stubs > 0) begin
            end_place[slot][layer] = end_place_e'(pick(RNG_OPENER, 0, 2));
          end else begin
            end_place[slot][layer] = chance(RNG_OPENER, 50) ? END_ON_START : END_ALONE;
          end
        end
      end

      GEN_LATE_JOIN: begin
        // The late layer joins open events back to back, each with up to two stubs and its
        // end on the next START. The other layers send short events.
        for (int layer = 0; layer < LAYERS; layer++) begin
          int stubs = layer == LATE_LAYER ? pick(RNG_OPENER, 0, 2) : pick(RNG_OPENER, 0, 6);
          for (int k = 0; k < stubs; k++) begin
            add_stub(slot, layer, pick(RNG_OPENER, 0, SUPERSTRIPS - 1), 0);
          end
          if (layer == LATE_LAYER) begin
            start_gap[slot][layer] = 0;
            join_lead[slot][layer] = 1;
            end_place[slot][layer] = END_ON_START;
          end else begin
            end_place[slot][layer] = stubs > 0 && chance(RNG_OPENER, 50) ? END_ON_STUB : END_ALONE;
          end
        end
      end

      GEN_JOIN_AFTER_FINISH: begin
        // Short events on every layer. In the first events of the phase the late layer joins
        // long after the others, once an abort has finished the slot, and its end rides on
        // its next START.
        for (int layer = 0; layer < LAYERS; layer++) begin
          int stubs = pick(RNG_OPENER, 1, 4);
          for (int k = 0; k < stubs; k++) begin
            add_stub(slot, layer, pick(RNG_OPENER, 0, SUPERSTRIPS - 1), 0);
          end
          end_place[slot][layer] = chance(RNG_OPENER, 50) ? END_ON_STUB : END_ALONE;
        end
        if (number < phase_base + FINISHED_EVENTS) begin
          if (number == phase_base) start_gap[slot][LATE_LAYER] = FINISHED_JOIN_GAP;
          end_place[slot][LATE_LAYER]  = END_ON_START;
          ev_invalid[slot][LATE_LAYER] = 1'b1;
        end
      end

      GEN_OVERFLOW_LEAD: begin
        for (int layer = 0; layer < LAYERS; layer++) begin
          for (int k = 0; k < 10; k++) add_stub(slot, layer, 100 + k, 0);
          end_gap[slot][layer] = 0;
        end
      end

      GEN_OVERFLOW_FILL: begin
        for (int layer = 0; layer < LAYERS; layer++) begin
          int stubs = layer == 0 ? MAX_STUBS : 5;
          for (int k = 0; k < stubs; k++)
          add_stub(slot, layer, (number * 37 + k * 5) % SUPERSTRIPS, 0);
          start_gap[slot][layer] = 40;
        end
      end

      default: begin  // GEN_ABORT_SLOW
        for (int layer = 0; layer < LAYERS; layer++) begin
          for (int k = 0; k < 30; k++) begin
            add_stub(slot, layer, (number * 11 + k) % SUPERSTRIPS, layer == 5 ? 12 : 1);
          end
          if (layer == 5) join_lead[slot][layer] = 80;
        end
      end
    endcase

    joiners = 0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      joiners += int'(ev_join[slot][layer]);
    end
    if (joiners == 0) $fatal(1, "event without a layer");
  endfunction

  // Overflow point of each layer, with the FIFO not drained during the fill
  function automatic void plan_overflow(int slot);
    for (int layer = 0; layer < LAYERS; layer++) begin
      int stored = 0;
      int count[SUPERSTRIPS];
      for (int k = 0; k < SUPERSTRIPS; k++) count[k] = 0;
      for (int k = 0; k < stub_ss[slot][layer].size(); k++) begin
        if (count[stub_ss[slot][layer][k]] < SS_CAP) begin
          count[stub_ss[slot][layer][k]]++;
          stored++;
        end
      end
      if (stored > STUB_LIMIT - fill_running[layer]) begin
        overflow_after[slot][layer] = STUB_LIMIT - fill_running[layer];
        fill_running[layer] = STUB_LIMIT;
      end else begin
        fill_running[layer] += stored;
      end
    end
  endfunction

  // ==========================================================================
  // LIST MODEL
  // ==========================================================================
  // Newest stub at the head, the ninth and later stubs of a superstrip dropped
  function automatic void build_model(int slot);
    exp_overflow[slot] = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      int stored = 0;
      for (int ss = 0; ss < SUPERSTRIPS; ss++) begin
        exp_count[slot][layer][ss] = 0;
        exp_head[slot][layer][ss]  = -1;
      end
      exp_capped[slot][layer] = 0;
      exp_bcast[slot][layer].delete();
      for (int k = 0; k < stub_ss[slot][layer].size(); k++) begin
        int ss = stub_ss[slot][layer][k];
        if (exp_count[slot][layer][ss] == SS_CAP) begin
          exp_capped[slot][layer]++;
        end else begin
          exp_coord[slot][layer][stored] = stub_coord[slot][layer][k];
          exp_next[slot][layer][stored] = exp_head[slot][layer][ss];
          exp_head[slot][layer][ss] = stored;
          exp_count[slot][layer][ss]++;
          if (overflow_after[slot][layer] < 0 || stored < overflow_after[slot][layer]) begin
            exp_bcast[slot][layer].push_back(ss);
          end else begin
            exp_overflow[slot][layer] = 1'b1;
          end
          stored++;
        end
      end
      exp_stored[slot][layer] = stored;
      exp_strobe_capped[layer] += exp_capped[slot][layer];
      exp_strobe_overflow[layer] += int'(exp_overflow[slot][layer]);
    end
  endfunction

  // ==========================================================================
  // EVENT OPENER AND LAYER DRIVERS
  // ==========================================================================
  task automatic open_events(gen_e mode, int count, int max_spacing);
    for (int number = 0; number < count; number++) begin
      int   slot = (slot_base + number) % SLOTS;
      gen_e this_mode = mode;
      wait (slot_free[slot]);
      if (mode == GEN_OVERFLOW_LEAD && number > 0) this_mode = GEN_OVERFLOW_FILL;
      generate_event(slot, phase_base + number, this_mode);
      if (quick_start && number == 0) begin
        ev_join[slot][0] = 1'b1;
        ev_dead[slot][0] = 1'b0;
        ev_invalid[slot][0] = 1'b0;
        start_gap[slot][0] = 0;
      end
      if (this_mode == GEN_OVERFLOW_FILL) plan_overflow(slot);
      build_model(slot);
      slot_free[slot] = 1'b0;
      event_of_slot[slot] = phase_base + number;
      ends_sent[slot] = 0;
      report_status[slot] = '0;
      report_invalid[slot] = '0;
      for (int layer = 0; layer < LAYERS; layer++) joined_drive[slot][layer] <= 1'b0;
      busy_drive[slot] <= 1'b1;
      closed_drive[slot] <= 1'b0;
      snapshot[slot] <= '{
          majority: 3'(pick(RNG_OPENER, 0, 6)),
          dead_layers: ev_dead[slot],
          bank_enable: 16'(next_random(RNG_OPENER)),
          chi2_cut: RESET_CHI2_CUT,
          chi2_cut_5p: RESET_CHI2_CUT_5P,
          dup_threshold: RESET_DUP_THRESHOLD,
          out_latency: RESET_OUT_LATENCY,
          input_deadline: RESET_INPUT_DEADLINE,
          enc_deadline: RESET_ENC_DEADLINE,
          comb_deadline: RESET_COMB_DEADLINE,
          dup_deadline: RESET_DUP_DEADLINE,
          count_freeze: 1'(next_random(RNG_OPENER)),
          count_clear: 1'(next_random(RNG_OPENER)),
          filter_enable: 1'b0
      };
      slot_status[slot] <= '{
          event_id: 16'(phase_base + number),
          status: '0,
          invalid_layers: ev_invalid[slot],
          roads: '0,
          combs: '0
      };
      match_order.push_back(slot);
      @(posedge clk);
      events_opened++;
      repeat (pick(RNG_OPENER, 0, max_spacing)) @(posedge clk);
    end
  endtask

  task automatic send_token(int layer, token_e kind, int slot, int ss, int coord, bit ends = 0);
    token_drive[layer] <= '{
        valid: 1'b1,
        kind: kind,
        ends: ends,
        slot: SLOT_W'(slot),
        ss: SS_W'(ss),
        coord: coord_t'(coord)
    };
    @(posedge clk);
    token_drive[layer].valid <= 1'b0;
  endtask

  // The input closes as the last end of the event enters, before it reaches the FIFO
  function automatic void end_entered(int slot);
    ends_sent[slot]++;
    if (ends_sent[slot] == $countones(ev_join[slot])) closed_drive[slot] <= 1'b1;
  endfunction

  task automatic drive_layer(int layer, int count);
    int owed = -1;  // slot whose end waits for the layer's next START
    if (quick_start && layer == 0) begin
      // START in the first cycle after reset
      wait (events_opened > 0);
      wait (rst_n);
    end else begin
      repeat (pick(layer, 0, 40)) @(posedge clk);
    end
    for (int number = 0; number < count; number++) begin
      int slot = (slot_base + number) % SLOTS;
      int last;
      wait (events_opened > number || abandon);
      if (layer == LATE_LAYER && late_ahead > 0) begin
        wait (events_opened > (number + late_ahead < count ? number + late_ahead : count - 1)
              || abandon);
      end
      if (abandon) break;
      if (ev_join[slot][layer]) begin
        repeat (start_gap[slot][layer]) @(posedge clk);
        // The event manager knows of the join before the START token arrives
        joined_drive[slot][layer] <= 1'b1;
        repeat (join_lead[slot][layer]) @(posedge clk);
        start_sent[slot][layer] = 1'b1;
        if (owed >= 0) begin
          end_entered(owed);
          ends_on_start++;
        end
        send_token(layer, TOKEN_START, slot, 0, 0, owed >= 0);
        owed = -1;
        last = stub_ss[slot][layer].size() - 1;
        for (int k = 0; k <= last && !abandon; k++) begin
          bit ends = k == last && end_place[slot][layer] == END_ON_STUB;
          repeat (stub_gap[slot][layer][k]) @(posedge clk);
          if (ends) begin
            end_entered(slot);
            ends_on_stub++;
          end
          send_token(layer, TOKEN_STUB, slot, stub_ss[slot][layer][k], stub_coord[slot][layer][k],
                     ends);
        end
        if (abandon) break;
        if (end_place[slot][layer] == END_ON_START && number < count - 1) begin
          owed = slot;
        end else if (end_place[slot][layer] != END_ON_STUB || last < 0) begin
          repeat (end_gap[slot][layer]) @(posedge clk);
          end_entered(slot);
          send_token(layer, TOKEN_END, slot, 0, 0);
        end
      end else if (owed >= 0) begin
        end_entered(owed);
        send_token(layer, TOKEN_END, owed, 0, 0);
        owed = -1;
      end
      layer_progress[layer] = number + 1;
    end
    if (owed >= 0 && !abandon) begin
      end_entered(owed);
      send_token(layer, TOKEN_END, owed, 0, 0);
    end
  endtask

  task automatic run_phase(gen_e mode, int count, int max_spacing);
    phase_events   = count;
    events_opened  = 0;
    events_checked = 0;
    for (int layer = 0; layer < LAYERS; layer++) layer_progress[layer] = 0;
    fork
      open_events(mode, count, max_spacing);
      drive_layer(0, count);
      drive_layer(1, count);
      drive_layer(2, count);
      drive_layer(3, count);
      drive_layer(4, count);
      drive_layer(5, count);
    join_none
  endtask

  task automatic finish_phase(int count);
    wait (events_checked == count);
    wait fork;
    phase_base += count;
    slot_base = (slot_base + count) % SLOTS;
    repeat (10) @(posedge clk);
  endtask

  function automatic bit layers_done(int count);
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (layer_progress[layer] != count) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // BANK MODEL
  // ==========================================================================
  // The flag buffer fills BANK_LATENCY + 1 cycles after a match end and stays
  // full until the encoder releases it.
  int full_at = -1;
  int release_at = -1;
  int last_end_cycle = -100;
  bit flags_full_seen;

  task automatic bank_model();
    if (hold_full || cycle == longint'(full_at)) begin
      flags_full <= 1'b1;
    end else if (cycle >= longint'(release_at) && cycle > longint'(full_at)) begin
      flags_full <= 1'b0;
    end
  endtask

  // ==========================================================================
  // MONITORS
  // ==========================================================================
  int observed[LAYERS][$];
  head_read_t head_request[2][2];
  stub_read_t stub_request[2][LANES];

  always @(posedge clk) begin
    cycle++;
    bank_model();
    if (!rst_n) begin
      for (int layer = 0; layer < LAYERS; layer++) observed[layer].delete();
      full_at = -1;
      release_at = -1;
      last_end_cycle = -100;
    end else begin
      // Match end and broadcast order
      if (match_end.valid) begin
        int slot;
        match_ends++;
        check(int'(cycle) - last_end_cycle > END_GAP, $sformatf(
              "match end %0d cycles after the last one", int'(cycle) - last_end_cycle));
        check(!flags_full_seen, "match end decided while the flag buffer was full");
        last_end_cycle = int'(cycle);
        full_at = int'(cycle) + END_GAP - 1;
        release_at = full_at + pick(RNG_MISC, 1, 24);
        if (match_order.size() == 0) begin
          check(1'b0, $sformatf("match end for slot %0d without an event", match_end.slot));
        end else begin
          slot = match_order.pop_front();
          check(match_end.slot == SLOT_W'(slot), $sformatf(
                "match end for slot %0d, expected %0d", match_end.slot, slot));
          check(match_end.enabled == (~ev_dead[slot] & ~ev_invalid[slot] & ~exp_overflow[slot]),
                $sformatf(
                "slot %0d enabled %b, expected %b",
                slot,
                match_end.enabled,
                ~ev_dead[slot] & ~ev_invalid[slot] & ~exp_overflow[slot]
                ));
          check(
              match_end.majority == snapshot[slot].majority && match_end.bank_enable
                == snapshot[slot].bank_enable,
              $sformatf("slot %0d threshold or banks", slot));
          check(
              match_end.count_freeze == snapshot[slot].count_freeze && match_end.count_clear
                == snapshot[slot].count_clear,
              $sformatf("slot %0d usage settings", slot));
          for (int layer = 0; layer < LAYERS; layer++) begin
            check(same_list(observed[layer], exp_bcast[slot][layer], ev_abort_prefix[slot]),
                  $sformatf(
                  "slot %0d layer %0d broadcast %p, expected %p",
                  slot,
                  layer,
                  observed[layer],
                  exp_bcast[slot][layer]
                  ));
            observed[layer].delete();
          end
          check(report_status[slot][ST_SS_CAP] == any_capped(slot), $sformatf(
                "slot %0d superstrip-cap status", slot));
          check(report_status[slot][ST_FIFO_OVERFLOW] == (exp_overflow[slot] != '0), $sformatf(
                "slot %0d overflow status", slot));
          check(report_invalid[slot] == exp_overflow[slot], $sformatf(
                "slot %0d reported invalid %b, expected %b",
                slot,
                report_invalid[slot],
                exp_overflow[slot]
                ));
          readback_queue.push_back(slot);
        end
      end
      for (int layer = 0; layer < LAYERS; layer++) begin
        if (bcast[layer].valid) begin
          observed[layer].push_back(int'(bcast[layer].ss));
          if (match_order.size() > 0) begin
            check(bcast[layer].bank_enable == snapshot[match_order[0]].bank_enable, $sformatf(
                  "slot %0d layer %0d beat with banks %h, expected %h",
                  match_order[0],
                  layer,
                  bcast[layer].bank_enable,
                  snapshot[match_order[0]].bank_enable
                  ));
          end
        end
      end
      flags_full_seen = flags_full;

      // Reports and strobes
      for (int layer = 0; layer < LAYERS; layer++) begin
        if (report[layer].valid) begin
          report_status[report[layer].slot] |= report[layer].status;
          report_invalid[report[layer].slot] |= report[layer].invalid;
          check(report[layer].invalid == (LAYERS'(report[layer].status[ST_FIFO_OVERFLOW]) << layer),
                $sformatf("layer %0d report invalid %b", layer, report[layer].invalid));
          check(report[layer].count == '0, "report count is unused");
        end
        strobe_capped[layer] += int'(strobe[layer][CLS_DROP_SS_CAP]);
        strobe_overflow[layer] += int'(strobe[layer][CLS_FIFO_OVERFLOW]);
        check(
            (strobe[layer] & ~(layer_strobes_t'(1) << CLS_DROP_SS_CAP)
               & ~(layer_strobes_t'(1) << CLS_FIFO_OVERFLOW)) == '0,
            "unexpected strobe class");
      end
      if (int'(hwm_fifo) > hwm_peak) hwm_peak = int'(hwm_fifo);

      // Comb reads, data two cycles after the request
      for (int port = 0; port < 2; port++) begin
        automatic head_read_t request = head_request[1][port];
        if (request.valid) begin
          for (int layer = 0; layer < LAYERS; layer++) begin
            for (int k = 0; k < SS_PER_ROW; k++) begin
              automatic int ss = int'(request.row) * SS_PER_ROW + k;
              automatic int slot = int'(request.slot);
              automatic head_entry_t entry = head_row[layer][port][k];
              automatic bit ok = int'(entry.count) == exp_count[slot][layer][ss];
              if (ok && entry.count != '0) ok = int'(entry.head) == exp_head[slot][layer][ss];
              check(ok, $sformatf(
                    "slot %0d layer %0d superstrip %0d: head %0d count %0d, expected %0d %0d",
                    slot,
                    layer,
                    ss,
                    entry.head,
                    entry.count,
                    exp_head[slot][layer][ss],
                    exp_count[slot][layer][ss]
                    ));
            end
          end
        end
        head_request[1][port] = head_request[0][port];
        head_request[0][port] = head_read_drive[port];
      end
      for (int lane = 0; lane < LANES; lane++) begin
        automatic stub_read_t request = stub_request[STUB_READ_LATENCY-1][lane];
        if (request.valid) begin
          for (int layer = 0; layer < LAYERS; layer++) begin
            automatic int slot = int'(request.slot);
            automatic int index = int'(request.index);
            if (index < exp_stored[slot][layer]) begin
              automatic stub_entry_t entry = stub[layer][lane];
              automatic int next = exp_next[slot][layer][index];
              check(
                  int'(entry.coord) == exp_coord[slot][layer][index] &&
                    entry.has_next == (next >= 0) && (next < 0 || int'(entry.next) == next),
                  $sformatf(
                  "slot %0d layer %0d stub %0d: %p, expected coord %0h next %0d",
                  slot,
                  layer,
                  index,
                  entry,
                  exp_coord[slot][layer][index],
                  next
                  ));
            end
          end
        end
        stub_request[1][lane] = stub_request[0][lane];
        stub_request[0][lane] = stub_read_drive[lane];
      end
    end
  end

  // ==========================================================================
  // READBACK THROUGH THE COMB PORTS
  // ==========================================================================
  // Each finished slot is read back in full while later events are written
  initial begin
    for (int port = 0; port < 2; port++) head_read_drive[port] = '0;
    for (int lane = 0; lane < LANES; lane++) stub_read_drive[lane] = '0;
    forever begin
      int slot;
      while (readback_queue.size() == 0) @(posedge clk);
      slot = readback_queue[0];
      // An aborted event may still be written by a slow layer
      wait (ends_sent[slot] == $countones(ev_join[slot]));
      repeat (8) @(posedge clk);
      // The slot is free for the DUT from here, with a gap before the next opening
      busy_drive[slot] <= 1'b0;
      for (int step = 0; step < ROWS / 2; step++) begin
        for (int port = 0; port < 2; port++) begin
          head_read_drive[port] <= '{
              valid: 1'b1,
              slot: SLOT_W'(slot),
              row: SS_ROW_W'(2 * step + port)
          };
        end
        for (int lane = 0; lane < LANES; lane++) begin
          stub_read_drive[lane] <= '{
              valid: LANES * step + lane < MAX_STUBS,
              slot: SLOT_W'(slot),
              index: STUB_IDX_W'(LANES * step + lane)
          };
        end
        @(posedge clk);
      end
      for (int port = 0; port < 2; port++) head_read_drive[port] <= '0;
      for (int lane = 0; lane < LANES; lane++) stub_read_drive[lane] <= '0;
      repeat (4) @(posedge clk);
      void'(readback_queue.pop_front());
      slot_free[slot] = 1'b1;
      events_checked++;
    end
  end

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  int seed;

  task automatic reset_dut();
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    last_end_cycle = -100;
  endtask

  initial begin
    int fill_count;
    int saved_capped[LAYERS];
    int saved_overflow[LAYERS];
    int saved_exp_capped[LAYERS];
    int saved_exp_overflow[LAYERS];
    // The streams start from the simulator's seed, which +seed overrides
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    seed = int'($urandom % 1000000);
    for (int stream = 0; stream < RNG_STREAMS; stream++) begin
      rng_state[stream] = 32'h9E37_79B9 * (seed + 1) + 32'h85EB_CA6B * (stream + 1);
      void'(next_random(stream));
    end
    $display("stream seed %0d", seed);
    for (int layer = 0; layer < LAYERS; layer++) token_drive[layer] = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_free[slot] = 1'b1;
      busy_drive[slot] = 1'b0;
      closed_drive[slot] = 1'b0;
      abort_drive[slot] = 1'b0;
      for (int layer = 0; layer < LAYERS; layer++) joined_drive[slot][layer] = 1'b0;
      snapshot[slot] = '0;
      slot_status[slot] = '0;
    end
    // The first event after reset takes slot 3
    slot_base = 3;
    reset_dut();

    // Row hazards at every distance, and the superstrip cap
    run_phase(GEN_HAZARD, 1, 0);
    finish_phase(1);
    $display("hazard phase done, %0d checks", checks);

    // Random traffic with several slots in flight
    run_phase(GEN_RANDOM, 48, 40);
    finish_phase(48);
    $display("random phase done, %0d checks", checks);

    // Overflow: the banks stay full while five events queue up behind one
    for (int layer = 0; layer < LAYERS; layer++) fill_running[layer] = 0;
    hold_full  = 1'b1;
    hwm_peak   = 0;
    fill_count = 6;
    run_phase(GEN_OVERFLOW_LEAD, fill_count, 0);
    while (!layers_done(fill_count)) @(posedge clk);
    repeat (60) @(posedge clk);
    check(hwm_peak == STUB_LIMIT + fill_count - 1, $sformatf(
          "FIFO peak %0d, expected %0d", hwm_peak, STUB_LIMIT + fill_count - 1));
    hold_full = 1'b0;
    finish_phase(fill_count);
    $display("overflow phase done, %0d checks", checks);

    // Abort before the broadcast reaches the slot, with one layer still sending
    hold_full = 1'b1;
    run_phase(GEN_ABORT_SLOW, 3, 0);
    wait (events_opened == 2);
    wait (ends_sent[(slot_base+1)%SLOTS] >= 2);
    begin
      automatic int slot = (slot_base + 1) % SLOTS;
      for (int layer = 0; layer < LAYERS; layer++) exp_bcast[slot][layer].delete();
      abort_drive[slot] <= 1'b1;
      repeat (20) @(posedge clk);
      check(ends_sent[slot] < LAYERS, "slow layer finished before the abort took effect");
      hold_full = 1'b0;
      wait (events_checked >= 2);
      abort_drive[slot] <= 1'b0;
    end
    finish_phase(3);
    $display("abort phase done, %0d checks", checks);

    // Abort in the middle of a broadcast
    run_phase(GEN_ABORT_SLOW, 2, 0);
    begin
      automatic int slot = slot_base % SLOTS;
      wait (events_opened == 1);
      ev_abort_prefix[slot] = 1'b1;
      wait (observed[0].size() >= 10 && joined_drive[slot][5]);
      abort_drive[slot] <= 1'b1;
      repeat (20) @(posedge clk);
      check(!start_sent[slot][5], "abort did not fall between a join and its START");
      wait (events_checked >= 1);
      abort_drive[slot] <= 1'b0;
    end
    finish_phase(2);
    $display("abort in broadcast done, %0d checks", checks);

    // Reset in the middle of traffic, with nothing checked for those events
    saved_capped = strobe_capped;
    saved_overflow = strobe_overflow;
    saved_exp_capped = exp_strobe_capped;
    saved_exp_overflow = exp_strobe_overflow;
    hold_full = 1'b1;
    run_phase(GEN_RANDOM, SLOTS, 5);
    wait (events_opened == SLOTS);
    repeat (150) @(posedge clk);
    abandon = 1'b1;
    rst_n <= 1'b0;
    wait fork;
    for (int layer = 0; layer < LAYERS; layer++) token_drive[layer] <= '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_free[slot] = 1'b1;
      busy_drive[slot]   <= 1'b0;
      closed_drive[slot] <= 1'b0;
      for (int layer = 0; layer < LAYERS; layer++) joined_drive[slot][layer] <= 1'b0;
    end
    match_order.delete();
    repeat (5) @(posedge clk);
    strobe_capped = saved_capped;
    strobe_overflow = saved_overflow;
    exp_strobe_capped = saved_exp_capped;
    exp_strobe_overflow = saved_exp_overflow;
    abandon = 1'b0;
    hold_full = 1'b0;
    phase_base += SLOTS;

    // Events again from the first cycle after reset, starting at another slot
    slot_base   = 6;
    quick_start = 1'b1;
    run_phase(GEN_RANDOM, 20, 20);
    wait (events_opened == 1);
    rst_n <= 1'b1;
    wait (layer_progress[0] > 0);
    quick_start = 1'b0;
    finish_phase(20);
    $display("reset phase done, %0d checks", checks);

    // A late layer joins open events back to back, with its ends on its next STARTs
    late_ahead = LATE_AHEAD;
    run_phase(GEN_LATE_JOIN, 24, 6);
    finish_phase(24);
    late_ahead = 0;
    $display("late join phase done, %0d checks", checks);

    // The late layer joins events that an abort has finished without it, and the events after
    // them are whole
    run_phase(GEN_JOIN_AFTER_FINISH, 6, 6);
    for (int number = 0; number < FINISHED_EVENTS; number++) begin
      automatic int slot = (slot_base + number) % SLOTS;
      wait (events_opened > number);
      exp_bcast[slot][LATE_LAYER].delete();
      for (int layer = 0; layer < LATE_LAYER; layer++) begin
        wait (observed[layer].size() == exp_bcast[slot][layer].size());
      end
      abort_drive[slot] <= 1'b1;
      @(posedge clk iff (match_end.valid && match_end.slot == SLOT_W'(slot)));
      check(!joined_drive[slot][LATE_LAYER], $sformatf(
            "late layer joined slot %0d before the abort finished it", slot));
      // The monitor clears the beats seen at this match end
      @(posedge clk);
    end
    wait (events_checked >= FINISHED_EVENTS);
    for (int number = 0; number < FINISHED_EVENTS; number++) begin
      abort_drive[(slot_base+number)%SLOTS] <= 1'b0;
    end
    finish_phase(6);
    $display("join after finish phase done, %0d checks", checks);

    // Totals
    for (int layer = 0; layer < LAYERS; layer++) begin
      check(strobe_capped[layer] == exp_strobe_capped[layer], $sformatf(
            "layer %0d cap strobes %0d, expected %0d",
            layer,
            strobe_capped[layer],
            exp_strobe_capped[layer]
            ));
      check(strobe_overflow[layer] == exp_strobe_overflow[layer], $sformatf(
            "layer %0d overflow strobes %0d, expected %0d",
            layer,
            strobe_overflow[layer],
            exp_strobe_overflow[layer]
            ));
    end
    check(match_order.size() == 0, "events left without a match end");
    check(ends_on_stub > 0 && ends_on_start > 0, $sformatf(
          "%0d ends on stubs and %0d on starts", ends_on_stub, ends_on_start));
    finish_test();
  end

  task automatic finish_test();
    $display("%0d checks, %0d errors, %0d match ends, %0d ends on stubs, %0d on starts, %0d cycles",
             checks, errors, match_ends, ends_on_stub, ends_on_start, cycle);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  endtask

  // Watchdog
  initial begin
    wait (cycle >= WATCHDOG_CYCLES);
    $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    errors++;
    finish_test();
  end

endmodule
