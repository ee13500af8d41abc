// Unit testbench of eam_evt_mgr: directed header cases and random traffic against a model.
module tb_eam_evt_mgr;
  import eam_pkg::*;

  `include "evt_model.svh"

  localparam int REPORTERS = LAYERS + 3;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int NO_EVENT = -1;
  localparam int RSP_LATENCY = HDR_LATENCY - 1;  // from the unit's port, a cycle after the beat

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  snapshot_t active;
  logic run;
  logic flush;
  hdr_req_t [LAYERS-1:0] hdr_req;
  hdr_rsp_t [LAYERS-1:0] hdr_rsp;
  layer_close_t [LAYERS-1:0] close;
  logic [LAYERS-1:0] layer_abort;
  stage_report_t [REPORTERS-1:0] report;
  logic release_valid;
  logic [SLOT_W-1:0] release_slot;
  logic out_start_valid;
  logic [SLOT_W-1:0] out_start_slot;
  logic out_close_valid;
  logic [SLOT_W-1:0] out_close_slot;
  snapshot_t [SLOTS-1:0] snapshot;
  slot_status_t [SLOTS-1:0] slot_status;
  logic [SLOTS-1:0] slot_busy;
  logic [SLOTS-1:0] input_closed;
  logic [SLOTS-1:0] input_settled;
  logic [SLOTS-1:0][LAYERS-1:0] joined;
  logic [SLOTS-1:0] abort_enc;
  logic [SLOTS-1:0] abort_comb;
  logic [SLOTS-1:0] abort_dup;
  logic [SLOTS-1:0] flushed;
  logic [SLOTS-1:0] due;
  layer_strobes_t [LAYERS-1:0] layer_strobe;
  logic [EV_STROBES-1:0] event_strobe;
  logic [REFUSALS_W-1:0] refused_count;
  logic [15:0] hwm_slots;
  logic [15:0] hwm_latency;

  eam_evt_mgr u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_active(active),
      .i_run(run),
      .i_flush(flush),
      .i_hdr_req(hdr_req),
      .o_hdr_rsp(hdr_rsp),
      .i_close(close),
      .o_layer_abort(layer_abort),
      .i_report(report),
      .i_release_valid(release_valid),
      .i_release_slot(release_slot),
      .i_out_start_valid(out_start_valid),
      .i_out_start_slot(out_start_slot),
      .i_out_close_valid(out_close_valid),
      .i_out_close_slot(out_close_slot),
      .o_snapshot(snapshot),
      .o_slot_status(slot_status),
      .o_slot_busy(slot_busy),
      .o_input_closed(input_closed),
      .o_input_settled(input_settled),
      .o_joined(joined),
      .o_abort_enc(abort_enc),
      .o_abort_comb(abort_comb),
      .o_abort_dup(abort_dup),
      .o_flushed(flushed),
      .o_due(due),
      .o_layer_strobe(layer_strobe),
      .o_event_strobe(event_strobe),
      .o_refused_count(refused_count),
      .o_hwm_slots(hwm_slots),
      .o_hwm_latency(hwm_latency)
  );

  always #5 clk = ~clk;

  // ==========================================================================
  // CHECKING
  // ==========================================================================
  evt_model model = new();
  int checks;
  int errors;
  longint cycle;

  // Accepted counts and releases, for the exactly-once check
  int accepted;
  int released;
  int open_seen[$];

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 30) $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic snapshot_t reset_active();
    snapshot_t a;
    a = '0;
    a.majority = RESET_MAJORITY;
    a.bank_enable = '1;
    a.chi2_cut = RESET_CHI2_CUT;
    a.chi2_cut_5p = RESET_CHI2_CUT_5P;
    a.dup_threshold = RESET_DUP_THRESHOLD;
    a.out_latency = RESET_OUT_LATENCY;
    a.input_deadline = RESET_INPUT_DEADLINE;
    a.enc_deadline = RESET_ENC_DEADLINE;
    a.comb_deadline = RESET_COMB_DEADLINE;
    a.dup_deadline = RESET_DUP_DEADLINE;
    return a;
  endfunction

  // The model steps on every edge with the inputs the DUT sees there
  always @(posedge clk) begin
    evt_model::batch_t b;
    cycle++;
    if (!rst_n) begin
      model.reset(active);
    end else begin
      b.req = hdr_req;
      b.close = close;
      b.active = active;
      b.run = run;
      b.flush = flush;
      b.start = out_start_valid;
      b.start_slot = int'(out_start_slot);
      if (release_valid) begin
        check(open_seen.size() > 0 && open_seen[0] == int'(release_slot), $sformatf(
              "release of slot %0d out of opening order", release_slot));
        if (open_seen.size() > 0) void'(open_seen.pop_front());
        released++;
      end
      model.step(b, report, release_valid, int'(release_slot), out_close_valid,
                 int'(out_close_slot));
    end
  end

  // Outputs are compared half a cycle after the edge. The count of busy slots follows the slots
  // a cycle later.
  int busy_count_before;

  always @(negedge clk) begin
    if (rst_n) begin
      compare_outputs();
      busy_count_before = model.busy_count();
    end else begin
      busy_count_before = 0;
    end
  end

  function automatic void compare_outputs();
    for (int l = 0; l < LAYERS; l++) begin
      check(hdr_rsp[l] == model.rsp[l], $sformatf(
            "layer %0d response %p, model %p", l, hdr_rsp[l], model.rsp[l]));
      check(layer_abort[l] == model.layer_abort[l], $sformatf(
            "layer %0d abort %0b, model %0b", l, layer_abort[l], model.layer_abort[l]));
      check(layer_strobe[l] == model.layer_strobe[l], $sformatf(
            "layer %0d strobes %h, model %h", l, layer_strobe[l], model.layer_strobe[l]));
    end
    check(event_strobe == model.event_strobe, $sformatf(
          "event strobes %h, model %h", event_strobe, model.event_strobe));
    check(refused_count == REFUSALS_W'(model.refused_count), $sformatf(
          "refused IDs %0d, model %0d", refused_count, model.refused_count));
    check(hwm_slots == 16'(busy_count_before), $sformatf(
          "slots in use %0d, model %0d", hwm_slots, busy_count_before));
    check(hwm_latency == 16'(model.hwm_latency), $sformatf(
          "latency %0d, model %0d", hwm_latency, model.hwm_latency));
    for (int s = 0; s < SLOTS; s++) begin
      check(slot_busy[s] == model.busy[s], $sformatf(
            "slot %0d busy %0b, model %0b", s, slot_busy[s], model.busy[s]));
      check(flushed[s] == (model.busy[s] && model.flushed[s]), $sformatf(
            "slot %0d flushed %0b", s, flushed[s]));
      check(input_closed[s] == (model.busy[s] && !model.input_open(s)), $sformatf(
            "slot %0d input closed %0b", s, input_closed[s]));
      check(input_settled[s] == model.settled(s), $sformatf(
            "slot %0d input settled %0b", s, input_settled[s]));
      check(due[s] == model.due(s), $sformatf("slot %0d due %0b", s, due[s]));
      if (model.busy[s]) begin
        check(abort_enc[s] == model.enc_abort(s), $sformatf(
              "slot %0d encoder abort %0b", s, abort_enc[s]));
        check(abort_comb[s] == model.comb_abort(s), $sformatf(
              "slot %0d comb abort %0b", s, abort_comb[s]));
        check(abort_dup[s] == model.stage_abort(s, model.snap[s].dup_deadline, model.dup_done[s]),
              $sformatf("slot %0d dup abort %0b", s, abort_dup[s]));
        check(joined[s] == model.joined_mask(s), $sformatf(
              "slot %0d joined %b, model %b", s, joined[s], model.joined_mask(s)));
        check(snapshot[s] == model.snap[s], $sformatf("slot %0d snapshot", s));
        check(slot_status[s].event_id == 16'(model.event_id[s]), $sformatf(
              "slot %0d event %0d, model %0d", s, slot_status[s].event_id, model.event_id[s]));
        check(slot_status[s].status == model.status[s], $sformatf(
              "slot %0d status %h, model %h", s, slot_status[s].status, model.status[s]));
        check(slot_status[s].invalid_layers == model.invalid_layers(s), $sformatf(
              "slot %0d invalid %b, model %b",
              s,
              slot_status[s].invalid_layers,
              model.invalid_layers(
                  s
              )
              ));
        check(slot_status[s].roads == ROAD_COUNT_W'(model.roads[s]), $sformatf("slot %0d roads", s
              ));
        check(slot_status[s].combs == COMB_COUNT_W'(model.combs[s]), $sformatf("slot %0d combs", s
              ));
      end else begin
        check(!abort_enc[s] && !abort_comb[s] && !abort_dup[s] && joined[s] == '0, $sformatf(
              "free slot %0d shows activity", s));
      end
    end
  endfunction

  // Slots in opening order, seen from the DUT outputs
  logic [SLOTS-1:0] busy_seen;
  always @(negedge clk) begin
    if (!rst_n) begin
      busy_seen <= '0;
      open_seen.delete();
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_busy[s] && !busy_seen[s]) begin
          open_seen.push_back(s);
          accepted++;
        end
      end
      busy_seen <= slot_busy;
    end
  end

  // ==========================================================================
  // DRIVING
  // ==========================================================================
  // Scheduled layer beats, by cycle: 0 none, 1 header, 2 close
  typedef struct {
    int kind;
    int id;
    layer_close_t verdict;
  } beat_t;
  beat_t plan[LAYERS][longint];

  bit auto_downstream;
  int hold_release;  // per mille of cycles the output is held
  bit encoder_stall;  // the encoder reports only when its deadline aborts it
  int lane_report_rate;  // per mille
  bit early_due;  // trailers due ahead of most inputs' close

  function automatic void idle_inputs();
    hdr_req = '0;
    close = '0;
    flush = 1'b0;
    report = '0;
    release_valid = 1'b0;
    release_slot = '0;
    out_start_valid = 1'b0;
    out_start_slot = '0;
    out_close_valid = 1'b0;
    out_close_slot = '0;
  endfunction

  // out decides its close in one cycle and sends it from a register in the next
  bit close_next;
  int close_next_slot;
  int closed_age[SLOTS];  // cycles the input has shown closed, this one included
  // out sees the settle a cycle late, may take the trailer then and releases the slot a cycle
  // after that, so a release follows the settle by two cycles at least
  logic [2:0][SLOTS-1:0] settled_history;  // this cycle and the two before

  task automatic tick(int n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
      idle_inputs();
      if (close_next) begin
        out_close_valid = 1'b1;
        out_close_slot = SLOT_W'(close_next_slot);
        close_next = 1'b0;
      end
      foreach (closed_age[s]) closed_age[s] = input_closed[s] ? closed_age[s] + 1 : 0;
      settled_history = {settled_history[1:0], input_settled};
      apply_plan();
      if (auto_downstream) downstream();
    end
  endtask

  // out closes the input of slot s if it shows open in this cycle
  function automatic void close_input(int s);
    if (slot_busy[s] && !input_closed[s]) begin
      close_next = 1'b1;
      close_next_slot = s;
    end
  endfunction

  function automatic void hdr(int layer, int id);
    hdr_req[layer] = '{valid: 1'b1, id: 16'(id)};
  endfunction

  // A trailer with no header in the cycles before it has a verdict for frame 0 only
  function automatic void trailer(int layer, bit good = 1);
    close[layer] = '{valid: CLOSE_FRAMES'(1), good: CLOSE_FRAMES'(good), overlong: '0};
  endfunction

  // Headers presented in the last cycles, bit k for k cycles before the coming edge
  bit [CLOSE_FRAMES-1:0] recent_hdr[LAYERS];

  always @(posedge clk) begin
    for (int l = 0; l < LAYERS; l++) begin
      recent_hdr[l] = {recent_hdr[l][CLOSE_FRAMES-2:0], hdr_req[l].valid && rst_n};
    end
  end

  // A trailer or an overlong flag judged in several frames. Frames whose header was not sent
  // are left out, and a stub that carries the flag closes no frame.
  function automatic void trailer_frames(int layer, layer_close_t verdict);
    bit [CLOSE_FRAMES-1:0] sent;
    sent = {recent_hdr[layer][CLOSE_FRAMES-2:0], 1'b1};
    close[layer] = '{
        valid: verdict.valid & sent,
        good: verdict.good & verdict.valid & sent,
        overlong: verdict.overlong & ~verdict.valid & sent
    };
  endfunction

  function automatic void overlong_flag(int layer, bit [CLOSE_FRAMES-1:0] frames);
    trailer_frames(layer, '{valid: '0, good: '0, overlong: frames});
  endfunction

  function automatic void all_hdr(int id, bit [LAYERS-1:0] mask = '1);
    for (int l = 0; l < LAYERS; l++) if (mask[l]) hdr(l, id);
  endfunction

  function automatic void all_trailer(bit [LAYERS-1:0] mask = '1);
    for (int l = 0; l < LAYERS; l++) if (mask[l]) trailer(l);
  endfunction

  function automatic void apply_plan();
    longint next = cycle + 1;
    for (int l = 0; l < LAYERS; l++) begin
      if (plan[l].exists(next)) begin
        if (plan[l][next].kind == 1) hdr(l, plan[l][next].id);
        if (plan[l][next].kind == 2) trailer_frames(l, plan[l][next].verdict);
        plan[l].delete(next);
      end
    end
  endfunction

  // Downstream stages: encoder, comb and dup report in slot order, out releases when due
  int stage_queue[3][$];
  logic [SLOTS-1:0] busy_prev;
  logic [SLOTS-1:0] release_pending;  // released, busy not yet dropped
  logic [SLOTS-1:0] start_sent;  // output start pulsed for the event in the slot
  logic [SLOTS-1:0] close_sent;  // out closed the input of the event in the slot

  function automatic void downstream();
    logic [SLOTS-1:0] stage_abort[3];
    stage_abort[0] = abort_enc;
    stage_abort[1] = abort_comb;
    stage_abort[2] = abort_dup;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_busy[s] && !busy_prev[s]) stage_queue[0].push_back(s);
    end
    busy_prev = slot_busy;
    release_pending &= slot_busy;
    start_sent &= slot_busy | release_pending;
    close_sent &= slot_busy | release_pending;

    for (int st = 2; st >= 0; st--) begin
      if (stage_queue[st].size() > 0) begin
        int s = stage_queue[st][0];
        bit ready = st == 0 ? input_closed[s] && !encoder_stall : 1'b1;
        if (slot_busy[s] && ((ready && $urandom_range(99) < 30) || stage_abort[st][s])) begin
          stage_report_t r;
          r = '0;
          r.valid = 1'b1;
          r.slot = SLOT_W'(s);
          r.count = COMB_COUNT_W'($urandom_range(300));
          if (stage_abort[st][s]) r.status[ST_ENC_DEADLINE+st] = 1'b1;
          if ($urandom_range(99) < 10) r.status[ST_ROAD_CAP+st] = 1'b1;
          report[LAYERS+st] = r;
          void'(stage_queue[st].pop_front());
          if (st < 2) stage_queue[st+1].push_back(s);
        end
      end
    end

    // Data organizer lanes now and then mark a layer invalid. A lane reports a stub taken up to
    // the input's close, which reaches the table at most 14 cycles after the close, so the
    // report leaves the lane up to 13 cycles after the input shows closed. The last of these
    // cycles is taken more often.
    if ($urandom_range(999) < lane_report_rate && slot_busy != '0) begin
      int s = $urandom_range(SLOTS - 1);
      int l = $urandom_range(LAYERS - 1);
      for (int k = 0; k < SLOTS; k++) begin
        if (closed_age[k] == INPUT_SETTLE - 5 && $urandom_range(99) < 50) s = k;
      end
      if (slot_busy[s] && !release_pending[s] && closed_age[s] <= INPUT_SETTLE - 5) begin
        report[l].valid = 1'b1;
        report[l].slot = SLOT_W'(s);
        report[l].status[ST_FIFO_OVERFLOW] = $urandom_range(1);
        report[l].status[ST_SS_CAP] = $urandom_range(1);
        report[l].invalid[l] = report[l].status[ST_FIFO_OVERFLOW];
      end
    end

    // Out: start the oldest slot's output and release it once its dup report is in and it is due
    if (open_seen.size() > 0) begin
      int s = open_seen[0];
      bit dup_reported = 1'b1;
      bit started_before = start_sent[s];  // out releases a cycle after the start at the earliest
      for (int st = 0; st < 3; st++) begin
        for (int k = 0; k < stage_queue[st].size(); k++) begin
          if (stage_queue[st][k] == s) dup_reported = 1'b0;
        end
      end
      if (dup_reported && slot_busy[s] && !release_pending[s] && !start_sent[s] && $urandom_range(
              99
          ) < 10) begin
        out_start_valid = 1'b1;
        out_start_slot  = SLOT_W'(s);
        start_sent[s]   = 1'b1;
      end
      // The close comes in the first cycle of the trailer or a few cycles into it. The unit does
      // not depend on the stages here, so the close does not wait for their reports.
      if (due[s] && slot_busy[s] && !release_pending[s] && !close_sent[s] && !input_closed[s]
          && $urandom_range(
              99
          ) < 40) begin
        close_input(s);
        close_sent[s] = 1'b1;
      end
      if (dup_reported && started_before && due[s] && settled_history[2][s] && slot_busy[s] &&
          report[LAYERS+2].valid == 1'b0 && $urandom_range(
              999
          ) >= hold_release) begin
        release_valid = 1'b1;
        release_slot = SLOT_W'(s);
        release_pending[s] = 1'b1;
      end
    end
  endfunction

  // A reset taken and released at clock edges, as the top-level testbench does, so that an
  // assertion's disable reads the reset after each edge
  int resets[4];  // by length

  task automatic reset_at_edge(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    #1;
    accepted -= open_seen.size();
    open_seen.delete();
    idle_inputs();
    active = reset_active();
    run = 1'b1;
    for (int st = 0; st < 3; st++) stage_queue[st].delete();
    busy_prev = '0;
    release_pending = '0;
    start_sent = '0;
    close_sent = '0;
    close_next = 1'b0;
    for (int l = 0; l < LAYERS; l++) plan[l].delete();
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    #1;
    idle_inputs();
    resets[cycles]++;
  endtask

  task automatic do_reset();
    accepted -= open_seen.size();
    open_seen.delete();
    rst_n = 1'b0;
    idle_inputs();
    active = reset_active();
    run = 1'b1;
    auto_downstream = 1'b0;
    for (int st = 0; st < 3; st++) stage_queue[st].delete();
    busy_prev = '0;
    release_pending = '0;
    start_sent = '0;
    close_sent = '0;
    close_next = 1'b0;
    for (int l = 0; l < LAYERS; l++) plan[l].delete();
    tick(3);
    rst_n = 1'b1;
    // A header reaches the unit a cycle after its beat, and no beat is taken in reset
    tick();
  endtask

  // Release every busy slot in order, reporting all stages first. out closes an open input and
  // releases the slot once it has settled.
  task automatic drain();
    auto_downstream = 1'b0;
    for (int st = 0; st < 3; st++) stage_queue[st].delete();
    while (open_seen.size() > 0) begin
      int s = open_seen[0];
      close_input(s);
      tick();
      while (!input_settled[s]) tick();
      tick();
      report[LAYERS].valid = 1'b1;
      report[LAYERS].slot = SLOT_W'(s);
      report[LAYERS+1].valid = 1'b1;
      report[LAYERS+1].slot = SLOT_W'(s);
      report[LAYERS+2].valid = 1'b1;
      report[LAYERS+2].slot = SLOT_W'(s);
      tick();
      release_valid = 1'b1;
      release_slot  = SLOT_W'(s);
      tick(2);
    end
    busy_prev = '0;
    tick(4);
  endtask

  // ==========================================================================
  // DIRECTED CHECK HELPERS
  // ==========================================================================
  function automatic int slot_of(int id);
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_busy[s] && slot_status[s].event_id == 16'(id)) return s;
    end
    return NO_EVENT;
  endfunction

  function automatic void expect_event(int id, bit [LAYERS-1:0] join_mask, string what);
    int s = slot_of(id);
    check(s != NO_EVENT, $sformatf("%s: event %0d is not open", what, id));
    if (s != NO_EVENT) begin
      check(joined[s] == join_mask, $sformatf(
            "%s: event %0d joined %b, expected %b", what, id, joined[s], join_mask));
    end
  endfunction

  function automatic void expect_status(int id, int bit_index, bit value, string what);
    int s = slot_of(id);
    check(s != NO_EVENT && slot_status[s].status[bit_index] == value, $sformatf(
          "%s: event %0d status bit %0d should be %0b", what, id, bit_index, value));
  endfunction

  function automatic int count_open();
    return $countones(slot_busy);
  endfunction

  // Strobes seen since the last clear, per layer and class. Refused IDs come as a count.
  int strobe_seen[LAYERS][CLS_COUNT_USED];
  int event_seen[EV_STROBES];
  int refused_peak;  // most refused IDs in one cycle
  int out_closes;  // closes from out that found the input open
  always @(negedge clk) begin
    if (out_close_valid && model.input_open(out_close_slot)) begin
      out_closes++;
    end
    for (int l = 0; l < LAYERS; l++) begin
      for (int c = 0; c < CLS_COUNT_USED; c++) strobe_seen[l][c] += layer_strobe[l][c];
    end
    for (int e = 0; e < EV_STROBES; e++) event_seen[e] += event_strobe[e];
    event_seen[EV_REFUSED] += int'(refused_count);
    if (int'(refused_count) > refused_peak) refused_peak = int'(refused_count);
  end

  function automatic void clear_seen();
    foreach (strobe_seen[l, c]) strobe_seen[l][c] = 0;
    foreach (event_seen[e]) event_seen[e] = 0;
    refused_peak = 0;
    out_closes   = 0;
  endfunction

  // ==========================================================================
  // DIRECTED TESTS
  // ==========================================================================
  task automatic test_basic();
    int s;
    do_reset();
    clear_seen();
    all_hdr(100);
    tick();
    tick(5);
    expect_event(100, 6'b111111, "basic");
    check(event_seen[EV_ACCEPTED] == 1, "basic: one event accepted");
    all_trailer();
    tick(4);
    s = slot_of(100);
    check(input_closed[s], "basic: input closed after six good trailers");
    check(slot_status[s].invalid_layers == '0, "basic: all layers valid");
    check(slot_status[s].status == '0, "basic: clean status");
    drain();
  endtask

  task automatic test_duplicate_leave_join();
    int s100;
    do_reset();
    clear_seen();
    all_hdr(100);
    tick(10);
    hdr(2, 100);  // resend inside the event
    tick(4);
    check(strobe_seen[2][CLS_DUP_HEADER] == 1, "duplicate header counted");
    all_trailer(6'b111011);
    tick(140);
    // Layer 2 brings 101 while still inside 100: it leaves 100 without trailer
    all_hdr(101);
    tick(6);
    s100 = slot_of(100);
    check(slot_status[s100].status[ST_LINK_ERROR], "leave by header sets link error");
    check(slot_status[s100].invalid_layers == 6'b000100, "layer 2 invalid for 100");
    check(input_closed[s100], "100 closed once layer 2 left");
    expect_event(101, 6'b111111, "join after leave");
    drain();
  endtask

  // Trailers right behind a header, each with a verdict per frame. A duplicate leaves frame 0
  // in place, a header that enters selects its own frame.
  task automatic test_trailer_window();
    int s300;
    int s301;
    do_reset();
    clear_seen();
    all_hdr(300);
    tick(10);
    hdr(0, 300);
    tick(2);
    trailer_frames(0, '{valid: 3'b101, good: 3'b001, overlong: 3'b000});
    hdr(1, 300);
    tick();
    trailer_frames(1, '{valid: 3'b011, good: 3'b001, overlong: 3'b000});
    hdr(2, 300);
    tick();
    hdr(2, 300);
    tick();
    trailer_frames(2, '{valid: 3'b111, good: 3'b001, overlong: 3'b000});
    hdr(3, 301);
    tick(2);
    trailer_frames(3, '{valid: 3'b101, good: 3'b100, overlong: 3'b000});
    hdr(4, 300);
    tick();
    hdr(4, 302);
    tick();
    trailer_frames(4, '{valid: 3'b101, good: 3'b001, overlong: 3'b000});
    tick(6);
    s300 = slot_of(300);
    s301 = slot_of(301);
    check(
        strobe_seen[0][CLS_DUP_HEADER] == 1 && strobe_seen[1][CLS_DUP_HEADER] == 1
          && strobe_seen[2][CLS_DUP_HEADER] == 2 && strobe_seen[4][CLS_DUP_HEADER] == 1,
        "window: duplicates counted");
    check(s300 != NO_EVENT && slot_status[s300].invalid_layers == 6'b111000,
          "window: layers 0 to 2 left 300 by good trailers, 3 and 4 by headers");
    check(s301 != NO_EVENT && slot_status[s301].invalid_layers == 6'b110111,
          "window: layer 3 left 301 by a good trailer");
    check(s301 != NO_EVENT && joined[s301][4] && !input_closed[s301],
          "window: layer 4 joined 301 and is still inside");
    drain();
  endtask

  // Review case 3: corrupted first header restored by the other layers
  task automatic test_restore();
    int s;
    do_reset();
    all_hdr(99);
    tick(8);
    all_trailer();
    tick(136);
    clear_seen();
    hdr(0, 108);
    all_hdr(100, 6'b111110);
    tick(6);
    s = slot_of(100);
    check(s != NO_EVENT, "restore: event takes 100");
    check(slot_of(108) == NO_EVENT, "restore: no event 108");
    expect_status(100, ST_ID_MISMATCH, 1, "restore");
    expect_status(100, ST_ID_JUMP, 0, "restore");
    check(strobe_seen[0][CLS_ID_MISMATCH] == 1, "restore: layer 0 mismatched");
    check(event_seen[EV_ACCEPTED] == 1, "restore: one event");
    all_trailer();
    tick(6);
    check(slot_status[s].invalid_layers == 6'b000001, "restore: layer 0 invalid");

    // Layer 0 resends 100 after the stale window of the opening has passed, so only the last ID
    // that the restore gave it makes the header stale
    tick(140);
    clear_seen();
    hdr(0, 100);
    tick(6);
    check(strobe_seen[0][CLS_STALE_HEADER] == 1 && event_seen[EV_ACCEPTED] == 0,
          "restore: the opening layer's last ID is the restored ID");

    for (int id = 101; id <= 108; id++) begin
      tick(130);
      clear_seen();
      all_hdr(id);
      tick(6);
      expect_event(id, '1, $sformatf("after restore, event %0d", id));
      check(event_seen[EV_ID_JUMP] == 0 && event_seen[EV_ACCEPTED] == 1, $sformatf(
            "event %0d opens normally", id));
      all_trailer();
      tick(2);
      drain();
    end

    // Flip on a later layer: layer 3 brings 108 while 100 is open
    do_reset();
    all_hdr(99);
    tick(6);
    all_trailer();
    tick(140);
    clear_seen();
    all_hdr(100, 6'b110111);
    tick();
    hdr(3, 108);
    tick(6);
    expect_event(100, '1, "flip on layer 3");
    expect_status(100, ST_ID_MISMATCH, 1, "flip on layer 3");
    check(strobe_seen[3][CLS_ID_MISMATCH] == 1, "flip: layer 3 mismatched");
    all_trailer();
    tick(2);
    drain();
    for (int id = 101; id <= 108; id++) begin
      tick(130);
      clear_seen();
      all_hdr(id);
      tick(6);
      expect_event(id, '1, $sformatf("after flip, event %0d", id));
      check(event_seen[EV_ID_JUMP] == 0, $sformatf("event %0d is no jump", id));
      all_trailer();
      tick(2);
      drain();
    end

    // A real jump back: 108, then 104 after the stale window
    tick(150);
    clear_seen();
    all_hdr(104);
    tick(6);
    expect_event(104, '1, "jump back");
    expect_status(104, ST_ID_JUMP, 1, "jump back");
    check(event_seen[EV_ID_JUMP] == 1, "jump back counted");
    all_trailer();
    tick(2);
    drain();
  endtask

  // Review case 4: a next-ID header inside the guard joins the open event
  task automatic test_next_guard();
    int s;
    do_reset();
    all_hdr(99);
    tick(6);
    all_trailer();
    tick(140);
    clear_seen();
    all_hdr(100, 6'b110111);
    tick(2);
    hdr(3, 101);
    tick(6);
    expect_event(100, '1, "guard");
    check(slot_of(101) == NO_EVENT, "guard: 101 not opened");
    check(strobe_seen[3][CLS_ID_MISMATCH] == 1, "guard: layer 3 mismatched");
    all_trailer();
    tick(136);
    clear_seen();
    all_hdr(101);
    tick(6);
    expect_event(101, '1, "true 101");
    s = slot_of(101);
    check(s != NO_EVENT && !slot_status[s].status[ST_ID_JUMP], "101 opens as next");
    all_trailer();
    tick(2);
    drain();

    // Without the guard: a silent layer brings the next ID first, 144 cycles on
    do_reset();
    all_hdr(200, 6'b110111);
    tick(8);
    all_trailer(6'b110111);
    tick(136);
    clear_seen();
    hdr(3, 201);
    tick();
    all_hdr(201, 6'b110111);
    tick(6);
    check(strobe_seen[3][CLS_SKIPPED] == 1, "next: layer 3 skips 200");
    expect_event(201, '1, "next without guard");
    s = slot_of(200);
    check(s != NO_EVENT && input_closed[s] && slot_status[s].invalid_layers == 6'b001000,
          "200 closed with layer 3 skipped");
    drain();
  endtask

  // The guard and the stale window end exactly NEXT_GUARD and STALE_WINDOW cycles after opening
  task automatic test_boundaries();
    for (int offset = 99; offset <= 100; offset++) begin
      do_reset();
      all_hdr(700, 6'b011111);
      tick(offset);
      clear_seen();
      hdr(5, 701);
      tick(6);
      if (offset < 100) begin
        check(strobe_seen[5][CLS_ID_MISMATCH] == 1 && slot_of(701) == NO_EVENT, $sformatf(
              "next ID %0d cycles after opening joins with mismatch", offset));
      end else begin
        check(strobe_seen[5][CLS_SKIPPED] == 1 && slot_of(701) != NO_EVENT, $sformatf(
              "next ID %0d cycles after opening opens", offset));
      end
      drain();
    end
    for (int offset = 143; offset <= 144; offset++) begin
      do_reset();
      all_hdr(800);
      tick(4);
      all_trailer();
      tick(offset - 4);
      clear_seen();
      hdr(2, 792);
      tick(6);
      if (offset < 144) begin
        check(strobe_seen[2][CLS_STALE_HEADER] == 1, $sformatf(
              "eight behind, %0d cycles after opening, is stale", offset));
      end else begin
        check(strobe_seen[2][CLS_STALE_HEADER] == 0 && event_seen[EV_ID_JUMP] == 1, $sformatf(
              "eight behind, %0d cycles after opening, is a jump", offset));
      end
      drain();
    end
  endtask

  task automatic test_stale_and_jump();
    do_reset();
    all_hdr(300);
    tick(6);
    all_trailer();
    tick(60);
    clear_seen();
    // Stale inside the window: equal to and behind the last opening
    hdr(1, 300);
    hdr(2, 296);
    hdr(3, 292);
    tick(6);
    check(strobe_seen[1][CLS_STALE_HEADER] == 1, "stale: same ID");
    check(strobe_seen[2][CLS_STALE_HEADER] == 1, "stale: four behind");
    check(strobe_seen[3][CLS_STALE_HEADER] == 1, "stale: eight behind");
    tick(100);
    // Corrupted join and jump
    clear_seen();
    all_hdr(301, 6'b111101);
    tick();
    hdr(1, 9999);
    tick(6);
    expect_event(301, '1, "corrupted join");
    check(strobe_seen[1][CLS_ID_MISMATCH] == 1, "corrupted join counted");
    all_trailer();
    tick(140);
    clear_seen();
    all_hdr(5000);
    tick(6);
    expect_event(5000, '1, "jump");
    expect_status(5000, ST_ID_JUMP, 1, "jump");
    check(event_seen[EV_ID_JUMP] == 1, "jump counted");
    all_trailer();
    tick(140);
    all_hdr(5001);
    tick(6);
    expect_event(5001, '1, "after jump");
    expect_status(5001, ST_ID_JUMP, 0, "after jump");
    drain();
  endtask

  // A corrupted header joins the oldest awaiting event and takes its agreed ID as the last ID.
  // The layer's next header, a cycle later, brings that ID just as a flush aborts the layer, so
  // only the last ID forwarded from the corrupted join makes it stale.
  task automatic test_last_id_after_mismatch();
    do_reset();
    all_hdr(300, 6'b011111);
    tick(6);
    all_trailer(6'b011111);
    tick(150);
    clear_seen();
    // The flush passes a stage more than the header, so it is sent a cycle earlier
    hdr(5, 9999);
    flush = 1'b1;
    tick();
    hdr(5, 300);
    tick(RSP_LATENCY - 1);
    check(model.rsp[5].action == HDR_ENTER && model.layer_strobe[5][CLS_ID_MISMATCH],
          "model: corrupted header joins 300");
    tick();
    check(model.rsp[5].action == HDR_DROP && model.layer_strobe[5][CLS_STALE_HEADER],
          "model: last ID after the corrupted join is stale");
    check(hdr_rsp[5] == model.rsp[5] && layer_strobe[5] == model.layer_strobe[5], $sformatf(
          "last ID after corrupted join: response %p, model %p", hdr_rsp[5], model.rsp[5]));
    tick(4);
    check(strobe_seen[5][CLS_STALE_HEADER] == 1 && event_seen[EV_ACCEPTED] == 0,
          "last ID after corrupted join: stale, no event opened");
    drain();
  endtask

  // A restore sets the expected ID, and the opener of the restored slot jumps in the same
  // cycle. The new jump slot keeps the restored ID plus one as the ID that restores it, and a
  // header with that ID a cycle later must restore it.
  task automatic test_jump_after_restore();
    int s;
    do_reset();
    all_hdr(99);
    tick(6);
    all_trailer();
    tick(150);
    clear_seen();
    hdr(5, 5000);
    tick();
    hdr(1, 100);
    hdr(5, 7000);
    tick();
    hdr(2, 101);
    tick(RSP_LATENCY - 1);
    check(
        model.rsp[1].action == HDR_ENTER && model.rsp[5].action == HDR_ENTER
          && model.event_strobe[EV_ID_JUMP],
        "model: restore and jump in one cycle");
    tick();
    check(
        model.rsp[2].action == HDR_ENTER && model.event_id[model.rsp[2].slot] == 101
          && !model.layer_strobe[2][CLS_ID_MISMATCH],
        "model: 101 restores the new jump slot");
    check(hdr_rsp[2] == model.rsp[2] && layer_strobe[2] == model.layer_strobe[2], $sformatf(
          "expected ID carried into a jump: response %p, model %p", hdr_rsp[2], model.rsp[2]));
    tick(4);
    s = slot_of(101);
    check(
        s != NO_EVENT && slot_status[s].status[ST_ID_MISMATCH]
          && !slot_status[s].status[ST_ID_JUMP],
        "jump slot restored to 101");
    check(slot_of(100) != NO_EVENT && slot_of(7000) == NO_EVENT, "100 kept, no event 7000");
    drain();
  endtask

  // In one cycle a restore of the jump slot, a jump by that slot's opener and a restore of the
  // new jump slot. Both restored slots must keep their restored IDs.
  task automatic test_two_restores();
    int s;
    do_reset();
    all_hdr(99);
    tick(6);
    all_trailer();
    tick(150);
    clear_seen();
    hdr(3, 5000);
    tick();
    hdr(1, 100);
    hdr(3, 7000);
    hdr(4, 101);
    tick(RSP_LATENCY);
    check(
        model.rsp[1].action == HDR_ENTER && model.rsp[3].action == HDR_ENTER
          && model.rsp[4].action == HDR_ENTER && model.event_strobe[EV_ID_JUMP]
          && model.event_id[model.rsp[1].slot] == 100
          && model.event_id[model.rsp[4].slot] == 101,
        "model: restore, jump and restore in one cycle");
    tick(3);
    for (int id = 100; id <= 101; id++) begin
      s = slot_of(id);
      check(
          s != NO_EVENT && slot_status[s].status[ST_ID_MISMATCH]
            && !slot_status[s].status[ST_ID_JUMP],
          $sformatf("two restores: slot of %0d restored", id));
    end
    check(slot_of(5000) == NO_EVENT && slot_of(7000) == NO_EVENT, "two restores: no jump IDs");
    drain();
  endtask

  task automatic test_refusal();
    do_reset();
    clear_seen();
    for (int k = 0; k < SLOTS; k++) begin
      all_hdr(400 + k);
      tick(4);
      all_trailer();
      tick(140);
    end
    check(count_open() == SLOTS, "eight slots busy");
    clear_seen();
    all_hdr(408);
    tick(6);
    check(slot_of(408) == NO_EVENT, "ninth event refused");
    for (int l = 0; l < LAYERS; l++) begin
      check(strobe_seen[l][CLS_REFUSED_HEADER] == 1, $sformatf("layer %0d refused", l));
    end
    check(event_seen[EV_REFUSED] == 1, "one refused event");
    // A late header of the refused event is refused too
    tick(150);
    clear_seen();
    hdr(2, 408);
    tick(6);
    check(strobe_seen[2][CLS_REFUSED_HEADER] == 1, "late header of refused event");
    drain();
    clear_seen();
    all_hdr(409);
    tick(6);
    expect_event(409, '1, "next after refusal");
    drain();

    // Run clear
    run = 1'b0;
    tick(150);
    clear_seen();
    all_hdr(410);
    tick(6);
    check(count_open() == 0 && event_seen[EV_REFUSED] == 1, "refused while stopped");
    run = 1'b1;
    tick(150);
    all_hdr(411);
    tick(6);
    expect_event(411, '1, "open after run set");
    drain();
  endtask

  // Several layers refused in one cycle count once per refused ID. In layer order, a header
  // that carries the last refused ID, also one an earlier layer of the cycle refused, counts no
  // second time. Every slot is busy and no open event has any of these IDs.
  task automatic test_refused_ids();
    int ids[4][LAYERS] = '{
        '{500, 600, 600, 500, 700, 700},
        '{700, 800, 700, 700, -1, -1},
        '{900, 900, 900, 900, 900, 900},
        '{1000, 1001, 1002, 1003, 1004, 1005}
    };
    // 500, 600 and 700 are new, 500 is new again behind 600, and the second 600 and 700 repeat.
    // Then 700 repeats the last cycle, 800 is new, 700 is new behind 800 and then repeats.
    int counted[4] = '{4, 2, 1, 6};
    do_reset();
    for (int k = 0; k < SLOTS; k++) begin
      all_hdr(400 + k);
      tick(4);
      all_trailer();
      tick(140);
    end
    check(count_open() == SLOTS, "refused IDs: eight slots busy");
    foreach (ids[round]) begin
      clear_seen();
      for (int l = 0; l < LAYERS; l++) begin
        if (ids[round][l] >= 0) hdr(l, ids[round][l]);
      end
      tick(6);
      for (int l = 0; l < LAYERS; l++) begin
        check(strobe_seen[l][CLS_REFUSED_HEADER] == int'(ids[round][l] >= 0), $sformatf(
              "refused IDs: round %0d, layer %0d refused %0d times",
              round,
              l,
              strobe_seen[l][CLS_REFUSED_HEADER]
              ));
      end
      check(event_seen[EV_REFUSED] == counted[round] && refused_peak == counted[round], $sformatf(
            "refused IDs: round %0d counted %0d in a cycle of %0d, expected %0d",
            round,
            event_seen[EV_REFUSED],
            refused_peak,
            counted[round]
            ));
      check(count_open() == SLOTS && event_seen[EV_ACCEPTED] == 0, $sformatf(
            "refused IDs: round %0d opened an event", round));
    end
    drain();
  endtask

  // Refusals by the run bit of a header that carries the last refused ID count no second time,
  // also while an open event has that ID. Event 3000 opens on layers 0 to 3 and awaits 4 and 5.
  task automatic test_refused_open_id();
    int s;
    do_reset();
    clear_seen();
    all_hdr(3000, 6'b001111);
    tick(50);
    run = 1'b0;
    tick(60);
    hdr(5, 3001);  // skips 3000 and is refused as the next ID
    tick(40);
    hdr(5, 3000);  // refused as a jump while 3000 is open
    tick(10);
    hdr(5, 3000);
    tick(10);
    hdr(5, 3000);
    tick(30);
    hdr(4, 3000);
    tick(6);
    check(strobe_seen[5][CLS_SKIPPED] == 1, "refused open ID: layer 5 skips 3000");
    check(strobe_seen[5][CLS_REFUSED_HEADER] == 4, $sformatf(
          "refused open ID: layer 5 refused %0d headers, expected 4",
          strobe_seen[5][CLS_REFUSED_HEADER]
          ));
    check(event_seen[EV_REFUSED] == 2, $sformatf(
          "refused open ID: %0d refused IDs counted, expected 2", event_seen[EV_REFUSED]));
    check(event_seen[EV_ACCEPTED] == 1, "refused open ID: only 3000 opened");
    expect_event(3000, 6'b011111, "refused open ID");

    // Once the run bit is set the last refused ID opens as a jump, because 3000 is still open
    run = 1'b1;
    tick(4);
    clear_seen();
    hdr(5, 3000);
    tick(6);
    check(
        event_seen[EV_ACCEPTED] == 1 && event_seen[EV_ID_JUMP] == 1
          && strobe_seen[5][CLS_REFUSED_HEADER] == 0,
        "refused open ID: the last refused ID opens while an event has it");
    drain();

    // Layers 4 and 5 dead at the opening and live later, so 3100 never awaits them. The two
    // refuse 3100 in one cycle, twice.
    do_reset();
    active.dead_layers = 6'b110000;
    tick(2);
    clear_seen();
    all_hdr(3100, 6'b001111);
    tick(6);
    active.dead_layers = '0;
    tick(44);
    run = 1'b0;
    tick(60);
    hdr(5, 3101);
    tick(40);
    hdr(4, 3100);
    hdr(5, 3100);
    tick(10);
    hdr(4, 3100);
    hdr(5, 3100);
    tick(6);
    check(strobe_seen[4][CLS_REFUSED_HEADER] == 2 && strobe_seen[5][CLS_REFUSED_HEADER] == 3,
          $sformatf(
          "refused open ID, two layers: %0d and %0d refused headers, expected 2 and 3",
          strobe_seen[4][CLS_REFUSED_HEADER],
          strobe_seen[5][CLS_REFUSED_HEADER]
          ));
    check(event_seen[EV_REFUSED] == 2 && refused_peak == 1, $sformatf(
          "refused open ID, two layers: %0d refused IDs counted, %0d in a cycle, expected 2 and 1",
          event_seen[EV_REFUSED],
          refused_peak
          ));
    s = slot_of(3100);
    check(s != NO_EVENT && !input_closed[s] && joined[s] == 6'b001111,
          "refused open ID, two layers: 3100 open on layers 0 to 3");
    run = 1'b1;
    drain();
  endtask

  task automatic test_input_deadline();
    int s;
    do_reset();
    active.dead_layers = 6'b100000;
    active.input_deadline = 10'd200;
    tick(2);
    clear_seen();
    all_hdr(500, 6'b001111);
    tick(6);
    // The settings pass two stages more than the header
    active.dead_layers = '0;
    tick(2);
    hdr(5, 500);  // dead when the event opened: not live for it
    tick(6);
    all_trailer(6'b000111);
    tick(300);
    s = slot_of(500);
    check(s != NO_EVENT && input_closed[s], "deadline closed the input");
    expect_status(500, ST_INPUT_DEADLINE, 1, "deadline");
    check(strobe_seen[3][CLS_MISSING_TRAILER] == 1, "deadline: layer 3 lost its trailer");
    check(strobe_seen[4][CLS_SKIPPED] == 1, "deadline: silent layer 4 skipped");
    check(strobe_seen[5][CLS_DEAD_HEADER] == 0, "dead at opening, live now");
    check(slot_status[s].invalid_layers == 6'b011000, "invalid: 3 and 4, dead 5 excluded");
    drain();
    check(event_seen[EV_INPUT_DEADLINE] == 1, "deadline counted once");
  endtask

  task automatic test_flush();
    do_reset();
    for (int k = 0; k < 3; k++) begin
      all_hdr(600 + k);
      tick(4);
      if (k < 2) all_trailer();
      tick(140);
    end
    clear_seen();
    flush = 1'b1;
    tick(6);
    for (int s = 0; s < 3; s++) begin
      check(flushed[s] && abort_enc[s] && abort_comb[s] && abort_dup[s] && input_closed[s],
            $sformatf("slot %0d flushed and aborted", s));
    end
    check(layer_abort == '0, "aborts are pulses");
    for (int l = 0; l < LAYERS; l++) begin
      check(strobe_seen[l][CLS_MISSING_TRAILER] == 0, "flush counts no missing trailer");
    end
    // Stage deadline bits of flushed events are not kept or counted
    report[LAYERS] = '{
        valid: 1'b1,
        slot: 3'd0,
        status: 16'(1 << ST_ENC_DEADLINE),
        invalid: '0,
        count: '0
    };
    tick(3);
    check(!slot_status[0].status[ST_ENC_DEADLINE] && slot_status[0].status[ST_FLUSHED],
          "flushed event keeps no deadline bit");
    check(event_seen[EV_ENC_DEADLINE] == 0, "no deadline counted for a flushed event");
    // ID state survives: a lagging layer of 602 is stale
    clear_seen();
    hdr(4, 602);
    tick(6);
    check(strobe_seen[4][CLS_STALE_HEADER] == 1, "lagging header after flush is stale");
    drain();
    check(event_seen[EV_FLUSHED] == 3, "three flushed events counted");
    all_hdr(603);
    tick(6);
    expect_event(603, '1, "next event after flush");
    drain();
  endtask

  // Overlong flags ahead of leaves without a trailer: the input deadline, a later header and a
  // flush. A flag counts in the frame that the headers just ahead of it select.
  task automatic test_overlong_leave();
    do_reset();
    active.input_deadline = 10'd100;
    tick(2);
    clear_seen();

    // Layer 5 is closed by the input deadline
    all_hdr(800);
    tick(6);
    overlong_flag(5, 3'b001);
    all_trailer(6'b011111);
    tick(110);
    expect_status(800, ST_OVERLONG, 1, "overlong, then the input deadline");
    expect_status(800, ST_INPUT_DEADLINE, 1, "overlong, then the input deadline");
    expect_status(800, ST_LINK_ERROR, 0, "overlong, then the input deadline");

    // Layer 2 leaves by the header of the next event. A flag right behind that header belongs to
    // the new frame, which it does not mark.
    all_hdr(801);
    tick(6);
    overlong_flag(2, 3'b001);
    all_trailer(6'b111011);
    tick(4);
    hdr(2, 802);
    tick();
    overlong_flag(2, 3'b001);
    tick(6);
    expect_status(801, ST_OVERLONG, 1, "overlong, then a later header");
    expect_status(801, ST_LINK_ERROR, 1, "overlong, then a later header");
    expect_event(802, 6'b000100, "later header");
    expect_status(802, ST_OVERLONG, 0, "flag of the frame left behind");

    // A flag right behind a duplicate stays in its frame, then a flush
    all_hdr(802, 6'b111011);
    tick(6);
    hdr(0, 802);
    tick();
    overlong_flag(0, 3'b001);
    tick(6);
    expect_status(802, ST_OVERLONG, 1, "flag behind a duplicate");
    check(strobe_seen[0][CLS_DUP_HEADER] == 1, "duplicate counted");
    flush = 1'b1;
    tick(6);
    expect_status(802, ST_FLUSHED, 1, "overlong, then a flush");
    expect_status(802, ST_OVERLONG, 1, "overlong, then a flush");
    active = reset_active();
    drain();
  endtask

  // A flush spares the events whose output has started, also one that starts in the cycle in
  // which the flush arrives. The input of every busy event closes.
  task automatic test_flush_started();
    int slot_started;
    int slot_meet;
    int slot_waiting;
    do_reset();
    for (int k = 0; k < 4; k++) begin
      all_hdr(700 + k);
      tick(4);
      if (k < 3) all_trailer();
      tick(140);
    end
    slot_started = slot_of(700);
    slot_meet = slot_of(701);
    slot_waiting = slot_of(702);
    clear_seen();
    out_start_valid = 1'b1;
    out_start_slot  = SLOT_W'(slot_started);
    tick(5);
    // out sends the start of a first beat presented with the flush pulse a cycle later
    flush = 1'b1;
    tick();
    out_start_valid = 1'b1;
    out_start_slot  = SLOT_W'(slot_meet);
    tick(6);
    check(!flushed[slot_started] && !slot_status[slot_started].status[ST_FLUSHED],
          "event started before the flush is not flushed");
    check(!flushed[slot_meet] && !slot_status[slot_meet].status[ST_FLUSHED],
          "event started in the cycle of the flush is not flushed");
    check(flushed[slot_waiting] && slot_status[slot_waiting].status[ST_FLUSHED],
          "event waiting for its output is flushed");
    expect_status(703, ST_FLUSHED, 1, "event with a layer inside");
    check(input_closed[slot_of(703)], "input of the open event closed");
    // A flushed event that starts its trailer later stays flushed
    out_start_valid = 1'b1;
    out_start_slot  = SLOT_W'(slot_waiting);
    tick(6);
    check(flushed[slot_waiting], "flushed event stays flushed when its trailer starts");
    drain();
    check(event_seen[EV_FLUSHED] == 2, $sformatf(
          "flushed events counted %0d, expected 2", event_seen[EV_FLUSHED]));
  endtask

  // out closes an input that is still open when the trailer could leave. The layers that have
  // not left are invalid and nothing is counted. A trailer of the close's cycle still counts, a
  // header of that cycle finds its layer out of the event, and an input deadline of that cycle
  // closes the input first.
  task automatic test_out_close();
    int s;
    do_reset();
    clear_seen();
    all_hdr(900, 6'b001111);
    tick(6);
    all_trailer(6'b000011);
    tick(4);
    s = slot_of(900);
    close_input(s);
    tick();
    trailer(2);
    hdr(3, 901);
    tick(6);
    check(s != NO_EVENT && input_closed[s] && !input_settled[s], "closed by out, not settled");
    expect_status(900, ST_INPUT_DEADLINE, 0, "closed by out");
    check(slot_status[s].invalid_layers == 6'b111000, $sformatf(
          "closed by out: invalid %b, expected 111000", slot_status[s].invalid_layers));
    check(
        strobe_seen[3][CLS_MISSING_TRAILER] == 0 && strobe_seen[4][CLS_SKIPPED] == 0 &&
              strobe_seen[5][CLS_SKIPPED] == 0,
        "closed by out: nothing counted");
    expect_event(901, 6'b001000, "header in the cycle of the close");

    // A lane report in the last cycle it may come, then the slot settles
    while (closed_age[s] < INPUT_SETTLE - 5) tick();
    report[4] = '{
        valid: 1'b1,
        slot: SLOT_W'(s),
        status: 16'(1 << ST_FIFO_OVERFLOW),
        invalid: 6'b010000,
        count: '0
    };
    tick();
    check(!input_settled[s], "not settled while a lane may still report");
    while (!input_settled[s]) tick();
    expect_status(900, ST_FIFO_OVERFLOW, 1, "lane report before the settle");
    drain();

    // The input deadline and out's close in one cycle
    active.input_deadline = 10'd40;
    tick(2);
    clear_seen();
    all_hdr(910, 6'b000011);
    tick(6);
    trailer(0);
    tick(40 - 7);
    s = slot_of(910);
    close_input(s);
    tick();
    tick(6);
    expect_status(910, ST_INPUT_DEADLINE, 1, "deadline with out's close");
    check(strobe_seen[1][CLS_MISSING_TRAILER] == 1 && strobe_seen[2][CLS_SKIPPED] == 1,
          "deadline with out's close: the deadline counts");
    drain();
    check(event_seen[EV_INPUT_DEADLINE] == 1, "deadline with out's close counted at the release");
    active = reset_active();

    // The last layer's trailer closes the input while out's close is on its way
    active.dead_layers = 6'b111110;
    tick(4);
    clear_seen();
    hdr(0, 920);
    tick(6);
    s = slot_of(920);
    close_input(s);
    trailer(0);
    tick();
    tick(6);
    check(s != NO_EVENT && input_closed[s] && slot_status[s].invalid_layers == '0,
          "trailer ahead of out's close: layer valid");
    active = reset_active();
    drain();
  endtask

  // ==========================================================================
  // RANDOM TRAFFIC
  // ==========================================================================
  task automatic random_phase(int events, int mode, int stop_after = 0);
    longint start;
    longint cursor[LAYERS];
    int base_id;
    int id;
    layer_close_t verdict;
    start   = cycle + 10;
    base_id = $urandom_range(65535);
    foreach (cursor[l]) cursor[l] = cycle + 2;
    for (int e = 0; e < events; e++) begin
      int period = $urandom_range(99) < 80 ? EVENT_PERIOD : $urandom_range(250, 20);
      if ($urandom_range(99) < 3) base_id = $urandom_range(65535);
      start += period;
      for (int l = 0; l < LAYERS; l++) begin
        longint t = start + $urandom_range(mode == 1 ? 40 : 8);
        int dice = $urandom_range(999);
        if (t <= cursor[l]) t = cursor[l] + 1;
        id = (base_id + e) % 65536;
        if (dice < 30) continue;  // silent
        if (dice < 60) id = $urandom_range(65535);
        else if (dice < 90) id = (id + $urandom_range(3) - 1 + 65536) % 65536;
        plan[l][t] = '{kind: 1, id: id, verdict: '0};
        cursor[l]  = t;
        if ($urandom_range(99) < 4) begin
          t += $urandom_range(20, 1);
          plan[l][t] = '{kind: 1, id: id, verdict: '0};
          cursor[l]  = t;
        end
        if ($urandom_range(99) < 10) begin
          // An overlong flag, now and then right behind a header
          t += $urandom_range(99) < 20 ? $urandom_range(2, 1) : 2 + $urandom_range(150);
          verdict = '0;
          for (int frame = 0; frame < CLOSE_FRAMES; frame++) begin
            verdict.overlong[frame] = $urandom_range(99) < 60;
          end
          plan[l][t] = '{kind: 2, id: 0, verdict: verdict};
          cursor[l]  = t;
        end
        if ($urandom_range(99) >= 5) begin
          // Now and then right behind a header, with a verdict per frame
          t += $urandom_range(
              99
          ) < 10 ? $urandom_range(
              2, 1
          ) : 2 + $urandom_range(
              mode == 1 ? 200 : 130
          );
          verdict = '0;
          for (int frame = 0; frame < CLOSE_FRAMES; frame++) begin
            verdict.valid[frame] = frame == 0 || $urandom_range(99) < 80;
            verdict.good[frame]  = $urandom_range(99) >= 8;
          end
          plan[l][t] = '{kind: 2, id: 0, verdict: verdict};
          cursor[l]  = t;
        end
      end
    end

    stop_after = stop_after == 0 ? int'(start - cycle) + 300 : stop_after;
    for (int k = 0; k < stop_after && cycle < start + 300; k++) begin
      tick();
      if ($urandom_range(9999) < 8) flush = 1'b1;
      if ($urandom_range(9999) < 10) run = !run || ($urandom_range(3) != 0);
      if ($urandom_range(9999) < 10)
        active.dead_layers = $urandom_range(99) < 50 ? '0 : 6'(1 << $urandom_range(LAYERS - 1));
      if ($urandom_range(9999) < 10) active.input_deadline = 10'($urandom_range(400, 100));
      if ($urandom_range(9999) < 10) begin
        active.out_latency = early_due ? 10'($urandom_range(150, 60)) :
            10'($urandom_range(700, 200));
      end
      if ($urandom_range(9999) < 10) active.enc_deadline = 10'($urandom_range(600, 150));
      if ($urandom_range(9999) < 20) hold_release = $urandom_range(99) < 30 ? 995 : 0;
      if ($urandom_range(9999) < 20) encoder_stall = $urandom_range(99) < 15;
    end
  endtask

  // Random traffic from a power-up reset of one or two cycles, with resets of one to three
  // cycles in it, each at a random cycle of the traffic
  task automatic test_reset_short(int power_up_cycles);
    repeat (power_up_cycles) @(posedge clk);
    rst_n <= 1'b1;
    #1;
    idle_inputs();
    clear_seen();
    auto_downstream = 1'b1;
    random_phase(20, 0, 400);
    for (int round = 0; round < 12; round++) begin
      random_phase(20, round % 2, $urandom_range(100, 1500));
      reset_at_edge(round % 3 + 1);
      auto_downstream = 1'b1;
    end
    random_phase(40, 0);
    hold_release  = 0;
    encoder_stall = 1'b0;
    tick(2000);
    drain();
    check(resets[1] > 0 && resets[2] > 0 && resets[3] > 0, $sformatf(
          "resets of one, two and three cycles: %0d, %0d, %0d", resets[1], resets[2], resets[3]));
    check(event_seen[EV_ACCEPTED] > 0 && released > 0, $sformatf(
          "%0d events accepted, %0d released", event_seen[EV_ACCEPTED], released));
  endtask

  // The random phase must have reached every rule and closing path
  function automatic void report_traffic();
    int layer_total[CLS_COUNT_USED];
    int classes[] = '{
        CLS_DUP_HEADER,
        CLS_STALE_HEADER,
        CLS_ID_MISMATCH,
        CLS_REFUSED_HEADER,
        CLS_SKIPPED,
        CLS_DEAD_HEADER,
        CLS_MISSING_TRAILER
    };
    int events[] = '{
        EV_ACCEPTED,
        EV_REFUSED,
        EV_INPUT_DEADLINE,
        EV_FLUSHED,
        EV_ID_JUMP,
        EV_ENC_DEADLINE
    };
    foreach (layer_total[c]) layer_total[c] = 0;
    for (int l = 0; l < LAYERS; l++) begin
      for (int c = 0; c < CLS_COUNT_USED; c++) layer_total[c] += strobe_seen[l][c];
    end
    foreach (classes[k]) begin
      $display("random traffic: layer class %0d seen %0d times", classes[k],
               layer_total[classes[k]]);
      check(layer_total[classes[k]] > 0, $sformatf("layer class %0d never seen", classes[k]));
    end
    foreach (events[k]) begin
      $display("random traffic: event counter %0d seen %0d times", events[k],
               event_seen[events[k]]);
      check(event_seen[events[k]] > 0, $sformatf("event counter %0d never seen", events[k]));
    end
    $display("random traffic: %0d inputs closed by out", out_closes);
    check(out_closes > 0, "no input closed by out");
  endfunction

  // ==========================================================================
  // MAIN
  // ==========================================================================
  // Directed tests, then random traffic with a reset in it
  task automatic run_all();
    test_basic();
    test_duplicate_leave_join();
    test_trailer_window();
    test_restore();
    test_next_guard();
    test_stale_and_jump();
    test_last_id_after_mismatch();
    test_jump_after_restore();
    test_two_restores();
    test_boundaries();
    test_refusal();
    test_refused_ids();
    test_refused_open_id();
    test_input_deadline();
    test_flush();
    test_overlong_leave();
    test_flush_started();
    test_out_close();

    do_reset();
    clear_seen();
    auto_downstream = 1'b1;
    random_phase(300, 0);
    random_phase(150, 1);
    // Trailers due ahead of the input deadline, so that out closes open inputs
    active.out_latency = 10'd100;
    active.input_deadline = 10'd400;
    early_due = 1'b1;
    random_phase(100, 1);
    early_due = 1'b0;
    report_traffic();

    // Reset in mid-traffic, then a header from the first beat out of reset
    random_phase(40, 0, 3000);
    do_reset();
    clear_seen();
    all_hdr(4242);
    tick(RSP_LATENCY);
    check(hdr_rsp[0] == hdr_rsp_t'{valid: 1'b1, action: HDR_ENTER, slot: '0},
          "first header after reset opens slot 0");
    tick();
    check(event_seen[EV_ID_JUMP] == 0 && event_seen[EV_ACCEPTED] == 1,
          "first event after reset is accepted as next");
    auto_downstream = 1'b1;
    random_phase(100, 0);
    hold_release  = 0;
    encoder_stall = 1'b0;
    tick(2000);
    drain();
  endtask

  initial begin
    string test;
    int power_up_cycles;
    test = "all";
    power_up_cycles = 3;
    cycle = 0;
    checks = 0;
    errors = 0;
    hold_release = 0;
    encoder_stall = 1'b0;
    lane_report_rate = 20;
    idle_inputs();
    active = reset_active();
    run = 1'b1;
    void'($value$plusargs("TEST=%s", test));
    void'($value$plusargs("RESET_CYCLES=%d", power_up_cycles));

    if (test == "reset_short") begin
      test_reset_short(power_up_cycles);
    end else begin
      run_all();
    end

    check(open_seen.size() == 0, "every opened event was released");
    check(accepted == released, $sformatf("%0d events accepted, %0d released", accepted, released));
    if (errors == 0 && checks > 0) begin
      $display("%0d checks passed", checks);
      $display("TEST PASSED");
    end else begin
      $error("%0d of %0d checks failed", errors, checks);
      $display("TEST FAILED");
    end
    $finish;
  end

  initial begin
    #(WATCHDOG_CYCLES * 10);
    $error("watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
    $display("TEST FAILED");
    $finish;
  end

endmodule
