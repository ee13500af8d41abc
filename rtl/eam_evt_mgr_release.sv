// Release and deadlines of the event manager: slot ages, due levels and stage aborts.
module eam_evt_mgr_release
  import eam_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    // Release from out
    input  logic                                  i_release_valid,
    input  logic      [    SLOT_W-1:0]            i_release_slot,
    input  logic      [     SLOTS-1:0]            i_release_hot,
    // Slot table, registered and ahead of the header rules
    input  logic      [     SLOTS-1:0]            i_busy,
    input  logic      [     SLOTS-1:0]            i_flushed,
    input  logic      [     SLOTS-1:0]            i_input_deadline,
    input  snapshot_t [     SLOTS-1:0]            i_snapshot,
    input  logic      [     SLOTS-1:0]            i_busy_pre,
    input  logic      [     SLOTS-1:0]            i_flushed_pre,
    input  logic      [     SLOTS-1:0]            i_enc_done_pre,
    input  logic      [     SLOTS-1:0]            i_comb_done_pre,
    input  logic      [     SLOTS-1:0]            i_dup_done_pre,
    // Opening
    input  snapshot_t                             i_active,
    input  logic      [     SLOTS-1:0]            i_opened,
    // Release and deadlines
    output logic      [     SLOTS-1:0]            o_released,
    output logic      [    SLOT_W-1:0]            o_oldest_slot,
    output logic      [     SLOTS-1:0][SLOTS-1:0] o_older,
    output logic      [     SLOTS-1:0]            o_input_due,
    output logic      [     SLOTS-1:0]            o_due,
    output logic      [     SLOTS-1:0]            o_abort_enc,
    output logic      [     SLOTS-1:0]            o_abort_comb,
    output logic      [     SLOTS-1:0]            o_abort_dup,
    // Counters
    output logic      [EV_STROBES-1:0]            o_event_strobe,
    output logic      [          15:0]            o_hwm_latency
);

  localparam int AGE_W = 16;
  localparam int HWM_W = 16;

  // ==========================================================================
  // SIGNALS
  // ==========================================================================
  logic [SLOT_W-1:0] oldest_slot_r, oldest_slot_nxt;
  logic [SLOTS-1:0][SLOTS-1:0] older_r, older_nxt;  // older_r[s][t]: slot t is older than slot s
  logic [SLOTS-1:0][AGE_W-1:0] age_r, age_nxt;
  logic [SLOTS-1:0] due_r, due_nxt;
  logic [SLOTS-1:0] input_due_r, input_due_nxt;  // age has reached the input deadline
  logic [SLOTS-1:0] abort_enc_r, abort_enc_nxt;
  logic [SLOTS-1:0] abort_comb_r, abort_comb_nxt;
  logic [SLOTS-1:0] abort_dup_r, abort_dup_nxt;
  logic [SLOTS-1:0] enc_reserve_r, enc_reserve_nxt;  // the next event claims the encoder
  logic [SLOTS-1:0] comb_reserve_r, comb_reserve_nxt;  // and comb
  logic [HWM_W-1:0] hwm_latency_r, hwm_latency_nxt;

  logic [SLOTS-1:0] released;
  logic [EV_STROBES-1:0] event_strobe;
  logic unused_fields;

  // Ages and levels of the slots as they stand ahead of the header rules, and of an opening
  logic [SLOTS-1:0][AGE_W-1:0] held_age;
  logic [SLOTS-1:0] held_due;
  logic [SLOTS-1:0] held_input_due;
  logic [SLOTS-1:0] held_abort_enc;
  logic [SLOTS-1:0] held_abort_comb;
  logic [SLOTS-1:0] held_abort_dup;
  logic open_due;
  logic open_input_due;
  logic open_abort_enc;
  logic open_abort_comb;
  logic open_abort_dup;

  function automatic logic [SLOTS-1:0][SLOTS-1:0] older_from(input logic [SLOT_W-1:0] oldest);
    logic [SLOTS-1:0][SLOTS-1:0] older;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int other = 0; other < SLOTS; other++) begin
        older[slot][other] = SLOT_W'(other - oldest) < SLOT_W'(slot - oldest);
      end
    end
    return older;
  endfunction

  function automatic logic [AGE_W-1:0] age_step(input logic [AGE_W-1:0] age);
    return (&age) ? age : age + 1'b1;
  endfunction

  // ==========================================================================
  // RELEASE
  // ==========================================================================
  // Flush and input deadline closures are counted here, so a flush of eight events counts
  // eight on a one-bit strobe.
  always_comb begin
    hwm_latency_nxt = '0;
    event_strobe = '0;
    oldest_slot_nxt = oldest_slot_r;
    released = i_release_hot & i_busy;
    if (i_release_valid && i_busy[i_release_slot]) begin
      hwm_latency_nxt = age_r[i_release_slot];
      event_strobe[EV_FLUSHED] = i_flushed[i_release_slot];
      event_strobe[EV_INPUT_DEADLINE] = i_input_deadline[i_release_slot];
      oldest_slot_nxt = oldest_slot_r + 1'b1;
    end
  end

  // Age order of the slots, registered so that the header rules find it ready
  assign older_nxt = older_from(oldest_slot_nxt);

  // ==========================================================================
  // RESERVE FOR THE NEXT EVENT
  // ==========================================================================
  // Slots open in turn, so the event opened right after a slot's own sits in the slot after it.
  // The compares take only registers and are registered themselves, off the header rules. One
  // is added for the register, so the abort rises a cycle after the exact rule.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [SLOT_W-1:0] next;
      logic late;
      next = SLOT_W'(slot) + 1'b1;
      late = i_busy[slot] && i_input_deadline[slot] && i_busy[next] && older_r[next][slot];
      enc_reserve_nxt[slot] = late && {1'b0, age_r[next]} + (AGE_W + 1)'(ENC_RESERVE + 1)
          >= (AGE_W + 1)'(i_snapshot[slot].enc_deadline);
      comb_reserve_nxt[slot] = late && {1'b0, age_r[next]} + (AGE_W + 1)'(COMB_RESERVE + 1)
          >= (AGE_W + 1)'(i_snapshot[slot].comb_deadline);
    end
  end

  // ==========================================================================
  // AGES AND LEVELS
  // ==========================================================================
  // Ages and levels are worked out for both outcomes, because only an opening in the header
  // rules changes them. That keeps the compares off the header chain.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      held_age[slot] = i_busy_pre[slot] ? age_step(age_r[slot]) : '0;
      held_due[slot] = i_busy_pre[slot] && {1'b0, held_age[slot]} + (AGE_W + 1)'(DUE_LEAD)
          >= (AGE_W + 1)'(i_snapshot[slot].out_latency);
      held_input_due[slot] = i_busy_pre[slot]
          && held_age[slot] >= AGE_W'(i_snapshot[slot].input_deadline);
      held_abort_enc[slot] = i_busy_pre[slot] && (i_flushed_pre[slot] || (!i_enc_done_pre[slot]
          && (held_age[slot] >= AGE_W'(i_snapshot[slot].enc_deadline) || enc_reserve_r[slot])));
      held_abort_comb[slot] = i_busy_pre[slot] && (i_flushed_pre[slot] || (!i_comb_done_pre[slot]
          && (held_age[slot] >= AGE_W'(i_snapshot[slot].comb_deadline) || comb_reserve_r[slot])));
      held_abort_dup[slot] = i_busy_pre[slot] && (i_flushed_pre[slot] || (!i_dup_done_pre[slot]
          && held_age[slot] >= AGE_W'(i_snapshot[slot].dup_deadline)));
    end
    open_due = (AGE_W + 1)'(1 + DUE_LEAD) >= (AGE_W + 1)'(i_active.out_latency);
    open_input_due = AGE_W'(1) >= AGE_W'(i_active.input_deadline);
    open_abort_enc = AGE_W'(1) >= AGE_W'(i_active.enc_deadline);
    open_abort_comb = AGE_W'(1) >= AGE_W'(i_active.comb_deadline);
    open_abort_dup = AGE_W'(1) >= AGE_W'(i_active.dup_deadline);
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (i_opened[slot]) begin
        age_nxt[slot] = AGE_W'(1);
        due_nxt[slot] = open_due;
        input_due_nxt[slot] = open_input_due;
        abort_enc_nxt[slot] = open_abort_enc;
        abort_comb_nxt[slot] = open_abort_comb;
        abort_dup_nxt[slot] = open_abort_dup;
      end else begin
        age_nxt[slot] = held_age[slot];
        due_nxt[slot] = held_due[slot];
        input_due_nxt[slot] = held_input_due[slot];
        abort_enc_nxt[slot] = held_abort_enc[slot];
        abort_comb_nxt[slot] = held_abort_comb[slot];
        abort_dup_nxt[slot] = held_abort_dup[slot];
      end
    end
  end

  // Fields of the snapshot that other stages read
  always_comb begin
    unused_fields = ^{i_active.majority, i_active.dead_layers, i_active.bank_enable,
        i_active.chi2_cut, i_active.chi2_cut_5p, i_active.dup_threshold, i_active.count_freeze,
        i_active.count_clear, i_active.filter_enable};
    for (int slot = 0; slot < SLOTS; slot++) begin
      unused_fields = unused_fields ^ (^{i_snapshot[slot].majority, i_snapshot[slot].dead_layers,
          i_snapshot[slot].bank_enable, i_snapshot[slot].chi2_cut, i_snapshot[slot].chi2_cut_5p,
          i_snapshot[slot].dup_threshold, i_snapshot[slot].count_freeze,
          i_snapshot[slot].count_clear, i_snapshot[slot].filter_enable});
    end
  end

  // ==========================================================================
  // STATE
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oldest_slot_r <= '0;
      older_r <= older_from('0);
      age_r <= '0;
      due_r <= '0;
      input_due_r <= '0;
      abort_enc_r <= '0;
      abort_comb_r <= '0;
      abort_dup_r <= '0;
      enc_reserve_r <= '0;
      comb_reserve_r <= '0;
      hwm_latency_r <= '0;
    end else begin
      oldest_slot_r <= oldest_slot_nxt;
      older_r <= older_nxt;
      age_r <= age_nxt;
      due_r <= due_nxt;
      input_due_r <= input_due_nxt;
      abort_enc_r <= abort_enc_nxt;
      abort_comb_r <= abort_comb_nxt;
      abort_dup_r <= abort_dup_nxt;
      enc_reserve_r <= enc_reserve_nxt;
      comb_reserve_r <= comb_reserve_nxt;
      hwm_latency_r <= hwm_latency_nxt;
    end
  end

  // ==========================================================================
  // OUTPUTS
  // ==========================================================================
  assign o_released = released;
  assign o_oldest_slot = oldest_slot_r;
  assign o_older = older_r;
  assign o_input_due = input_due_r;
  assign o_due = due_r;
  assign o_abort_enc = abort_enc_r;
  assign o_abort_comb = abort_comb_r;
  assign o_abort_dup = abort_dup_r;
  assign o_event_strobe = event_strobe;
  assign o_hwm_latency = hwm_latency_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // Slots are released once each, oldest first
  a_release_oldest :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_release_valid |-> i_busy[i_release_slot] && i_release_slot == oldest_slot_r);

  // The registered age order follows the oldest slot
  a_older_follows :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) older_r == older_from(
      oldest_slot_r
  ));

  // Aborts and levels are held only for busy slots
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_checks
    a_idle_quiet :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) !i_busy[slot] |-> !due_r[slot] && !abort_enc_r[slot] && !abort_comb_r[slot] &&
        !abort_dup_r[slot] && age_r[slot] == '0);

    localparam int NEXT = (slot + 1) % SLOTS;

    // The encoder and comb are cut at their deadlines, or early for the event opened after a
    // late-closed one
    a_enc_abort_cause :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) abort_enc_r[slot] |-> i_flushed[slot] || age_r[slot] >= AGE_W'(i_snapshot[slot].enc_deadline)
        || (i_input_deadline[slot] && i_busy[NEXT] && older_r[NEXT][slot] && {1'b0, age_r[NEXT]} +
            (AGE_W + 1)'(ENC_RESERVE) >= (AGE_W + 1)'(i_snapshot[slot].enc_deadline)));

    a_comb_abort_cause :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) abort_comb_r[slot] |-> i_flushed[slot] ||
        age_r[slot] >= AGE_W'(i_snapshot[slot].comb_deadline) ||
        (i_input_deadline[slot] && i_busy[NEXT] && older_r[NEXT][slot] && {1'b0, age_r[NEXT]} +
         (AGE_W + 1)'(COMB_RESERVE) >= (AGE_W + 1)'(i_snapshot[slot].comb_deadline)));
  end
`endif

endmodule
