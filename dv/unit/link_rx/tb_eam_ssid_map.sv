// Unit test of the superstrip mapping: tables, discard classes and duplicates against a model.
module tb_eam_ssid_map;

  import eam_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int POOL = 48;  // modules used per layer
  localparam int READ_TIMEOUT = 400;
  localparam logic [MODULE_W-1:0] EDGE_MODULE = '1;  // superstrips 1000 + strip, up to 1023

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic clk;
  logic rst_n;
  link_token_t [LAYERS-1:0] token_in;
  ss_token_t [LAYERS-1:0] token_out;
  table_write_t table_write;
  table_read_t table_read;
  table_rdata_t table_rdata;
  layer_strobes_t [LAYERS-1:0] strobe;

  eam_ssid_map u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_token(token_in),
      .o_token(token_out),
      .i_table_write(table_write),
      .i_table_read(table_read),
      .o_table_rdata(table_rdata),
      .o_strobe(strobe)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // MODEL
  // ==========================================================================
  typedef struct {
    token_e kind;
    bit ends;
    int slot;
    bit [SS_W-1:0] ss;
    bit [PHI_COORD_W-1:0] phi;
    bit [Z_COORD_W-1:0] z;
    longint cycle;  // input cycle
  } exp_token_t;

  map_entry_t map_model[LAYERS][MODULES];
  bit [SUPERSTRIPS-1:0] hot_model[LAYERS];
  int pool[LAYERS][POOL];
  bit [31:0] accepted[LAYERS][$];
  exp_token_t expected[LAYERS][$];
  layer_strobes_t expected_strobe[LAYERS][$];
  link_token_t script[LAYERS][$];

  int errors;
  int checks;
  int stubs_checked;
  int drops_seen[3];
  int ends_in;  // events ended by the tokens sent in
  int ends_out;
  int ends_dropped;  // last stubs dropped, their end kept as END
  int readbacks;
  longint cycle_count;
  int latency = -1;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // Rules of the mapping, in their order: sector window, hot strip, duplicate
  function automatic void model_token(input int layer, input link_token_t token,
                                      input longint cycle);
    exp_token_t out;
    layer_strobes_t drop = '0;
    map_entry_t entry;
    int z_shift;
    int z_bits;
    int ss;
    out.kind  = token.kind;
    out.ends  = token.ends;
    out.slot  = int'(token.slot);
    out.ss    = 0;
    out.phi   = 0;
    out.z     = 0;
    out.cycle = cycle;
    if (token.kind == TOKEN_START) accepted[layer].delete();
    if (token.kind != TOKEN_STUB) begin
      expected[layer].push_back(out);
      return;
    end
    entry = map_model[layer][token.stub.module_id];
    z_shift = entry.z_shift > 5 ? 5 : int'(entry.z_shift);
    z_bits = 5 - z_shift;
    ss = int'(entry.ss_base) + ((((int'(token.stub.strip) - int'(entry.phi_low))
        >> entry.phi_shift) << z_bits) | (int'(token.stub.zstrip) >> z_shift));
    if (!entry.in_sector || token.stub.strip < entry.phi_low
        || token.stub.strip > entry.phi_high || ss > 1023) begin
      drop[CLS_DROP_SECTOR] = 1;
      drops_seen[0]++;
    end else if (hot_model[layer][ss]) begin
      drop[CLS_DROP_HOT] = 1;
      drops_seen[1]++;
    end else if (32'(token.stub) inside {accepted[layer]}) begin
      drop[CLS_DROP_DUPLICATE] = 1;
      drops_seen[2]++;
    end
    if (drop != '0) begin
      expected_strobe[layer].push_back(drop);
      if (token.ends) begin
        out.kind = TOKEN_END;
        out.ends = 0;
        expected[layer].push_back(out);
        ends_dropped++;
      end
      return;
    end
    accepted[layer].push_back(32'(token.stub));
    out.ss  = SS_W'(ss);
    out.phi = {entry.phi_pos, token.stub.strip};
    out.z   = {entry.z_pos, token.stub.zstrip};
    expected[layer].push_back(out);
  endfunction

  // ==========================================================================
  // MONITOR
  // ==========================================================================
  longint token_cycle[LAYERS][$];

  always @(posedge clk) begin
    cycle_count++;
    if (cycle_count > longint'(WATCHDOG_CYCLES)) begin
      $error("watchdog: %0d cycles", cycle_count);
      $display("TEST FAILED");
      $finish;
    end
  end

  always @(negedge clk) begin
    exp_token_t want;
    if (rst_n) begin
      for (int layer = 0; layer < LAYERS; layer++) begin
        if (token_in[layer].valid) begin
          model_token(layer, token_in[layer], cycle_count);
          ends_in += int'(token_in[layer].kind == TOKEN_END || token_in[layer].ends);
        end
        if (token_out[layer].valid) begin
          if (expected[layer].size() == 0) begin
            check(0, $sformatf("layer %0d: unexpected token", layer));
          end else begin
            want = expected[layer].pop_front();
            if (latency < 0) latency = int'(cycle_count - want.cycle);
            ends_out += int'(token_out[layer].kind == TOKEN_END || token_out[layer].ends);
            check(
                token_out[layer].kind == want.kind && token_out[layer].ends == want.ends
                  && int'(token_out[layer].slot) == want.slot
                  && token_out[layer].ss == want.ss && token_out[layer].coord.phi == want.phi
                  && token_out[layer].coord.z == want.z
                  && cycle_count - want.cycle == longint'(latency),
                $sformatf(
                "layer %0d: token %s/%0d/%0d ss %0d phi %h z %h after %0d, expected %s/%0d/%0d ss %0d phi %h z %h after %0d",
                layer,
                token_out[layer].kind.name(),
                token_out[layer].ends,
                token_out[layer].slot,
                token_out[layer].ss,
                token_out[layer].coord.phi,
                token_out[layer].coord.z,
                cycle_count - want.cycle,
                want.kind.name(),
                want.ends,
                want.slot,
                want.ss,
                want.phi,
                want.z,
                latency
                ));
            if (want.kind == TOKEN_STUB) stubs_checked++;
          end
        end
        if (strobe[layer] != '0) begin
          if (expected_strobe[layer].size() == 0) begin
            check(0, $sformatf("layer %0d: unexpected strobe %h", layer, strobe[layer]));
          end else begin
            check(
                strobe[layer] == expected_strobe[layer][0], $sformatf(
                "layer %0d: strobe %h, expected %h", layer, strobe[layer], expected_strobe[layer][0]
                ));
            void'(expected_strobe[layer].pop_front());
          end
        end
      end
      if (!table_rdata.valid) begin
        check(table_rdata.data == '0, "readback data without valid");
      end
    end
  end

  // ==========================================================================
  // TABLE ACCESS
  // ==========================================================================
  function automatic map_entry_t random_entry();
    map_entry_t entry;
    entry = MAP_ENTRY_W'({$urandom(), $urandom()});
    entry.in_sector = $urandom_range(9) != 0;
    entry.phi_low = STRIP_W'($urandom_range(300));
    entry.phi_high = STRIP_W'(entry.phi_low + $urandom_range(700));
    entry.ss_base = $urandom_range(4) == 0 ? SS_W'($urandom_range(900, 1023)) :
        SS_W'($urandom_range(300));
    entry.phi_shift = $urandom_range(3) == 0 ? 3'($urandom_range(7)) : 3'($urandom_range(4, 7));
    return entry;
  endfunction

  task automatic table_write_cycle(input loader_target_e target, input int layer, input int addr,
                                   input logic [LOADER_DATA_W-1:0] data);
    table_write = '{
        valid: 1'b1,
        target: 4'(target),
        addr: LOADER_ADDR_W'((layer << 12) | addr),
        data: data
    };
    if (target == TGT_MODULE_MAP && layer < LAYERS) begin
      map_model[layer][addr] = map_entry_t'(data[MAP_ENTRY_W-1:0]);
    end else if (target == TGT_HOT_MASK && layer < LAYERS) begin
      hot_model[layer][addr*HOT_WORD_W+:HOT_WORD_W] = data[HOT_WORD_W-1:0];
    end
  endtask

  // One readback with its expected data, taken before any write in the same cycle
  task automatic readback(input loader_target_e target, input int layer, input int addr,
                          input bit with_write = 0,
                          input logic [LOADER_DATA_W-1:0] write_data = '0);
    logic [LOADER_DATA_W-1:0] want;
    int waited = 0;
    want = '0;
    if (target == TGT_MODULE_MAP) want = LOADER_DATA_W'(map_model[layer][addr]);
    else want = LOADER_DATA_W'(hot_model[layer][addr*HOT_WORD_W+:HOT_WORD_W]);
    @(posedge clk);
    #1;
    table_read = '{valid: 1'b1, target: 4'(target), addr: LOADER_ADDR_W'((layer << 12) | addr)};
    if (with_write) table_write_cycle(target, layer, addr, write_data);
    @(posedge clk);
    #1;
    table_read  = '0;
    table_write = '0;
    while (!table_rdata.valid && waited < READ_TIMEOUT) begin
      @(posedge clk);
      #1;
      waited++;
    end
    check(table_rdata.valid && table_rdata.data == want, $sformatf(
          "readback target %0d layer %0d addr %0d: %0d %h, expected %h",
          target,
          layer,
          addr,
          table_rdata.valid,
          table_rdata.data,
          want
          ));
    @(posedge clk);
    #1;
    check(!table_rdata.valid, "readback valid for more than one cycle");
    readbacks++;
  endtask

  task automatic load_tables();
    map_entry_t edge_entry;
    logic [HOT_WORD_W-1:0] hot_bits;
    for (int layer = 0; layer < LAYERS; layer++) begin
      for (int index = 0; index < POOL; index++) begin
        pool[layer][index] = $urandom_range(MODULES - 1);
        @(posedge clk);
        #1;
        table_write_cycle(TGT_MODULE_MAP, layer, pool[layer][index],
                          LOADER_DATA_W'(random_entry()));
      end
      for (int word = 0; word < HOT_WORDS; word++) begin
        @(posedge clk);
        #1;
        hot_bits = {$urandom(), $urandom()};
        hot_bits &= {$urandom(), $urandom()};
        hot_bits &= {$urandom(), $urandom()};
        table_write_cycle(TGT_HOT_MASK, layer, word, LOADER_DATA_W'(hot_bits));
      end
    end
    for (int layer = 0; layer < LAYERS; layer++) begin
      @(posedge clk);
      #1;
      edge_entry = '{
          in_sector: 1'b1,
          phi_low: '0,
          phi_high: '1,
          ss_base: SS_W'(1000),
          phi_shift: '0,
          z_shift: 3'd5,
          phi_pos: PHI_POS_W'(layer),
          z_pos: '0
      };
      table_write_cycle(TGT_MODULE_MAP, layer, int'(EDGE_MODULE), LOADER_DATA_W'(edge_entry));
    end
    // A layer past the last one is ignored
    @(posedge clk);
    #1;
    table_write_cycle(TGT_MODULE_MAP, 7, pool[0][0], '1);
    @(posedge clk);
    #1;
    table_write = '0;
  endtask

  // ==========================================================================
  // TOKEN TRAFFIC
  // ==========================================================================
  // A random stub of the layer's pool, at times just outside its module's window
  function automatic stub_word_t random_stub(input int layer);
    stub_word_t stub;
    map_entry_t entry;
    stub = {
      MODULE_W'(pool[layer][$urandom_range(POOL-1)]),
      STRIP_W'($urandom()),
      ZSTRIP_W'($urandom()),
      BEND_W'($urandom())
    };
    entry = map_model[layer][stub.module_id];
    case ($urandom_range(
        7
    ))
      0: stub.strip = entry.phi_low - STRIP_W'($urandom_range(1));
      1: stub.strip = entry.phi_high + STRIP_W'($urandom_range(1));
      2: begin
        stub.module_id = EDGE_MODULE;
        stub.strip = STRIP_W'($urandom_range(20, 27));
      end
      default: ;
    endcase
    return stub;
  endfunction

  // Events of each layer. An event's end leaves as END, on its last stub or on the next
  // START, and a last stub that carries it is at times a repeat, so that it is dropped.
  function automatic void build_events(input int events, input int first_slot);
    link_token_t token;
    stub_word_t sent[$];
    stub_word_t previous[$];
    int stubs;
    int fold;
    bit end_owed;
    for (int layer = 0; layer < LAYERS; layer++) begin
      sent.delete();
      end_owed = 0;
      for (int event_index = 0; event_index < events; event_index++) begin
        token = '0;
        token.valid = 1'b1;
        token.slot = SLOT_W'(first_slot + event_index);
        token.kind = TOKEN_START;
        token.ends = end_owed;
        end_owed = 0;
        script[layer].push_back(token);
        token.ends = 0;
        previous   = sent;
        sent.delete();
        stubs = $urandom_range(4) == 0 ? 128 : $urandom_range(40);
        fold  = $urandom_range(3);
        if (event_index == events - 1 && fold == 2) fold = 0;
        if (stubs == 0 && fold == 1) fold = 0;
        for (int stub = 0; stub < stubs; stub++) begin
          token.kind = TOKEN_STUB;
          token.ends = fold == 1 && stub == stubs - 1;
          if (stub > 0 && (token.ends ? $urandom_range(2) == 0 : $urandom_range(5) == 0)) begin
            token.stub = sent[$urandom_range(stub-1)];
          end else if (stub == 0 && previous.size() > 0 && $urandom_range(1) == 0) begin
            token.stub = previous[$urandom_range(previous.size()-1)];
          end else begin
            token.stub = random_stub(layer);
          end
          script[layer].push_back(token);
          sent.push_back(token.stub);
          if ($urandom_range(7) == 0) script[layer].push_back('0);
        end
        token.ends = 0;
        token.stub = '0;
        if (fold == 0) begin
          token.kind = TOKEN_END;
          script[layer].push_back(token);
        end
        end_owed = fold == 2;
        if (fold != 2) repeat ($urandom_range(3)) script[layer].push_back('0);
      end
    end
  endfunction

  // Tokens at the link's full rate: a START that ends the last event on every cycle, frames
  // of a START and 127 stubs, short frames of 0 to 8 stubs, and a late layer that joins six
  // open events in a row with up to two stubs each
  function automatic void build_rate_events(input int first_slot);
    link_token_t token;
    int slot;
    int stubs;
    for (int layer = 0; layer < LAYERS; layer++) begin
      slot  = first_slot;
      token = '{valid: 1'b1, kind: TOKEN_START, ends: 1'b0, slot: SLOT_W'(slot), stub: '0};
      script[layer].push_back(token);
      for (int index = 0; index < 40; index++) begin
        slot  = (slot + 1) % SLOTS;
        token = '{valid: 1'b1, kind: TOKEN_START, ends: 1'b1, slot: SLOT_W'(slot), stub: '0};
        script[layer].push_back(token);
      end
      for (int frame = 0; frame < 48; frame++) begin
        stubs = frame < 8 ? 127 :
            frame < 17 ? frame - 8 : frame < 42 ? $urandom_range(8) : $urandom_range(2);
        slot = (slot + 1) % SLOTS;
        token = '{valid: 1'b1, kind: TOKEN_START, ends: 1'b1, slot: SLOT_W'(slot), stub: '0};
        script[layer].push_back(token);
        for (int stub = 0; stub < stubs; stub++) begin
          token = '{
              valid: 1'b1,
              kind: TOKEN_STUB,
              ends: 1'b0,
              slot: SLOT_W'(slot),
              stub: random_stub(layer)
          };
          script[layer].push_back(token);
        end
      end
      token = '{valid: 1'b1, kind: TOKEN_END, ends: 1'b0, slot: SLOT_W'(slot), stub: '0};
      script[layer].push_back(token);
    end
  endfunction

  // Drives the scripts, with readbacks in flight; stops early at cut if given
  task automatic run_traffic(input int cut = -1);
    int cycle = 0;
    int layer_pick;
    bit busy = 1;
    fork
      begin
        while (busy && (cut < 0 || cycle < cut)) begin
          @(posedge clk);
          #1;
          busy = 0;
          for (int layer = 0; layer < LAYERS; layer++) begin
            token_in[layer] = script[layer].size() > 0 ? script[layer].pop_front() : '0;
            busy |= token_in[layer].valid || script[layer].size() > 0;
          end
          cycle++;
        end
        @(posedge clk);
        #1;
        token_in = '0;
      end
      begin
        if (cut < 0) begin
          repeat (8) begin
            repeat ($urandom_range(10, 60)) @(posedge clk);
            layer_pick = $urandom_range(LAYERS - 1);
            readback(TGT_MODULE_MAP, layer_pick, pool[layer_pick][$urandom_range(POOL-1)]);
            readback(TGT_HOT_MASK, $urandom_range(LAYERS - 1), $urandom_range(HOT_WORDS - 1));
          end
        end
      end
    join
    for (int layer = 0; layer < LAYERS; layer++) script[layer].delete();
  endtask

  task automatic drain_and_check(input string name);
    repeat (20) @(posedge clk);
    for (int layer = 0; layer < LAYERS; layer++) begin
      check(expected[layer].size() == 0 && expected_strobe[layer].size() == 0, $sformatf(
            "%s: layer %0d has %0d tokens and %0d strobes missing",
            name,
            layer,
            expected[layer].size(),
            expected_strobe[layer].size()
            ));
    end
    $display("%s: %0d errors so far", name, errors);
  endtask

  task automatic apply_reset(input int cycles);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
    ends_out = ends_in;
    for (int layer = 0; layer < LAYERS; layer++) begin
      expected[layer].delete();
      expected_strobe[layer].delete();
      accepted[layer].delete();
    end
  endtask

  // ==========================================================================
  // TEST
  // ==========================================================================
  initial begin
    errors = 0;
    checks = 0;
    cycle_count = 0;
    rst_n = 1'b0;
    token_in = '0;
    table_write = '0;
    table_read = '0;
    apply_reset(3);

    load_tables();
    for (int index = 0; index < 20; index++) begin
      readback(TGT_MODULE_MAP, index % LAYERS, pool[index%LAYERS][$urandom_range(POOL-1)]);
      readback(TGT_HOT_MASK, index % LAYERS, $urandom_range(HOT_WORDS - 1));
    end
    // Write and readback of one entry in one cycle return the old value
    readback(TGT_MODULE_MAP, 2, pool[2][0], 1, LOADER_DATA_W'(random_entry()));
    readback(TGT_MODULE_MAP, 2, pool[2][0]);
    readback(TGT_HOT_MASK, 4, 9, 1, LOADER_DATA_W'({$urandom(), $urandom()}));
    readback(TGT_HOT_MASK, 4, 9);
    $display("tables: %0d errors so far", errors);

    build_events(6, 0);
    run_traffic();
    drain_and_check("traffic");

    // Tables change between events
    load_tables();
    build_events(6, 6);
    run_traffic();
    drain_and_check("new tables");

    // Reset in mid-traffic, the tables stay, traffic from the first cycle after reset
    build_rate_events(5);
    run_traffic();
    drain_and_check("full rate");

    build_events(4, 2);
    run_traffic(60);
    apply_reset(2);
    build_events(4, 3);
    for (int layer = 0; layer < LAYERS; layer++) void'(script[layer].pop_front());
    for (int layer = 0; layer < LAYERS; layer++) begin
      link_token_t start;
      start = '{valid: 1'b1, kind: TOKEN_START, ends: 1'b0, slot: 3'd3, stub: '0};
      script[layer].push_front(start);
    end
    run_traffic();
    drain_and_check("after reset");

    $display("checks %0d: stubs %0d, sector %0d, hot %0d, duplicate %0d, readbacks %0d", checks,
             stubs_checked, drops_seen[0], drops_seen[1], drops_seen[2], readbacks);
    $display("ends: %0d sent in, %0d out, %0d on dropped stubs", ends_in, ends_out, ends_dropped);
    if (errors == 0 && stubs_checked > 0 && drops_seen[0] > 0 && drops_seen[1] > 0
        && drops_seen[2] > 0 && readbacks > 0 && ends_dropped > 0 && ends_out == ends_in) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
