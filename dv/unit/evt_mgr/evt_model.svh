// Reference model of the event manager, written from the header and slot rules.
class evt_model;

  localparam int DEADLINE_MASK = (1 << ST_ENC_DEADLINE) | (1 << ST_COMB_DEADLINE)
      | (1 << ST_DUP_DEADLINE);
  // Headers, closes and the output start come from their senders' registers and are decided a
  // cycle after they reach the unit. The run bit and the flush pass two input stages. An
  // opening takes the settings of the cycle before its beat at the port, a cycle before the
  // header reaches the unit, so they pass three.
  localparam int DECIDE_DELAY = HDR_LATENCY - 2;
  localparam int CONFIG_DELAY = 2;
  localparam int ACTIVE_DELAY = 3;
  // A close decided in a step shows from the next one. Its port cycle is two cycles before the
  // step, and the slot shows settled a cycle before out may present the trailer.
  localparam int SETTLE_STEPS = INPUT_SETTLE - 3;

  typedef struct {
    hdr_req_t [LAYERS-1:0] req;
    layer_close_t [LAYERS-1:0] close;
    snapshot_t active;
    bit run;
    bit flush;
    bit start;
    int start_slot;
  } batch_t;

  // EVENTS
  bit busy[SLOTS];
  bit freed_now[SLOTS];  // released in this cycle, not yet free for an opening
  int event_id[SLOTS];
  longint t_open[SLOTS];
  snapshot_t snap[SLOTS];
  bit joined[SLOTS][LAYERS];
  bit left[SLOTS][LAYERS];
  bit skipped[SLOTS][LAYERS];
  bit good[SLOTS][LAYERS];
  bit bad[SLOTS][LAYERS];
  bit [STATUS_W-1:0] status[SLOTS];
  int roads[SLOTS];
  int combs[SLOTS];
  bit enc_done[SLOTS];
  bit comb_done[SLOTS];
  bit dup_done[SLOTS];
  bit flushed[SLOTS];
  bit started[SLOTS];  // output has started
  int closed_steps[SLOTS];  // steps ended with the input closed
  bit provisional[SLOTS];
  int opener[SLOTS];
  int expected_before[SLOTS];
  int order[$];
  int next_slot;

  // ID STATE
  int expected;
  bit any_open;
  int last_open_id;
  longint last_open_time;
  int last_refused;

  // LAYERS
  bit in_event[LAYERS];
  int layer_slot[LAYERS];
  int last_slot[LAYERS];
  int enter_id[LAYERS];
  int last_id[LAYERS];
  bit restarted[LAYERS][CLOSE_FRAMES];  // header k steps ago that was not a duplicate

  longint now;
  batch_t pipe[$];
  batch_t config_pipe[$];
  snapshot_t active_pipe[$];
  stage_report_t [LAYERS+2:0] report_delayed;
  bit release_delayed;
  int release_slot_delayed;
  bit out_close_delayed;
  int out_close_slot_delayed;

  // PREDICTED OUTPUTS
  hdr_rsp_t rsp[LAYERS];
  bit layer_abort[LAYERS];
  layer_strobes_t layer_strobe[LAYERS];
  bit [EV_STROBES-1:0] event_strobe;
  int refused_count;  // refused IDs, a repeat of the last one not counted
  int hwm_latency;

  // The encoder and comb reserves of a late-closed event as they stood after this edge and the
  // two before, with the opening time of the event they were worked out for
  bit enc_reserve_back[3][SLOTS];
  bit comb_reserve_back[3][SLOTS];
  longint reserve_open[3][SLOTS];

  // Accepted events in opening order, as slot and ID
  int opened_slot[$];
  int opened_id[$];

  function new();
    reset('0);
  endfunction

  // Takes the settings that the unit sees in the reset cycle
  function void reset(snapshot_t active);
    foreach (busy[s]) begin
      busy[s] = 0;
      flushed[s] = 0;
      started[s] = 0;
      provisional[s] = 0;
      closed_steps[s] = 0;
    end
    order.delete();
    foreach (enc_reserve_back[k, s]) enc_reserve_back[k][s] = 0;
    foreach (comb_reserve_back[k, s]) comb_reserve_back[k][s] = 0;
    next_slot = 0;
    expected = -1;
    any_open = 0;
    last_open_id = 0;
    last_open_time = 0;
    last_refused = -1;
    foreach (in_event[l]) begin
      in_event[l] = 0;
      layer_slot[l] = 0;
      last_slot[l] = -1;
      enter_id[l] = -1;
      last_id[l] = -1;
      foreach (restarted[l][k]) restarted[l][k] = 0;
    end
    now = 0;
    pipe.delete();
    config_pipe.delete();
    active_pipe.delete();
    repeat (ACTIVE_DELAY) active_pipe.push_back(active);
    report_delayed = '0;
    release_delayed = 0;
    release_slot_delayed = 0;
    out_close_delayed = 0;
    out_close_slot_delayed = 0;
    clear_outputs();
  endfunction

  function void clear_outputs();
    foreach (rsp[l]) begin
      rsp[l] = '0;
      layer_abort[l] = 0;
      layer_strobe[l] = '0;
    end
    event_strobe  = '0;
    refused_count = 0;
    hwm_latency   = 0;
  endfunction

  // QUERIES
  function bit live(int s, int l);
    return !snap[s].dead_layers[l];
  endfunction

  function bit input_open(int s);
    if (!busy[s]) return 0;
    for (int l = 0; l < LAYERS; l++) begin
      if (live(s, l) && !left[s][l] && !skipped[s][l]) return 1;
    end
    return 0;
  endfunction

  function bit awaits(int s, int l);
    return busy[s] && live(s, l) && !joined[s][l] && !left[s][l] && !skipped[s][l];
  endfunction

  function int age(int s);
    return int'(now - t_open[s]);
  endfunction

  // HEADER RULES
  function void drop(int l);
    rsp[l] = '{valid: 1'b1, action: HDR_DROP, slot: '0};
  endfunction

  function void leave_by_header(int l);
    int s = layer_slot[l];
    left[s][l] = 1;
    status[s][ST_LINK_ERROR] = 1;
    in_event[l] = 0;
  endfunction

  function void enter(int l, int s, int id, bit wrong_id);
    joined[s][l] = 1;
    in_event[l] = 1;
    layer_slot[l] = s;
    last_slot[l] = s;
    enter_id[l] = id;
    last_id[l] = event_id[s];
    provisional[s] = 0;
    if (wrong_id) begin
      bad[s][l] = 1;
      status[s][ST_ID_MISMATCH] = 1;
      layer_strobe[l][CLS_ID_MISMATCH] = 1;
    end
    rsp[l] = '{valid: 1'b1, action: HDR_ENTER, slot: SLOT_W'(s)};
  endfunction

  function void open_event(int l, int id, bit jump, bit run, snapshot_t active);
    int s = next_slot;
    bit id_open = 0;
    bit again;
    foreach (order[k]) begin
      if (input_open(order[k]) && event_id[order[k]] == id) id_open = 1;
    end
    again = last_refused == id && !id_open;
    if (busy[s] || freed_now[s] || !run || again) begin
      layer_strobe[l][CLS_REFUSED_HEADER] = 1;
      if (last_refused != id) refused_count++;
      expected = (id + 1) % 65536;
      last_refused = id;
      drop(l);
      return;
    end
    busy[s] = 1;
    event_id[s] = id;
    t_open[s] = now;
    snap[s] = active;
    for (int k = 0; k < LAYERS; k++) begin
      joined[s][k] = 0;
      left[s][k] = 0;
      skipped[s][k] = 0;
      good[s][k] = 0;
      bad[s][k] = 0;
    end
    status[s] = '0;
    status[s][ST_ID_JUMP] = jump;
    roads[s] = 0;
    combs[s] = 0;
    enc_done[s] = 0;
    comb_done[s] = 0;
    dup_done[s] = 0;
    flushed[s] = 0;
    started[s] = 0;
    order.push_back(s);
    next_slot = (next_slot + 1) % SLOTS;
    opener[s] = l;
    expected_before[s] = expected;
    expected = (id + 1) % 65536;
    any_open = 1;
    last_open_id = id;
    last_open_time = now;
    event_strobe[EV_ACCEPTED] = 1;
    if (jump) event_strobe[EV_ID_JUMP] = 1;
    enter(l, s, id, 0);
    provisional[s] = jump;
    opened_slot.push_back(s);
    opened_id.push_back(id);
  endfunction

  function void header(int l, int id, bit run, snapshot_t active);
    int s;
    int found;
    bit any_await;

    // Rule 0: dead layer
    if (active.dead_layers[l]) begin
      layer_strobe[l][CLS_DEAD_HEADER] = 1;
      if (in_event[l]) leave_by_header(l);
      drop(l);
      return;
    end

    // Rule 1: inside an event
    if (in_event[l]) begin
      s = layer_slot[l];
      if (id == event_id[s] || id == enter_id[l]) begin
        layer_strobe[l][CLS_DUP_HEADER] = 1;
        rsp[l] = '{valid: 1'b1, action: HDR_DUPLICATE, slot: SLOT_W'(s)};
        return;
      end
      leave_by_header(l);
    end

    // Rule 2: join an awaiting event with this ID, skipping older ones
    found = -1;
    foreach (order[k]) begin
      if (found < 0 && awaits(order[k], l) && event_id[order[k]] == id) found = k;
    end
    if (found >= 0) begin
      for (int k = 0; k < found; k++) begin
        if (awaits(order[k], l)) begin
          skipped[order[k]][l] = 1;
          layer_strobe[l][CLS_SKIPPED] = 1;
        end
      end
      enter(l, order[found], id, 0);
      return;
    end

    // Rule 3: restore a provisional jump
    if (order.size() > 0) begin
      s = order[$];
      if (provisional[s] && awaits(s, l) && id == expected_before[s]) begin
        event_id[s] = id;
        bad[s][opener[s]] = 1;
        status[s][ST_ID_MISMATCH] = 1;
        status[s][ST_ID_JUMP] = 0;
        layer_strobe[opener[s]][CLS_ID_MISMATCH] = 1;
        if (last_slot[opener[s]] == s) last_id[opener[s]] = id;
        expected = (id + 1) % 65536;
        last_open_id = id;
        enter(l, s, id, 0);
        return;
      end
    end

    // Rule 4: stale
    if (id == last_id[l] || (any_open && now - last_open_time < EVENT_PERIOD
        && ((last_open_id - id + 65536) % 65536) <= 8)) begin
      layer_strobe[l][CLS_STALE_HEADER] = 1;
      drop(l);
      return;
    end

    any_await = 0;
    foreach (order[k]) any_await |= awaits(order[k], l);

    // Rule 5: next
    if (expected < 0 || id == expected) begin
      if (!(any_await && any_open && now - last_open_time < 100)) begin
        foreach (order[k]) begin
          if (awaits(order[k], l)) begin
            skipped[order[k]][l] = 1;
            layer_strobe[l][CLS_SKIPPED] = 1;
          end
        end
        open_event(l, id, 0, run, active);
        return;
      end
    end

    // Rule 6: corrupted ID of the oldest awaiting event
    if (any_await) begin
      foreach (order[k]) begin
        if (awaits(order[k], l)) begin
          enter(l, order[k], id, 1);
          return;
        end
      end
    end

    // Rule 7: jump
    open_event(l, id, 1, run, active);
  endfunction

  // OTHER INPUTS
  // The close counts in the frame of the newest header of the last CLOSE_FRAMES - 1 cycles that
  // was not a duplicate, or in frame 0 without one. An overlong flag is picked the same way and
  // marks the event the layer is in.
  function void close(int l, layer_close_t c);
    int s;
    int frame = 0;
    for (int k = CLOSE_FRAMES - 1; k >= 1; k--) begin
      if (restarted[l][k]) frame = k;
    end
    if (!in_event[l]) return;
    s = layer_slot[l];
    if (c.overlong[frame]) status[s][ST_OVERLONG] = 1;
    if (!c.valid[frame]) return;
    in_event[l] = 0;
    left[s][l]  = 1;
    good[s][l]  = c.good[frame];
    if (!c.good[frame]) status[s][ST_LINK_ERROR] = 1;
  endfunction

  function void abort_layers(int s);
    for (int l = 0; l < LAYERS; l++) begin
      if (in_event[l] && layer_slot[l] == s) begin
        in_event[l] = 0;
        layer_abort[l] = 1;
      end
    end
  endfunction

  function void input_deadline(int s);
    if (!busy[s] || flushed[s] || !input_open(s) || age(s) < snap[s].input_deadline) return;
    status[s][ST_INPUT_DEADLINE] = 1;
    for (int l = 0; l < LAYERS; l++) begin
      if (live(s, l) && !left[s][l] && !skipped[s][l]) begin
        if (joined[s][l]) begin
          left[s][l] = 1;
          layer_strobe[l][CLS_MISSING_TRAILER] = 1;
        end else begin
          skipped[s][l] = 1;
          layer_strobe[l][CLS_SKIPPED] = 1;
        end
      end
    end
    abort_layers(s);
  endfunction

  // Every busy input closes, and the events whose output has not started are flushed
  function void flush();
    foreach (order[k]) begin
      int s = order[k];
      if (!started[s]) begin
        flushed[s] = 1;
        status[s] &= ~STATUS_W'(DEADLINE_MASK);
        status[s][ST_FLUSHED] = 1;
      end
      for (int l = 0; l < LAYERS; l++) begin
        if (live(s, l) && !left[s][l] && !skipped[s][l]) begin
          if (joined[s][l]) left[s][l] = 1;
          else skipped[s][l] = 1;
        end
      end
      abort_layers(s);
    end
  endfunction

  // out closes an input that is still open when the trailer could leave: the layers that have
  // not left are out of the event, with nothing counted and no status bit
  function void out_close(int s);
    if (!busy[s]) return;
    for (int l = 0; l < LAYERS; l++) begin
      if (live(s, l) && !left[s][l] && !skipped[s][l]) begin
        if (joined[s][l]) left[s][l] = 1;
        else skipped[s][l] = 1;
      end
    end
    abort_layers(s);
  endfunction

  function void report(int r, stage_report_t rep);
    int s = rep.slot;
    bit [STATUS_W-1:0] bits;
    if (!busy[s]) return;
    bits = rep.status;
    if (flushed[s]) bits &= ~STATUS_W'(DEADLINE_MASK);
    status[s] |= bits;
    for (int l = 0; l < LAYERS; l++) begin
      if (rep.invalid[l]) bad[s][l] = 1;
    end
    if (r == LAYERS) begin
      roads[s] = rep.count % 512;
      enc_done[s] = 1;
      if (rep.status[ST_ENC_DEADLINE] && !flushed[s]) event_strobe[EV_ENC_DEADLINE] = 1;
    end
    if (r == LAYERS + 1) begin
      combs[s] = rep.count;
      comb_done[s] = 1;
      if (rep.status[ST_COMB_DEADLINE] && !flushed[s]) event_strobe[EV_COMB_DEADLINE] = 1;
    end
    if (r == LAYERS + 2) begin
      // out counts dup deadlines at the trailer
      dup_done[s] = 1;
    end
  endfunction

  function void release_slot(int s);
    if (!busy[s]) return;
    freed_now[s] = 1;
    hwm_latency  = age(s) > 65535 ? 65535 : age(s);
    if (flushed[s]) event_strobe[EV_FLUSHED] = 1;
    if (status[s][ST_INPUT_DEADLINE]) event_strobe[EV_INPUT_DEADLINE] = 1;
    busy[s] = 0;
    flushed[s] = 0;
    started[s] = 0;
    provisional[s] = 0;
    void'(order.pop_front());
  endfunction

  // One clock edge. Headers, closes and output starts act DECIDE_DELAY cycles after they are
  // presented, configuration and flush CONFIG_DELAY cycles after, reports and releases one cycle
  // after. Release, trailers, output start, flush, deadlines and reports come before the headers
  // of the same cycle.
  function void step(batch_t now_inputs, stage_report_t [LAYERS+2:0] rep, bit rel_valid,
                     int rel_slot, bit close_valid, int close_slot);
    batch_t b;
    batch_t c;
    b.req = '0;
    b.close = '0;
    b.active = '0;
    b.run = 0;
    b.flush = 0;
    b.start = 0;
    b.start_slot = 0;
    clear_outputs();
    c = b;
    pipe.push_back(now_inputs);
    config_pipe.push_back(now_inputs);
    active_pipe.push_back(now_inputs.active);
    if (pipe.size() > DECIDE_DELAY) b = pipe.pop_front();
    if (config_pipe.size() > CONFIG_DELAY) c = config_pipe.pop_front();
    b.active = active_pipe.pop_front();
    b.run = c.run;
    b.flush = c.flush;
    foreach (freed_now[s]) freed_now[s] = 0;
    if (release_delayed) release_slot(release_slot_delayed);
    for (int l = 0; l < LAYERS; l++) begin
      close(l, b.close[l]);
    end
    // A layer whose trailer closes it in the cycle of the release is not aborted
    if (release_delayed) abort_layers(release_slot_delayed);
    if (b.start && busy[b.start_slot]) started[b.start_slot] = 1;
    if (b.flush) flush();
    foreach (busy[s]) input_deadline(s);
    if (out_close_delayed) out_close(out_close_slot_delayed);
    for (int r = 0; r < LAYERS + 3; r++) begin
      if (report_delayed[r].valid) report(r, report_delayed[r]);
    end
    for (int l = 0; l < LAYERS; l++) begin
      if (b.req[l].valid) header(l, b.req[l].id, b.run, b.active);
      for (int k = CLOSE_FRAMES - 1; k >= 2; k--) restarted[l][k] = restarted[l][k-1];
      restarted[l][1] = b.req[l].valid && rsp[l].action != HDR_DUPLICATE;
    end
    report_delayed = rep;
    release_delayed = rel_valid;
    release_slot_delayed = rel_slot;
    out_close_delayed = close_valid;
    out_close_slot_delayed = close_slot;
    foreach (busy[s]) closed_steps[s] = busy[s] && !input_open(s) ? closed_steps[s] + 1 : 0;
    now++;
    foreach (busy[s]) begin
      for (int k = 2; k > 0; k--) begin
        enc_reserve_back[k][s] = enc_reserve_back[k-1][s];
        comb_reserve_back[k][s] = comb_reserve_back[k-1][s];
        reserve_open[k][s] = reserve_open[k-1][s];
      end
      enc_reserve_back[0][s] = reserve_due(s, eam_pkg::ENC_RESERVE, snap[s].enc_deadline);
      comb_reserve_back[0][s] = reserve_due(s, eam_pkg::COMB_RESERVE, snap[s].comb_deadline);
      reserve_open[0][s] = t_open[s];
    end
  endfunction

  // OUTPUT VIEWS, as they stand after the edge
  function bit due(int s);
    return busy[s] && (age(s) + eam_pkg::DUE_LEAD >= snap[s].out_latency);
  endfunction

  function bit settled(int s);
    return busy[s] && !input_open(s) && closed_steps[s] >= SETTLE_STEPS;
  endfunction

  function bit stage_abort(int s, int deadline, bit done);
    return busy[s] && (flushed[s] || (!done && age(s) >= deadline));
  endfunction

  // A late-closed event yields the encoder and comb once the event opened next is within the
  // stage's reserve of the earlier event's deadline of that stage. The unit compares a cycle
  // ahead and registers the result.
  function bit reserve_due(int s, int reserve, int deadline);
    int next = -1;
    if (!busy[s] || !status[s][ST_INPUT_DEADLINE]) return 0;
    foreach (busy[n]) begin
      if (busy[n] && t_open[n] > t_open[s] && (next < 0 || t_open[n] < t_open[next])) next = n;
    end
    return next >= 0 && age(next) + reserve + 1 >= deadline;
  endfunction

  function bit enc_abort(int s);
    return stage_abort(s, snap[s].enc_deadline, enc_done[s]) ||
        (busy[s] && !enc_done[s] && enc_reserve_back[2][s] && reserve_open[2][s] == t_open[s]);
  endfunction

  function bit comb_abort(int s);
    return stage_abort(s, snap[s].comb_deadline, comb_done[s]) ||
        (busy[s] && !comb_done[s] && comb_reserve_back[2][s] && reserve_open[2][s] == t_open[s]);
  endfunction

  function bit [LAYERS-1:0] invalid_layers(int s);
    bit [LAYERS-1:0] v = '0;
    for (int l = 0; l < LAYERS; l++) v[l] = live(s, l) && !(good[s][l] && !bad[s][l]);
    return v;
  endfunction

  function bit [LAYERS-1:0] joined_mask(int s);
    bit [LAYERS-1:0] v = '0;
    for (int l = 0; l < LAYERS; l++) v[l] = joined[s][l];
    return v;
  endfunction

  function int busy_count();
    int n = 0;
    foreach (busy[s]) n += busy[s];
    return n;
  endfunction

endclass
