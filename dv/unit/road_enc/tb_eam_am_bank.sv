// Bank test: ternary match, majority, flag buffer timing and the mask port against a pattern model.
module tb_eam_am_bank;
  import eam_pkg::*;

  localparam int PATTERNS = 64;
  localparam int BANK_INDEX = 1;
  localparam int INDEX_W = $clog2(PATTERNS);
  localparam int EVENTS = 60;
  localparam int WATCHDOG_CYCLES = 100000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  bcast_t [LAYERS-1:0] bcast;
  match_end_t match_end;
  table_write_t table_write;
  logic [PATTERNS-1:0] flags;
  logic flag_full;
  logic [SLOT_W-1:0] flag_slot;
  logic release_pulse;
  logic [ROADS_PER_CYCLE-1:0][INDEX_W-1:0] mask_addr;
  logic [ROADS_PER_CYCLE-1:0][LAYERS-1:0] mask;

  always #5 clk = ~clk;

  eam_am_bank #(
      .BANK_INDEX(BANK_INDEX),
      .PATTERNS  (PATTERNS)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_bcast      (bcast),
      .i_match_end  (match_end),
      .i_table_write(table_write),
      .o_flags      (flags),
      .o_flag_full  (flag_full),
      .o_flag_slot  (flag_slot),
      .i_release    (release_pulse),
      .i_mask_addr  (mask_addr),
      .o_mask       (mask)
  );

  // ==========================================================================
  // MODEL
  // ==========================================================================
  logic [PATTERNS-1:0][LAYERS-1:0][PATTERN_WORD_W-1:0] words;
  logic [PATTERNS-1:0] loaded;
  logic [PATTERNS-1:0][LAYERS-1:0] seen;  // layers matched by the event being broadcast

  int errors = 0;
  int checks = 0;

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

  // ==========================================================================
  // DRIVERS
  // ==========================================================================
  task automatic idle_inputs();
    bcast <= '0;
    match_end <= '0;
    table_write <= '0;
    release_pulse <= 1'b0;
  endtask

  task automatic write_pattern(input int road, input bit load,
                               input loader_target_e target = TGT_PATTERN);
    logic [PATTERN_W-1:0] value = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      value[layer*PATTERN_WORD_W+:PATTERN_WORD_W] = {
        2'($urandom_range(9) < 6 ? 0 : $urandom_range(3)), SS_W'($urandom_range(15))
      };
    end
    bcast <= '0;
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
    @(posedge clk);
  endtask

  task automatic write_done();
    table_write <= '0;
    @(posedge clk);
  endtask

  // One cycle of random broadcast on every layer, added to the model
  task automatic broadcast_cycle(input int percent);
    bcast_t [LAYERS-1:0] buses;
    for (int layer = 0; layer < LAYERS; layer++) begin
      buses[layer].valid = $urandom_range(99) < percent;
      buses[layer].ss = SS_W'($urandom_range(15));
      if (buses[layer].valid) model_superstrip(layer, buses[layer].ss);
    end
    bcast <= buses;
  endtask

  // Ends the event, checks the copy timing, the flags and every mask, then releases
  task automatic end_event(input int slot);
    logic [LAYERS-1:0] enabled = LAYERS'($urandom);
    logic [2:0] majority = 3'($urandom_range(6));
    logic bank_on = $urandom_range(9) != 0;
    logic [PATTERNS-1:0] expected_flags;
    logic [PATTERNS-1:0][LAYERS-1:0] expected_masks;
    int latency = 0;

    for (int pattern = 0; pattern < PATTERNS; pattern++) begin
      expected_masks[pattern] = model_mask(pattern);
      expected_flags[pattern] = loaded[pattern] && bank_on &&
          $countones(expected_masks[pattern] & enabled) >= majority;
    end
    seen = '0;
    match_end <= '{
        valid: 1'b1,
        slot: SLOT_W'(slot),
        enabled: enabled,
        majority: majority,
        bank_enable: 16'(bank_on) << BANK_INDEX
    };

    // The next event's superstrips keep arriving, also in the end cycle
    broadcast_cycle(50);
    @(posedge clk);
    match_end <= '0;
    do begin
      broadcast_cycle(50);
      @(posedge clk);
      latency++;
    end while (!flag_full && latency < 10);
    check(latency == BANK_LATENCY + 1, $sformatf(
          "flag buffer full %0d cycles after the end", latency));
    check(flags == expected_flags, $sformatf("flags %h, expected %h", flags, expected_flags));
    check(flag_slot == SLOT_W'(slot), "flag slot");

    // Read every mask through both ports while matching goes on
    for (int pattern = 0; pattern <= PATTERNS; pattern += ROADS_PER_CYCLE) begin
      if (pattern < PATTERNS) begin
        for (int port = 0; port < ROADS_PER_CYCLE; port++) begin
          mask_addr[port] <= INDEX_W'(pattern + ROADS_PER_CYCLE - 1 - port);
        end
      end
      broadcast_cycle(30);
      @(posedge clk);
      if (pattern > 0) begin
        for (int port = 0; port < ROADS_PER_CYCLE; port++) begin
          int read = pattern - ROADS_PER_CYCLE + ROADS_PER_CYCLE - 1 - port;
          check(mask[port] == expected_masks[read], $sformatf(
                "mask of pattern %0d is %b, expected %b", read, mask[port], expected_masks[read]));
        end
      end
      check(flag_full && flags == expected_flags, "flag buffer changed before the release");
    end
    release_pulse <= 1'b1;
    broadcast_cycle(50);
    @(posedge clk);
    release_pulse <= 1'b0;
    repeat (2) begin
      broadcast_cycle(50);
      @(posedge clk);
    end
    check(!flag_full, "flag buffer still full after the release");
  endtask

  task automatic apply_reset();
    rst_n <= 1'b0;
    idle_inputs();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    loaded = '0;
    seen   = '0;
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
    mask_addr = '0;
    words = '0;
    apply_reset();

    // Table writes: this bank, other banks and other targets
    for (int index = 0; index < PATTERNS; index++) begin
      write_pattern(BANK_INDEX * PATTERNS + index, $urandom_range(9) != 0);
    end
    write_pattern(0, 1'b1);
    write_pattern(2 * PATTERNS + 5, 1'b1);
    write_pattern(BANK_INDEX * PATTERNS + 7, 1'b1, TGT_MODULE_MAP);
    write_done();

    for (int event_index = 0; event_index < EVENTS; event_index++) begin
      repeat ($urandom_range(
          1, 20
      )) begin
        broadcast_cycle(60);
        @(posedge clk);
      end
      end_event(event_index % SLOTS);
      if (event_index == EVENTS / 2) begin
        // Reset clears the loaded bits only, so nothing flags until patterns are loaded again
        apply_reset();
        end_event(0);
        for (int index = 0; index < PATTERNS; index += 2) begin
          write_pattern(BANK_INDEX * PATTERNS + index, 1'b1);
        end
        write_done();
      end
    end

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
