// Unit test of one layer link against the beat-level model, with a scripted header decider.
module tb_eam_link_rx;

  import eam_pkg::*;
  import link_rx_tb_pkg::*;
  import link_rx_tb_stim::*;

  localparam int DRAIN_CYCLES = 64;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int RANDOM_PHASES = 6;
  localparam int RANDOM_EVENTS = 150;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic clk;
  logic rst_n;
  logic tvalid;
  logic tready;
  logic [STUB_W-1:0] tdata;
  logic [1:0] tuser;
  logic tlast;
  hdr_req_t hdr_req;
  hdr_rsp_t hdr_rsp;
  layer_close_t close;
  logic abort;
  link_token_t token;
  layer_strobes_t strobe;

  eam_link_rx u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_tvalid(tvalid),
      .o_tready(tready),
      .i_tdata(tdata),
      .i_tuser(tuser),
      .i_tlast(tlast),
      .o_hdr_req(hdr_req),
      .i_hdr_rsp(hdr_rsp),
      .o_close(close),
      .i_abort(abort),
      .o_token(token),
      .o_strobe(strobe)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // CHECKING
  // ==========================================================================
  int errors;
  int checks;
  int tokens_checked;
  int plain_checked;
  int merged_checked;
  int token_latency;
  int closes_checked;
  int overlong_checked;
  int strobes_checked;
  longint cycle_count;

  always @(posedge clk) begin
    cycle_count++;
    if (cycle_count > longint'(WATCHDOG_CYCLES)) begin
      $error("watchdog: %0d cycles", cycle_count);
      $display("TEST FAILED");
      $finish;
    end
  end

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // ==========================================================================
  // RESET
  // ==========================================================================
  // Random beats are offered during reset and must not be taken
  task automatic apply_reset(input int cycles);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      tvalid  = 1'b1;
      tuser   = 2'($urandom_range(3));
      tdata   = $urandom();
      tlast   = 1'($urandom_range(1));
      hdr_rsp = '0;
      abort   = 1'b0;
      @(negedge clk);
      check(!tready, "tready high in reset");
      if (cycle > 0) begin
        check(!hdr_req.valid && close.valid == '0, "request or close in reset");
        check(!token.valid && strobe == '0, "token or strobe in reset");
      end
      @(posedge clk);
      #1;
    end
    rst_n  = 1'b1;
    tvalid = 1'b0;
  endtask

  // ==========================================================================
  // CLOSES
  // ==========================================================================
  // The close of cycle x in the frame that the answers to the headers of cycles x - 1 to
  // x - LATENCY + 1 select: that of the newest header not answered as a duplicate, or the
  // frame before them
  function automatic exp_close_t close_in_frame(input layer_close_t sent[], input bit restarted[],
                                                input int x);
    int frame = 0;
    for (int back = LATENCY - 1; back >= 1; back--) begin
      if (x - back >= 0 && restarted[x-back]) begin
        frame = back;
      end
    end
    return
    '{valid: sent[x].valid[frame], good: sent[x].good[frame], overlong: sent[x].overlong[frame]}
    ;
  endfunction

  // ==========================================================================
  // PHASE
  // ==========================================================================
  // The phase starts with a reset. A phase cut short by reset_at checks the
  // tokens and strobes that left as a prefix of the model's.
  task automatic run_phase(input string name, input script_builder script, input int reset_at = -1);
    link_model model;
    cycle_item_t items[$];
    hdr_req_t seen_req[];
    layer_close_t seen_close[];
    bit restarted[];
    exp_close_t applied;
    bit in_event;
    int judged;
    int cycles;
    int total;
    int answered;
    int sent;
    exp_token_t expected_token;
    exp_token_t unfolded[$];
    int open_slot;
    int sent_tokens;
    hdr_action_e action;
    bit header_due;

    items  = script.items;
    cycles = items.size();
    total  = reset_at >= 0 ? reset_at : cycles + DRAIN_CYCLES;
    model  = new();
    model.run(items);
    sent_tokens = model.tokens.size();
    seen_req = new[total];
    seen_close = new[total];
    restarted = new[total];
    in_event = 1'b0;
    open_slot = -1;
    apply_reset($urandom_range(1, 4));

    for (int cycle = 0; cycle < total; cycle++) begin
      if (cycle > 0) begin
        @(posedge clk);
        #1;
      end

      // Beat
      if (cycle < cycles && items[cycle].valid) begin
        tvalid = 1'b1;
        tuser  = items[cycle].user;
        tdata  = items[cycle].data;
        tlast  = items[cycle].last;
      end else begin
        tvalid = 1'b0;
        tuser  = 2'($urandom_range(3));
        tdata  = $urandom();
        tlast  = 1'($urandom_range(1));
      end

      // Stand-in for the event manager: one answer per request, aborts only inside. As in
      // evt_mgr, a trailer acts before an abort and an abort before the header rules.
      hdr_rsp = '0;
      abort = 1'b0;
      answered = cycle - LATENCY;
      header_due = answered >= 0 && seen_req[answered].valid;
      if (answered >= 0 && !header_due) begin
        applied = close_in_frame(seen_close, restarted, answered);
        if (applied.valid) begin
          in_event = 1'b0;
        end
      end
      if (cycle < cycles && items[cycle].abort && in_event) begin
        abort = 1'b1;
        in_event = 1'b0;
      end
      if (header_due) begin
        action = items[answered].action;
        if (action == HDR_DUPLICATE && !in_event) begin
          action = HDR_DROP;
        end
        in_event = action != HDR_DROP;
        restarted[answered] = action != HDR_DUPLICATE;
        hdr_rsp = '{valid: 1'b1, action: action, slot: SLOT_W'(items[answered].slot)};
      end

      // Requests and closes leave a cycle after their beats
      @(negedge clk);
      sent = cycle - 1;
      if (sent >= 0) begin
        seen_req[sent]   = hdr_req;
        seen_close[sent] = close;
      end else begin
        check(!hdr_req.valid && close.valid == '0, $sformatf("%s: message before a beat", name));
      end
      check(tready, $sformatf("%s: tready low at cycle %0d", name, cycle));

      // Requests cycle by cycle, closes once the headers ahead of them are answered
      if (sent >= 0 && sent < cycles) begin
        check(
            hdr_req.valid == model.req[sent].valid
              && (!hdr_req.valid || hdr_req.id == model.req[sent].id),
            $sformatf(
            "%s: request at cycle %0d: %0d/%h, expected %0d/%h",
            name,
            sent,
            hdr_req.valid,
            hdr_req.id,
            model.req[sent].valid,
            model.req[sent].id
            ));
      end else if (sent >= cycles) begin
        check(!hdr_req.valid && close.valid == '0, $sformatf("%s: message after the script", name));
      end
      judged = cycle - LATENCY + 1;
      if (judged >= 0 && judged < cycles) begin
        applied = close_in_frame(seen_close, restarted, judged);
        check(applied == model.close[judged], $sformatf(
              "%s: close at cycle %0d: %b%b%b (sent %b/%b/%b), expected %b%b%b",
              name,
              judged,
              applied.valid,
              applied.good,
              applied.overlong,
              seen_close[judged].valid,
              seen_close[judged].good,
              seen_close[judged].overlong,
              model.close[judged].valid,
              model.close[judged].good,
              model.close[judged].overlong
              ));
        if (model.close[judged].valid) begin
          closes_checked++;
        end
        if (model.close[judged].overlong) begin
          overlong_checked++;
        end
      end

      // Tokens in order, each at the same latency after its decision. Each token is also
      // unfolded into the START, STUB and END tokens of the rules, in their order.
      if (token.valid) begin
        if (model.tokens.size() == 0) begin
          check(1'b0, $sformatf(
                "%s: unexpected token %s at cycle %0d", name, token.kind.name(), cycle));
        end else begin
          expected_token = model.tokens.pop_front();
          if (token_latency < 0) token_latency = cycle - expected_token.cycle;
          check(
              token.kind == expected_token.kind && token.ends == expected_token.ends
                && int'(token.slot) == expected_token.slot
                && (token.kind != TOKEN_STUB || token.stub == expected_token.stub),
              $sformatf(
              "%s: token %s/%0d/%0d/%h at cycle %0d, expected %s/%0d/%0d/%h",
              name,
              token.kind.name(),
              token.ends,
              token.slot,
              token.stub,
              cycle,
              expected_token.kind.name(),
              expected_token.ends,
              expected_token.slot,
              expected_token.stub
              ));
          check(cycle - expected_token.cycle == token_latency, $sformatf(
                "%s: token at cycle %0d, %0d after its decision instead of %0d",
                name,
                cycle,
                cycle - expected_token.cycle,
                token_latency
                ));
          tokens_checked++;
          if (token.ends) merged_checked++;
        end
        unfolded.delete();
        if (token.kind == TOKEN_START && token.ends) begin
          unfolded.push_back('{kind: TOKEN_END, ends: 0, slot: open_slot, stub: 0, cycle: 0});
        end
        unfolded.push_back('{kind: token.kind, ends: 0, slot: int'(token.slot),
                           stub: token.stub, cycle: 0});
        if (token.kind == TOKEN_STUB && token.ends) begin
          unfolded.push_back('{kind: TOKEN_END, ends: 0, slot: int'(token.slot), stub: 0,
                             cycle: 0});
        end
        if (token.kind == TOKEN_START) open_slot = int'(token.slot);
        foreach (unfolded[index]) begin
          if (model.plain.size() == 0) begin
            check(1'b0, $sformatf(
                  "%s: %s of slot %0d at cycle %0d beyond the rules",
                  name,
                  unfolded[index].kind.name(),
                  unfolded[index].slot,
                  cycle
                  ));
          end else begin
            expected_token = model.plain.pop_front();
            check(
                unfolded[index].kind == expected_token.kind
                  && unfolded[index].slot == expected_token.slot
                  && (expected_token.kind != TOKEN_STUB
                      || unfolded[index].stub == expected_token.stub),
                $sformatf(
                "%s: %s of slot %0d at cycle %0d, the rules give %s of slot %0d",
                name,
                unfolded[index].kind.name(),
                unfolded[index].slot,
                cycle,
                expected_token.kind.name(),
                expected_token.slot
                ));
            plain_checked++;
          end
        end
      end
      if (strobe != '0) begin
        if (model.strobes.size() == 0) begin
          check(1'b0, $sformatf("%s: unexpected strobe %h at cycle %0d", name, strobe, cycle));
        end else begin
          check(strobe == model.strobes[0], $sformatf(
                "%s: strobe %h at cycle %0d, expected %h", name, strobe, cycle, model.strobes[0]));
          void'(model.strobes.pop_front());
          strobes_checked++;
        end
      end
    end

    if (reset_at < 0) begin
      check(model.tokens.size() == 0, $sformatf("%s: %0d tokens missing", name, model.tokens.size()
            ));
      check(model.plain.size() == 0, $sformatf(
            "%s: %0d tokens of the rules not accounted for", name, model.plain.size()));
      check(model.strobes.size() == 0, $sformatf(
            "%s: %0d strobes missing", name, model.strobes.size()));
    end
    $display(
        "%s: %0d cycles, %0d tokens with %0d starts and %0d stubs carrying ends, %0d errors so far",
        name, total, sent_tokens, model.merged_starts, model.merged_stubs, errors);
  endtask

  // ==========================================================================
  // TESTS
  // ==========================================================================
  task automatic run_default();
    script_builder script;
    script = new();
    good_events(script);
    run_phase("good events", script);

    script = new();
    bad_beats(script);
    run_phase("bad beats", script);

    script = new();
    trailer_errors(script);
    run_phase("trailer errors", script);

    script = new();
    header_cases(script);
    run_phase("header cases", script);

    script = new();
    trailer_window(script);
    run_phase("trailer window", script);

    script = new();
    overlong(script);
    run_phase("overlong", script);

    script = new();
    enter_burst(script);
    run_phase("enter burst", script);

    for (int phase = 0; phase < RANDOM_PHASES; phase++) begin
      script = new();
      random_traffic(script, RANDOM_EVENTS);
      run_phase($sformatf("random %0d", phase), script);
    end

    // Reset in mid-traffic, then traffic from the first cycle after it
    script = new();
    random_traffic(script, 20);
    run_phase("cut by reset", script, script.now() / 2);
    script = new();
    good_events(script);
    run_phase("after reset", script);
  endtask

  // ==========================================================================
  // TEST
  // ==========================================================================
  string test_name;

  initial begin
    script_builder script;
    errors = 0;
    checks = 0;
    overlong_checked = 0;
    cycle_count = 0;
    token_latency = -1;
    rst_n = 1'b0;
    tvalid = 1'b0;
    tdata = '0;
    tuser = '0;
    tlast = 1'b0;
    hdr_rsp = '0;
    abort = 1'b0;

    // The phases of the default test
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    case (test_name)
      "": run_default();
      "header_every_beat": begin
        script = new();
        header_every_beat(script);
        run_phase(test_name, script);
      end
      "frames_no_trailer": begin
        script = new();
        frames_no_trailer(script, 40, 127);
        run_phase(test_name, script);
      end
      "short_frames": begin
        script = new();
        short_frames(script);
        run_phase(test_name, script);
      end
      "overlong_cut": begin
        script = new();
        overlong_cut(script);
        run_phase(test_name, script);
      end
      "late_joins": begin
        script = new();
        late_joins(script);
        run_phase(test_name, script);
      end
      default: check(1'b0, $sformatf("unknown test %s", test_name));
    endcase

    $display("checks %0d: closes %0d, overlong %0d, tokens %0d (%0d with ends, %0d of the rules)",
             checks, closes_checked, overlong_checked, tokens_checked, merged_checked,
             plain_checked);
    $display("strobes %0d", strobes_checked);
    if (errors == 0 && checks > 0 && tokens_checked > 0 && closes_checked > 0
        && plain_checked >= tokens_checked && merged_checked > 0
        && (test_name != "overlong_cut" || overlong_checked > 0)) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
