// Unit test of eam_cfg against a register, loader and counter model.
`timescale 1ns / 1ps

module tb_eam_cfg;
  import eam_pkg::*;

  parameter int BANKS = 16;
  parameter int PATTERNS_PER_BANK = 1024;
  parameter int LANES = 4;
  parameter int COMB_CAP = 512;

  localparam int PATTERNS = BANKS * PATTERNS_PER_BANK;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int HANDSHAKE_LIMIT = 200;
  localparam realtime DRIVE_SKEW = 0.2ns;  // inputs change this long after the rising edge
  localparam int COUNT_MAX = 32'hFFFF_FFFF;
  localparam logic [31:0] COUNT_MAX_WORD = 32'hFFFF_FFFF;
  localparam int TABLE_OWNERS = 4;
  localparam int LAYER_SOURCES = 4;
  localparam int EVENT_SOURCES = 5;
  localparam int COUNT_LATENCY_MAX = PATTERNS_PER_BANK / 8 + 10;  // bank and the top's registers

  typedef enum int {
    READ_EXACT,
    READ_FREE
  } read_mode_e;

  // ==========================================================================
  // CLOCK, RESET, DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.389 clk = ~clk;

  logic axil_awvalid = 1'b0;
  logic axil_awready;
  logic [AXIL_ADDR_W-1:0] axil_awaddr = '0;
  logic [2:0] axil_awprot = '0;
  logic axil_wvalid = 1'b0;
  logic axil_wready;
  logic [AXIL_DATA_W-1:0] axil_wdata = '0;
  logic [AXIL_DATA_W/8-1:0] axil_wstrb = '0;
  logic axil_bvalid;
  logic axil_bready = 1'b0;
  logic [1:0] axil_bresp;
  logic axil_arvalid = 1'b0;
  logic axil_arready;
  logic [AXIL_ADDR_W-1:0] axil_araddr = '0;
  logic [2:0] axil_arprot = '0;
  logic axil_rvalid;
  logic axil_rready = 1'b0;
  logic [AXIL_DATA_W-1:0] axil_rdata;
  logic [1:0] axil_rresp;

  logic ld_tvalid = 1'b0;
  logic ld_tready;
  logic [LOADER_W-1:0] ld_tdata = '0;
  logic ld_tlast = 1'b0;

  snapshot_t active;
  logic run;
  logic flush;
  table_write_t table_write;
  table_read_t table_read;
  table_rdata_t [TABLE_OWNERS-1:0] table_rdata = '0;

  logic [SLOTS-1:0] slot_busy = '0;
  slot_status_t [SLOTS-1:0] slot_status = '0;
  layer_strobes_t [LAYERS-1:0] layer_strobe = '0;
  logic [EV_STROBES-1:0] event_strobe = '0;
  logic [REFUSALS_W-1:0] refused_count = '0;
  layer_strobes_t [LAYER_SOURCES-1:0][LAYERS-1:0] layer_source_strobe = '0;
  logic [EVENT_SOURCES-1:0][EV_STROBES-1:0] event_source_strobe = '0;
  logic [HWM_COUNT-1:0][15:0] hwm = '0;
  logic [LANES-1:0] veto = '0;

  logic count_sweep;
  logic sweep_busy = 1'b0;
  logic copy_hold = 1'b0;
  logic scan_frozen = 1'b0;
  logic count_read;
  logic [ROAD_ID_W-1:0] count_addr;
  logic count_valid = 1'b0;
  logic [USAGE_COUNT_W-1:0] count_data = '0;

  eam_cfg #(
      .BANKS(BANKS),
      .PATTERNS_PER_BANK(PATTERNS_PER_BANK),
      .LANES(LANES),
      .COMB_CAP(COMB_CAP)
  ) dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_axil_awvalid(axil_awvalid),
      .o_axil_awready(axil_awready),
      .i_axil_awaddr(axil_awaddr),
      .i_axil_awprot(axil_awprot),
      .i_axil_wvalid(axil_wvalid),
      .o_axil_wready(axil_wready),
      .i_axil_wdata(axil_wdata),
      .i_axil_wstrb(axil_wstrb),
      .o_axil_bvalid(axil_bvalid),
      .i_axil_bready(axil_bready),
      .o_axil_bresp(axil_bresp),
      .i_axil_arvalid(axil_arvalid),
      .o_axil_arready(axil_arready),
      .i_axil_araddr(axil_araddr),
      .i_axil_arprot(axil_arprot),
      .o_axil_rvalid(axil_rvalid),
      .i_axil_rready(axil_rready),
      .o_axil_rdata(axil_rdata),
      .o_axil_rresp(axil_rresp),
      .i_ld_tvalid(ld_tvalid),
      .o_ld_tready(ld_tready),
      .i_ld_tdata(ld_tdata),
      .i_ld_tlast(ld_tlast),
      .o_active(active),
      .o_run(run),
      .o_flush(flush),
      .o_count_sweep(count_sweep),
      .i_sweep_busy(sweep_busy),
      .i_copy_hold(copy_hold),
      .i_scan_frozen(scan_frozen),
      .o_count_read(count_read),
      .o_count_addr(count_addr),
      .i_count_valid(count_valid),
      .i_count_data(count_data),
      .o_table_write(table_write),
      .o_table_read(table_read),
      .i_table_rdata(table_rdata),
      .i_slot_busy(slot_busy),
      .i_slot_status(slot_status),
      .i_layer_strobe(layer_source_strobe),
      .i_event_strobe(event_source_strobe),
      .i_refused_count(refused_count),
      .i_hwm(hwm),
      .i_veto(veto)
  );

  // The model counts the OR of the sources. Each strobe goes to one source at random, and at
  // times to a second one as well.
  always @(layer_strobe or event_strobe) begin
    automatic layer_strobes_t [LAYER_SOURCES-1:0][LAYERS-1:0] layers = '0;
    automatic logic [EVENT_SOURCES-1:0][EV_STROBES-1:0] events = '0;
    foreach (layer_strobe[layer, cls]) begin
      if (layer_strobe[layer][cls]) begin
        layers[$urandom_range(LAYER_SOURCES-1)][layer][cls] = 1'b1;
        if ($urandom_range(3) == 0) layers[$urandom_range(LAYER_SOURCES-1)][layer][cls] = 1'b1;
      end
    end
    foreach (event_strobe[index]) begin
      if (event_strobe[index]) begin
        events[$urandom_range(EVENT_SOURCES-1)][index] = 1'b1;
        if ($urandom_range(3) == 0) events[$urandom_range(EVENT_SOURCES-1)][index] = 1'b1;
      end
    end
    layer_source_strobe = layers;
    event_source_strobe = events;
  end

  // ==========================================================================
  // CHECK BOOKKEEPING
  // ==========================================================================
  int checks = 0;
  int errors = 0;
  longint cycle = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR [cycle %0d] %s", cycle, what);
    end
  endfunction

  // ==========================================================================
  // REFERENCE MODEL
  // ==========================================================================
  // Register state as the rules give it, updated in the first cycle that
  // BVALID is high for a write (the cycle the write takes effect).
  logic model_run;
  logic [31:0] model_rw[int];
  logic model_discard_flag;
  logic [15:0] model_written;
  logic [31:0] model_readback_addr;
  logic model_readback_valid;
  logic [95:0] model_readback_data;
  logic [95:0] model_readback_entry;  // the entry when the readback took effect
  logic [31:0] model_layer_count[LAYERS][CLS_COUNT_USED];
  logic [31:0] model_event_count[EV_STROBES];
  logic [15:0] model_hwm[HWM_COUNT];
  int model_last_slot;
  logic model_any_opened;
  logic [15:0] model_last_id;
  logic [95:0] model_table[longint];
  logic [31:0] model_not_scanned;
  logic [31:0] model_vetoed;
  logic [ROAD_ID_W-1:0] model_usage_addr;
  logic model_usage_done;
  logic [USAGE_COUNT_W-1:0] model_usage_count;

  // Sweep of a clear written while stopped, as the usage counts section gives it
  typedef enum int {
    SWEEP_IDLE,
    SWEEP_WAIT,
    SWEEP_START,
    SWEEP_RUN
  } sweep_state_e;
  sweep_state_e model_sweep;

  function automatic logic [31:0] rw_mask(input int addr);
    case (addr)
      int'(REG_CTRL): return 32'h1;
      int'(REG_MAJORITY): return 32'h7;
      int'(REG_DEAD_LAYERS): return 32'h3F;
      int'(REG_BANK_ENABLE): return 32'((64'd1 << BANKS) - 1);
      int'(REG_CHI2_CUT), int'(REG_CHI2_CUT_5P): return 32'h3_FFFF;
      int'(REG_DUP_THRESHOLD): return 32'h7;
      int'(REG_OUT_LATENCY), int'(REG_INPUT_DEADLINE), int'(REG_ENC_DEADLINE): return 32'h3FF;
      int'(REG_COMB_DEADLINE), int'(REG_DUP_DEADLINE): return 32'h3FF;
      int'(REG_READBACK_ADDR): return 32'h0FFF_FFFF;
      int'(REG_USAGE_CTRL): return 32'h3;
      int'(REG_USAGE_ADDR): return 32'h3FFF;
      int'(REG_FILTER_CTRL): return 32'h1;
      default: return 32'h0;
    endcase
  endfunction

  function automatic void model_reset();
    model_run = 1'b0;
    model_rw.delete();
    model_rw[int'(REG_MAJORITY)] = 32'd5;
    model_rw[int'(REG_DEAD_LAYERS)] = 32'd0;
    model_rw[int'(REG_BANK_ENABLE)] = 32'((64'd1 << BANKS) - 1);
    model_rw[int'(REG_CHI2_CUT)] = 32'h3_FFFF;
    model_rw[int'(REG_CHI2_CUT_5P)] = 32'h3_FFFF;
    model_rw[int'(REG_DUP_THRESHOLD)] = 32'd3;
    model_rw[int'(REG_OUT_LATENCY)] = 32'd576;
    model_rw[int'(REG_INPUT_DEADLINE)] = 32'd256;
    model_rw[int'(REG_ENC_DEADLINE)] = 32'd384;
    model_rw[int'(REG_COMB_DEADLINE)] = 32'd416;
    model_rw[int'(REG_DUP_DEADLINE)] = 32'd432;
    model_rw[int'(REG_USAGE_CTRL)] = 32'd0;
    model_rw[int'(REG_FILTER_CTRL)] = 32'd0;
    model_discard_flag = 1'b0;
    model_written = '0;
    model_readback_addr = '0;
    model_readback_valid = 1'b0;
    model_readback_data = '0;
    model_readback_entry = '0;
    foreach (model_layer_count[layer, cls]) model_layer_count[layer][cls] = '0;
    foreach (model_event_count[index]) model_event_count[index] = '0;
    foreach (model_hwm[mark]) model_hwm[mark] = '0;
    model_last_slot = SLOTS - 1;
    model_any_opened = 1'b0;
    model_last_id = '0;
    model_not_scanned = '0;
    model_vetoed = '0;
    model_usage_addr = '0;
    model_usage_done = 1'b0;
    model_usage_count = '0;
    model_sweep = SWEEP_IDLE;
  endfunction

  // Loader address rules of the interface specification
  function automatic bit target_in_range(input logic [3:0] target, input logic [23:0] addr);
    case (target)
      4'd0: return int'(addr) < PATTERNS;
      4'd1, 4'd2: return addr[14:12] <= 3'd5;
      4'd3: return (addr[8:6] <= 3'd6) && (addr[5:2] <= 4'd11);
      4'd4: return (addr[6:4] <= 3'd6) && (addr[3:0] <= 4'd12);
      default: return 1'b0;
    endcase
  endfunction

  // Entry key with the ignored address bits taken out
  function automatic longint table_key(input logic [3:0] target, input logic [23:0] addr);
    case (target)
      4'd0: return (longint'(target) << 24) | longint'(addr[13:0]);
      4'd1: return (longint'(target) << 24) | longint'(addr[14:0]);
      4'd2: return (longint'(target) << 24) | longint'({addr[14:12], addr[3:0]});
      4'd4: return (longint'(target) << 24) | longint'(addr[6:0]);
      default: return (longint'(target) << 24) | longint'(addr[8:0]);
    endcase
  endfunction

  function automatic logic [95:0] table_bits(input logic [3:0] target, input logic [23:0] addr,
                                             input logic [95:0] data);
    int width;
    case (target)
      4'd0: width = 73;
      4'd1: width = 48;
      4'd2: width = 64;
      4'd4: width = (addr[3:0] == 4'd12) ? 7 : 90;
      default: width = (addr[1:0] == 2'd3) ? 36 : 72;
    endcase
    return data & ((96'd1 << width) - 96'd1);
  endfunction

  function automatic logic [31:0] popcount(input logic [SLOTS-1:0] bits);
    logic [31:0] total = 0;
    foreach (bits[index]) total += 32'(bits[index]);
    return total;
  endfunction

  function automatic logic [31:0] expected_word(input int addr);
    int word_addr = addr & ~3;
    case (word_addr)
      int'(REG_CTRL): return 32'(model_run);
      int'(REG_STATUS):
      return popcount(
          slot_busy
      ) | (32'(model_run) << 4) | (32'(!model_run && slot_busy == 0) << 5) |
          (32'(model_sweep != SWEEP_IDLE) << 6);
      int'(REG_LOADER_STATUS):
      return 32'(model_discard_flag) | (32'(!model_run && slot_busy != 0) << 1)
          | (32'(model_written) << 16);
      int'(REG_READBACK_ADDR): return model_readback_addr;
      int'(REG_READBACK_STATUS): return 32'(model_readback_valid);
      int'(REG_READBACK_DATA0): return model_readback_data[31:0];
      int'(REG_READBACK_DATA1): return model_readback_data[63:32];
      int'(REG_READBACK_DATA2): return model_readback_data[95:64];
      int'(REG_BUILD):
      return 32'(BANKS) | (32'(LANES) << 8) | (32'($clog2(
          PATTERNS_PER_BANK
      )) << 12) | (32'(COMB_CAP) << 16);
      int'(REG_VERSION): return 32'h0001_0000;
      int'(REG_LAST_EVENT_ID): return 32'(model_last_id);
      int'(REG_USAGE_ADDR): return 32'(model_usage_addr);
      int'(REG_USAGE_DATA): return 32'(model_usage_count) | (32'(model_usage_done) << 31);
      default: ;
    endcase
    if (model_rw.exists(word_addr)) begin
      return model_rw[word_addr];
    end
    if (word_addr >= 'h100 && word_addr < 'h400) begin
      int layer = (word_addr - 'h100) / 'h80;
      int cls = (word_addr % 'h80) / 4;
      return (cls < CLS_COUNT_USED) ? model_layer_count[layer][cls] : 32'h0;
    end
    if (word_addr >= 'h400 && word_addr < 'h400 + 4 * EV_COUNTERS) begin
      int index = (word_addr - 'h400) / 4;
      if (index == EV_NOT_SCANNED) return model_not_scanned;
      if (index == EV_VETOED) return model_vetoed;
      return (index < EV_STROBES) ? model_event_count[index] : 32'(model_hwm[index-EV_STROBES]);
    end
    return 32'h0;
  endfunction

  // ==========================================================================
  // MONITOR
  // ==========================================================================
  logic [AXIL_ADDR_W-1:0] aw_queue[$];
  logic [31:0] w_data_queue[$];
  logic [3:0] w_strb_queue[$];
  bit b_open = 0;
  read_mode_e read_mode = READ_EXACT;
  read_mode_e pending_mode;
  bit read_sample_due = 0;
  bit read_open = 0;
  logic [31:0] read_expected;
  logic [AXIL_ADDR_W-1:0] read_addr;
  bit read_exact;
  logic [SLOTS-1:0] busy_prev = '0;

  typedef struct {
    longint due;
    logic [3:0] target;
    logic [23:0] addr;
    logic [95:0] data;
  } expected_write_t;
  expected_write_t write_queue[$];
  bit discard_due = 0;

  typedef struct {
    longint due;
    logic [95:0] data;
  } answer_t;
  answer_t answer_queue[$];
  int owner_latency = 1;
  logic [95:0] owner_table[longint];

  // A read that an owner has not served yet. comb's copy serves from the cycle after the read
  // and the map lanes from its cycle, each in a cycle without a write of another entry of
  // its own, with the table as before that cycle's write.
  typedef struct {
    bit active;
    logic [3:0] target;
    logic [23:0] addr;
    longint first;
  } owner_read_t;
  owner_read_t owner_read = '{active: 0, target: '0, addr: '0, first: 0};

  bit expect_table_read = 0;
  bit expect_table_read_next = 0;
  bit load_hold = 0;  // TREADY low for a readback in flight
  bit load_hold_next = 0;
  bit readback_open = 0;
  bit bound_reported = 0;
  longint readback_effect_cycle = 0;
  int readback_longest = 0;  // BVALID to the status bit, in cycles
  longint last_write_cycle = 0;  // BVALID rise of the last write
  longint last_beat_cycle = 0;  // the last loader beat taken
  bit local_answer_due = 0;
  bit local_answer_next = 0;
  int answers_seen = 0;
  int table_reads_seen = 0;
  int flushes_seen = 0;
  int clears_seen = 0;
  int beats_taken = 0;
  int beats_written_seen = 0;
  int beats_discarded = 0;
  int reads_checked = 0;

  // Usage count reads and the sweep, towards the bank model
  typedef struct {
    longint due;
    logic [USAGE_COUNT_W-1:0] data;
  } count_answer_t;
  count_answer_t count_queue[$];
  int count_latency = 4;
  bit expect_count_read = 0;
  bit usage_local_due = 0;
  bit sweep_due = 0;
  bit block_empty_prev = 0;
  bit sweep_busy_prev = 0;
  sweep_state_e sweep_state_write;  // state of the cycle before the write takes effect
  bit usage_pending = 0;
  bit usage_answered = 0;
  int count_reads_seen = 0;
  int count_answers_seen = 0;
  int sweeps_seen = 0;
  int frozen_seen = 0;
  int sweep_left = 0;
  int hold_left = 0;
  bit hold_request = 0;
  bit sweep_ordered = 0;  // pulse seen at the last falling edge

  // Apply a write in the cycle it takes effect
  function automatic void apply_write(input int addr, input logic [31:0] data,
                                      input logic [3:0] strb, output bit flush_now,
                                      output bit clear_now);
    logic [31:0] mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    int word_addr = addr & ~3;
    logic [31:0] ones = data & mask;
    flush_now = 1'b0;
    clear_now = 1'b0;
    if (word_addr == int'(REG_CTRL)) begin
      if (strb[0]) model_run = data[0];
      flush_now = ones[1];
      clear_now = ones[2];
    end else if (word_addr == int'(REG_LOADER_STATUS)) begin
      if (ones[0]) model_discard_flag = 1'b0;
    end else if (word_addr == int'(REG_READBACK_ADDR)) begin
      logic [31:0] merged = (model_readback_addr & ~mask) | (data & mask);
      model_readback_addr = merged & rw_mask(word_addr);
      model_readback_valid = 1'b0;
      readback_open = 1;
      bound_reported = 0;
      readback_effect_cycle = cycle;
      // A beat taken in this cycle comes after the readback
      model_readback_entry = '0;
      if (target_in_range(model_readback_addr[27:24], model_readback_addr[23:0])) begin
        automatic longint key = table_key(model_readback_addr[27:24], model_readback_addr[23:0]);
        if (model_table.exists(key)) model_readback_entry = model_table[key];
        if (model_readback_addr[27:24] == 4'd0) expect_table_read = 1'b1;
        else expect_table_read_next = 1'b1;
        load_hold_next = 1'b1;
      end else begin
        local_answer_next = 1'b1;
      end
    end else if (word_addr == int'(REG_USAGE_ADDR)) begin
      logic [31:0] merged = (32'(model_usage_addr) & ~mask) | (data & mask);
      model_usage_addr = ROAD_ID_W'(merged & rw_mask(word_addr));
      model_usage_done = 1'b0;
      usage_pending = 1;
      // While a sweep waits or runs, the count after it is zero
      if (int'(model_usage_addr) < PATTERNS && sweep_state_write == SWEEP_IDLE) begin
        expect_count_read = 1'b1;
      end else begin
        usage_local_due = 1'b1;
      end
    end else if (model_rw.exists(word_addr)) begin
      logic [31:0] merged = (model_rw[word_addr] & ~mask) | (data & mask);
      model_rw[word_addr] = merged & rw_mask(word_addr);
      // A clear written while stopped and no sweep is under way
      if (word_addr == int'(REG_USAGE_CTRL) && ones[1] && !model_run
          && model_sweep == SWEEP_IDLE) begin
        model_sweep = SWEEP_WAIT;
      end
    end
  endfunction

  always @(negedge clk) begin
    bit flush_now;
    bit clear_now;
    bit answered;
    bit discard_now;
    int last_slot_before;
    longint refused_sum;
    cycle++;
    if (cycle > longint'(WATCHDOG_CYCLES)) begin
      $error("watchdog: %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end

    if (!rst_n) begin
      check(!axil_awready && !axil_wready && !axil_arready && !ld_tready,
            "a ready is high during reset");
      check(!axil_bvalid && !axil_rvalid, "a valid is high during reset");
      model_reset();
      aw_queue.delete();
      w_data_queue.delete();
      w_strb_queue.delete();
      write_queue.delete();
      answer_queue.delete();
      b_open = 0;
      read_sample_due = 0;
      read_open = 0;
      discard_due = 0;
      expect_table_read = 0;
      expect_table_read_next = 0;
      owner_read.active = 0;
      load_hold = 0;
      load_hold_next = 0;
      readback_open = 0;
      local_answer_due = 0;
      local_answer_next = 0;
      busy_prev = '0;
      count_queue.delete();
      expect_count_read = 0;
      usage_local_due = 0;
      sweep_due = 0;
      block_empty_prev = 0;
      sweep_busy_prev = 0;
      usage_pending = 0;
      usage_answered = 0;
    end else begin
      flush_now = 1'b0;
      clear_now = 1'b0;

      // Sweep steps on the bank's state of the last cycle
      sweep_state_write = model_sweep;
      sweep_due = 0;
      case (model_sweep)
        SWEEP_WAIT:
        if (block_empty_prev) begin
          model_sweep = SWEEP_START;
          sweep_due   = 1;
        end
        SWEEP_START: if (sweep_busy_prev) model_sweep = SWEEP_RUN;
        SWEEP_RUN: if (!sweep_busy_prev) model_sweep = SWEEP_IDLE;
        default: ;
      endcase

      // Write address and data, in any order
      if (axil_awvalid && axil_awready) aw_queue.push_back(axil_awaddr);
      if (axil_wvalid && axil_wready) begin
        w_data_queue.push_back(axil_wdata);
        w_strb_queue.push_back(axil_wstrb);
      end
      if (axil_bvalid && !b_open) begin
        b_open = 1;
        last_write_cycle = cycle;
        check(aw_queue.size() == 1 && w_data_queue.size() == 1, "BVALID without both halves");
        if (aw_queue.size() > 0 && w_data_queue.size() > 0) begin
          apply_write(int'(aw_queue.pop_front()), w_data_queue.pop_front(),
                      w_strb_queue.pop_front(), flush_now, clear_now);
        end
      end
      if (axil_bvalid) check(axil_bresp == 2'b00, "BRESP not OKAY");
      if (axil_bvalid && axil_bready) b_open = 0;

      // Pulses
      check(flush == flush_now, $sformatf("flush pulse %0b, expected %0b", flush, flush_now));
      if (flush) flushes_seen++;
      if (clear_now) clears_seen++;

      // Control outputs follow the model
      check(run == (model_run && model_sweep == SWEEP_IDLE), "o_run differs from the model");
      check(count_sweep == sweep_due, $sformatf(
            "sweep pulse %0b, expected %0b", count_sweep, sweep_due));
      if (count_sweep) begin
        sweeps_seen++;
        sweep_ordered = 1;
      end
      check(
          active.majority == 3'(model_rw[int'(REG_MAJORITY)]) &&
                active.dead_layers == 6'(model_rw[int'(REG_DEAD_LAYERS)]) &&
                active.bank_enable == 16'(model_rw[int'(REG_BANK_ENABLE)]) &&
                active.chi2_cut == 18'(model_rw[int'(REG_CHI2_CUT)]) &&
                active.chi2_cut_5p == 18'(model_rw[int'(REG_CHI2_CUT_5P)]) &&
                active.dup_threshold == 3'(model_rw[int'(REG_DUP_THRESHOLD)]) &&
                active.out_latency == 10'(model_rw[int'(REG_OUT_LATENCY)]) &&
                active.input_deadline == 10'(model_rw[int'(REG_INPUT_DEADLINE)]) &&
                active.enc_deadline == 10'(model_rw[int'(REG_ENC_DEADLINE)]) &&
                active.comb_deadline == 10'(model_rw[int'(REG_COMB_DEADLINE)]) &&
                active.dup_deadline == 10'(model_rw[int'(REG_DUP_DEADLINE)]) &&
                active.count_freeze == model_rw[int'(REG_USAGE_CTRL)][0] &&
                active.count_clear == model_rw[int'(REG_USAGE_CTRL)][1] &&
                active.filter_enable == model_rw[int'(REG_FILTER_CTRL)][0],
          "o_active differs from the threshold registers");

      // Read sampling: the value of the cycle after the address is taken
      if (read_sample_due) begin
        read_sample_due = 0;
        read_expected   = expected_word(int'(read_addr));
      end
      if (axil_arvalid && axil_arready) begin
        read_addr = axil_araddr;
        read_exact = (read_mode == READ_EXACT);
        read_sample_due = 1;
        read_open = 1;
      end
      if (axil_rvalid && axil_rready) begin
        check(read_open, "R beat without a read");
        check(axil_rresp == 2'b00, "RRESP not OKAY");
        if (read_exact) begin
          check(axil_rdata == read_expected, $sformatf(
                "read 0x%03h: 0x%08h, expected 0x%08h", read_addr, axil_rdata, read_expected));
          reads_checked++;
        end
        read_open = 0;
      end

      // Loader gating and table writes
      check(ld_tready == ((model_run || slot_busy == '0) && !load_hold),
            "loader TREADY breaks the gating rule");
      discard_now = discard_due;
      discard_due = 0;
      if (write_queue.size() > 0) begin
        check(write_queue[0].due >= cycle, "a table write is missing");
      end
      if (table_write.valid) begin
        beats_written_seen++;
        if (write_queue.size() == 0) begin
          check(0, "table write without a loader beat");
        end else begin
          automatic expected_write_t expected = write_queue.pop_front();
          check(
              expected.due == cycle && table_write.target == expected.target &&
                    table_write.addr == expected.addr && table_write.data == expected.data,
              $sformatf(
              "table write %0h/%06h differs from the beat", table_write.target, table_write.addr));
        end
        model_written = clear_now ? 16'd0 : model_written + 16'd1;
      end else if (clear_now) begin
        model_written = '0;
      end
      if (ld_tvalid && ld_tready) begin
        automatic logic [ 3:0] target = ld_tdata[127:124];
        automatic logic [23:0] addr = ld_tdata[119:96];
        automatic logic [95:0] data = ld_tdata[95:0];
        beats_taken++;
        last_beat_cycle = cycle;
        if (!model_run && target_in_range(target, addr)) begin
          write_queue.push_back('{due: cycle + 1, target: target, addr: addr, data: data});
          model_table[table_key(target, addr)] = table_bits(target, addr, data);
        end else begin
          model_discard_flag = 1'b1;
          discard_due = 1;
          beats_discarded++;
        end
      end

      // Readback owners
      answered = 0;
      if (owner_answers() != 0) begin
        answered = 1;
        answers_seen++;
      end
      check(table_read.valid == expect_table_read, $sformatf(
            "table read %0b, expected %0b", table_read.valid, expect_table_read));
      if (table_read.valid) begin
        table_reads_seen++;
        check(
            table_read.target == model_readback_addr[27:24] &&
                  table_read.addr == model_readback_addr[23:0],
            "table read address");
        check(!owner_read.active, "table read while another is unserved");
        owner_read = '{
            active: 1,
            target: table_read.target,
            addr: table_read.addr,
            first: (table_read.target == 4'd0) ? cycle + 1 : cycle
        };
      end
      expect_table_read = expect_table_read_next;
      expect_table_read_next = 0;
      if (owner_read.active && cycle >= owner_read.first) begin
        automatic longint key = table_key(owner_read.target, owner_read.addr);
        automatic bit waits = 0;
        if (table_write.valid && table_write.target == owner_read.target && table_key(
                table_write.target, table_write.addr
            ) != key) begin
          waits = owner_read.target == 4'd0
              || (owner_read.target == 4'd1 && table_write.addr[14:12] == owner_read.addr[14:12]);
        end
        if (!waits) begin
          answer_queue.push_back('{due: cycle + longint'(owner_latency),
                                 data: owner_table.exists(key) ? owner_table[key] : '0});
          owner_read.active = 0;
        end
      end
      if (table_write.valid) begin
        owner_table[table_key(table_write.target, table_write.addr)] =
            table_bits(table_write.target, table_write.addr, table_write.data);
      end
      if (answered || local_answer_due) begin
        // The status bit is set in the next cycle
        automatic int took = int'(cycle + 1 - readback_effect_cycle);
        model_readback_valid = 1'b1;
        model_readback_data = model_readback_entry;
        readback_open = 0;
        load_hold = 0;
        if (took > readback_longest) readback_longest = took;
      end
      if (readback_open && cycle + 1 - readback_effect_cycle > 64 && !bound_reported) begin
        check(0, "readback not answered within 64 cycles");
        bound_reported = 1;
      end
      if (load_hold_next) load_hold = 1;
      load_hold_next = 0;
      local_answer_due = local_answer_next;
      local_answer_next = 1'b0;

      // Usage count read: one request to the bank, one answer back
      check(count_read == expect_count_read, $sformatf(
            "count read %0b, expected %0b", count_read, expect_count_read));
      if (count_read) begin
        automatic
        logic [USAGE_COUNT_W-1:0]
        value = ($urandom_range(
            7, 0
        ) == 0) ? '1 : USAGE_COUNT_W'($urandom);
        count_reads_seen++;
        check(count_addr == model_usage_addr, $sformatf(
              "count read of %0d, expected %0d", count_addr, model_usage_addr));
        count_queue.push_back('{due: cycle + longint'(count_latency), data: value});
      end
      expect_count_read = 0;
      if (count_valid || usage_local_due) begin
        if (count_valid) count_answers_seen++;
        model_usage_done = 1'b1;
        model_usage_count = count_valid ? count_data : '0;
        usage_answered = 1;
      end
      usage_local_due = 0;

      // Counters: a clear drops the increments of its own cycle
      if (clear_now) begin
        foreach (model_layer_count[layer, cls]) model_layer_count[layer][cls] = '0;
        foreach (model_event_count[index]) model_event_count[index] = '0;
        foreach (model_hwm[mark]) model_hwm[mark] = '0;
        model_not_scanned = '0;
        model_vetoed = '0;
      end else begin
        automatic longint vetoed = longint'(model_vetoed) + longint'($countones(veto));
        model_vetoed = (vetoed > longint'(32'hFFFF_FFFF)) ? COUNT_MAX : 32'(vetoed);
        if (scan_frozen && model_not_scanned != COUNT_MAX) model_not_scanned++;
        foreach (model_layer_count[layer, cls]) begin
          if (layer_strobe[layer][cls] && model_layer_count[layer][cls] != COUNT_MAX)
            model_layer_count[layer][cls]++;
        end
        // Refused IDs come as a count of the cycle, and their strobe bit counts nothing
        foreach (model_event_count[index]) begin
          if ((event_strobe[index] || (index == EV_LOADER_DISCARD && discard_now))
              && index != EV_REFUSED && model_event_count[index] != COUNT_MAX)
            model_event_count[index]++;
        end
        refused_sum = longint'(model_event_count[EV_REFUSED]) + longint'(refused_count);
        model_event_count[EV_REFUSED] = refused_sum > longint'(COUNT_MAX_WORD)
            ? COUNT_MAX_WORD : 32'(refused_sum);
        foreach (model_hwm[mark]) begin
          if (hwm[mark] > model_hwm[mark]) model_hwm[mark] = hwm[mark];
        end
      end

      // Last opened event: slots open in round-robin order, and the ID may
      // still change while the event is open
      last_slot_before = model_last_slot;
      for (int step = 1; step <= SLOTS; step++) begin
        automatic int slot = (last_slot_before + step) % SLOTS;
        if (slot_busy[slot] && !busy_prev[slot]) begin
          model_last_slot  = slot;
          model_any_opened = 1'b1;
        end
      end
      if (model_any_opened && slot_busy[model_last_slot]) begin
        model_last_id = slot_status[model_last_slot].event_id;
      end
      busy_prev = slot_busy;
      block_empty_prev = slot_busy == '0 && !copy_hold && !sweep_busy && !usage_pending;
      if (usage_answered) usage_pending = 0;
      usage_answered  = 0;
      sweep_busy_prev = sweep_busy;
      if (scan_frozen) frozen_seen++;
    end
  end

  // Bank model: a sweep raises the busy flag from the next cycle for a while,
  // and each count read is answered once after its latency

  always @(posedge clk) begin
    #DRIVE_SKEW;
    count_valid = 1'b0;
    count_data  = USAGE_COUNT_W'($urandom);
    if (!rst_n) begin
      // The banks sweep after reset on their own
      sweep_left = $urandom_range(140, 20);
      sweep_ordered = 0;
      hold_left = 0;
      sweep_busy = 1'b1;
      copy_hold = 1'b1;
    end else begin
      if (sweep_ordered) begin
        sweep_ordered = 0;
        sweep_left = $urandom_range(140, 2);
      end else if (sweep_left > 0) begin
        sweep_left--;
      end
      sweep_busy = sweep_left > 0;
      if (hold_left > 0) hold_left--;
      copy_hold = sweep_busy || hold_request || hold_left > 0;
      if (count_queue.size() > 0 && count_queue[0].due == cycle + 1) begin
        count_valid = 1'b1;
        count_data  = count_queue.pop_front().data;
      end
    end
  end

  // Readback owner: drives an answer for the cycle it falls due in
  always @(posedge clk) begin
    #DRIVE_SKEW;
    // Data without valid is noise that must be ignored
    foreach (table_rdata[owner]) begin
      table_rdata[owner] = '{valid: 1'b0, data: {$urandom, $urandom, $urandom}};
    end
    if (!rst_n) begin
      table_rdata = '0;
    end else if (answer_queue.size() > 0 && answer_queue[0].due == cycle + 1) begin
      table_rdata[$urandom_range(TABLE_OWNERS-1)] = '{valid: 1'b1,
                                                      data: answer_queue.pop_front().data};
    end
  end

  function automatic int owner_answers();
    int answers = 0;
    foreach (table_rdata[owner]) answers += int'(table_rdata[owner].valid);
    return answers;
  endfunction

  // ==========================================================================
  // AXI4-LITE MASTER
  // ==========================================================================
  // Inputs change just after a rising edge and are sampled at the falling
  // edge, so no sampling depends on the scheduling order of the simulator.
  typedef enum int {
    CH_AW,
    CH_W,
    CH_B,
    CH_AR,
    CH_R,
    CH_LOADER
  } channel_e;

  function automatic bit fires(input channel_e channel);
    case (channel)
      CH_AW: return axil_awvalid && axil_awready;
      CH_W: return axil_wvalid && axil_wready;
      CH_B: return axil_bvalid && axil_bready;
      CH_AR: return axil_arvalid && axil_arready;
      CH_R: return axil_rvalid && axil_rready;
      default: return ld_tvalid && ld_tready;
    endcase
  endfunction

  task automatic wait_cycles(input int count);
    repeat (count) begin
      @(posedge clk);
      #DRIVE_SKEW;
    end
  endtask

  // Returns after the rising edge that completes the transfer
  task automatic handshake(input channel_e channel, input int limit = HANDSHAKE_LIMIT);
    bit fired;
    int waited = 0;
    do begin
      @(negedge clk);
      fired = fires(channel);
      @(posedge clk);
      #DRIVE_SKEW;
      waited++;
    end while (!fired && waited < limit);
    check(fired, $sformatf(
          "no handshake on channel %s (run %0b, busy %02h)", channel.name(), run, slot_busy));
  endtask

  // Returns after the rising edge that ends the first cycle with the valid high
  task automatic wait_valid(input channel_e channel);
    bit seen;
    int waited = 0;
    do begin
      @(negedge clk);
      seen = (channel == CH_B) ? axil_bvalid : axil_rvalid;
      @(posedge clk);
      #DRIVE_SKEW;
      waited++;
    end while (!seen && waited < HANDSHAKE_LIMIT);
    check(seen, $sformatf("no valid on channel %s", channel.name()));
  endtask

  task automatic send_aw(input logic [AXIL_ADDR_W-1:0] addr, input int delay);
    wait_cycles(delay);
    axil_awvalid = 1'b1;
    axil_awaddr  = addr;
    handshake(CH_AW);
    axil_awvalid = 1'b0;
    axil_awaddr  = AXIL_ADDR_W'($urandom);
  endtask

  task automatic send_w(input logic [31:0] data, input logic [3:0] strb, input int delay);
    wait_cycles(delay);
    axil_wvalid = 1'b1;
    axil_wdata  = data;
    axil_wstrb  = strb;
    handshake(CH_W);
    axil_wvalid = 1'b0;
    axil_wdata  = $urandom;
  endtask

  task automatic take_b(input int delay);
    if ($urandom_range(3, 0) == 0) begin
      axil_bready = 1'b1;
    end else begin
      axil_bready = 1'b0;
      wait_valid(CH_B);
      wait_cycles(delay);
      axil_bready = 1'b1;
    end
    handshake(CH_B);
    axil_bready = 1'b0;
  endtask

  // AW first, W first or together, with random gaps and B back-pressure
  task automatic axi_write(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    int order = $urandom_range(2, 0);
    int gap = $urandom_range(4, 1);
    int aw_delay = (order == 1) ? gap : 0;
    int w_delay = (order == 0) ? gap : 0;
    int b_delay = $urandom_range(4, 0);
    // Start a cycle after the last transfer ended, because some simulators do
    // not keep the order of nonblocking writes from two processes in one step
    @(posedge clk);
    #DRIVE_SKEW;
    fork
      send_aw(addr, aw_delay);
      send_w(data, strb, w_delay);
      take_b(b_delay);
    join
  endtask

  task automatic axi_read(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data,
                          input read_mode_e mode = READ_EXACT);
    bit fired;
    int waited = 0;
    @(posedge clk);
    #DRIVE_SKEW;
    read_mode = mode;
    axil_arvalid = 1'b1;
    axil_araddr = addr;
    axil_rready = ($urandom_range(3, 0) == 0);
    handshake(CH_AR);
    axil_arvalid = 1'b0;
    axil_araddr  = AXIL_ADDR_W'($urandom);
    if (!axil_rready) begin
      wait_valid(CH_R);
      wait_cycles($urandom_range(4, 0));
      axil_rready = 1'b1;
    end
    do begin
      @(negedge clk);
      fired = fires(CH_R);
      data  = axil_rdata;
      @(posedge clk);
      #DRIVE_SKEW;
      waited++;
    end while (!fired && waited < HANDSHAKE_LIMIT);
    check(fired, "no R beat");
    axil_rready = 1'b0;
  endtask

  task automatic read_check(input logic [AXIL_ADDR_W-1:0] addr);
    logic [31:0] data;
    axi_read(addr, data, READ_EXACT);
  endtask

  // ==========================================================================
  // STIMULUS HELPERS
  // ==========================================================================
  task automatic quiet(input int cycles = 4);
    layer_strobe  = '0;
    event_strobe  = '0;
    refused_count = '0;
    veto          = '0;
    scan_frozen   = 1'b0;
    wait_cycles(cycles);
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    axil_awvalid = 1'b0;
    axil_wvalid = 1'b0;
    axil_arvalid = 1'b0;
    axil_bready = 1'b0;
    axil_rready = 1'b0;
    ld_tvalid = 1'b0;
    layer_strobe = '0;
    event_strobe = '0;
    refused_count = '0;
    hwm = '0;
    veto = '0;
    slot_busy = '0;
    slot_status = '0;
    scan_frozen = 1'b0;
    hold_request = 0;
    hold_left = 0;
    wait_cycles(cycles);
  endtask

  function automatic logic [LOADER_W-1:0] make_beat(input bit in_range);
    logic [ 3:0] target;
    logic [23:0] addr = 24'($urandom);
    logic [95:0] data = {$urandom, $urandom, $urandom};
    if (in_range) begin
      target = 4'($urandom_range(4, 0));
      case (target)
        4'd0: addr = 24'($urandom_range(PATTERNS - 1, 0));
        4'd1, 4'd2: addr[14:12] = 3'($urandom_range(5, 0));
        4'd4: begin
          addr[6:4] = 3'($urandom_range(6, 0));
          addr[3:0] = 4'($urandom_range(12, 0));
        end
        default: begin
          addr[8:6] = 3'($urandom_range(6, 0));
          addr[5:2] = 4'($urandom_range(11, 0));
        end
      endcase
    end else begin
      case ($urandom_range(
          6, 0
      ))
        0: target = 4'($urandom_range(15, 5));
        6: begin
          // A road ID of the build with one or more bits above bit 13
          target = 4'd0;
          addr[13:0] = 14'($urandom_range(PATTERNS - 1, 0));
          if (addr[23:14] == '0) addr[23:14] = 10'd1 << $urandom_range(9, 0);
        end
        4: begin
          target = 4'd4;
          addr[6:4] = 3'd7;
        end
        5: begin
          target = 4'd4;
          addr[6:4] = 3'($urandom_range(6, 0));
          addr[3:0] = 4'($urandom_range(15, 13));
        end
        1: begin
          target = 4'($urandom_range(2, 1));
          addr[14:12] = 3'($urandom_range(7, 6));
        end
        2: begin
          target = 4'd3;
          addr[8:6] = 3'd7;
        end
        default: begin
          target = 4'd3;
          addr[8:6] = 3'($urandom_range(6, 0));
          addr[5:2] = 4'($urandom_range(15, 12));
        end
      endcase
      // A pattern beyond the build is only possible in a small build
      if (PATTERNS < MAX_PATTERNS && $urandom_range(1, 0) == 1) begin
        target = 4'd0;
        addr[13:0] = 14'($urandom_range(MAX_PATTERNS - 1, PATTERNS));
      end
    end
    return {target, 4'($urandom), addr, data};
  endfunction

  // Stream beats with random or back-to-back TVALID
  task automatic stream_beats(input int count, input int in_range_percent, input bit dense);
    for (int beat = 0; beat < count; beat++) begin
      ld_tdata  = make_beat($urandom_range(99, 0) < in_range_percent);
      ld_tlast  = 1'($urandom_range(1, 0));
      ld_tvalid = 1'b1;
      handshake(CH_LOADER, 2000);
      if (!dense) begin
        ld_tvalid = 1'b0;
        wait_cycles($urandom_range(2, 0));
      end
    end
    ld_tvalid = 1'b0;
  endtask

  // ==========================================================================
  // TESTS
  // ==========================================================================
  localparam logic [AXIL_ADDR_W-1:0] RW_REGS[13] = '{
      REG_CTRL,
      REG_MAJORITY,
      REG_DEAD_LAYERS,
      REG_BANK_ENABLE,
      REG_CHI2_CUT,
      REG_DUP_THRESHOLD,
      REG_OUT_LATENCY,
      REG_INPUT_DEADLINE,
      REG_ENC_DEADLINE,
      REG_COMB_DEADLINE,
      REG_DUP_DEADLINE,
      REG_CHI2_CUT_5P,
      REG_FILTER_CTRL
  };

  function automatic void phase(input string name);
    $display("[cycle %0d] %s", cycle, name);
  endfunction

  task automatic test_first_cycle_access();
    logic [31:0] data;
    phase("first cycle access");
    // Valid is raised in the cycle reset ends, so the first cycle carries it
    rst_n = 1'b1;
    axil_arvalid = 1'b1;
    axil_araddr = REG_MAJORITY;
    axil_awvalid = 1'b1;
    axil_awaddr = REG_DUP_THRESHOLD;
    axil_wvalid = 1'b1;
    axil_wdata = 32'd6;
    axil_wstrb = 4'hF;
    axil_bready = 1'b1;
    axil_rready = 1'b1;
    ld_tvalid = 1'b1;
    ld_tdata = make_beat(1'b1);
    @(negedge clk);
    check(axil_arready && axil_awready && axil_wready && ld_tready,
          "a port refused a transfer in the first cycle after reset");
    @(posedge clk);
    #DRIVE_SKEW;
    axil_arvalid = 1'b0;
    axil_awvalid = 1'b0;
    axil_wvalid = 1'b0;
    ld_tvalid = 1'b0;
    fork
      handshake(CH_R);
      handshake(CH_B);
    join
    axil_bready = 1'b0;
    axil_rready = 1'b0;
    wait_cycles(2);
    axi_read(REG_DUP_THRESHOLD, data);
    check(data == 32'd6, "write in the first cycle after reset was lost");
  endtask

  task automatic test_reset_values();
    phase("reset values");
    // Every address, unmapped ones included
    for (int addr = 0; addr < 4096; addr += 4) begin
      read_check(AXIL_ADDR_W'(addr));
    end
  endtask

  task automatic test_access_types();
    phase("access types");
    for (int round = 0; round < 6; round++) begin
      for (int addr = 0; addr < 'h100; addr += 4) begin
        logic [31:0] data = $urandom;
        logic [ 3:0] strb = (round < 2) ? 4'hF : 4'($urandom);
        // Keep run clear and leave the pulse bits alone here
        if (addr == int'(REG_CTRL)) data[2:0] = 3'b000;
        if (addr == int'(REG_LOADER_STATUS)) data[0] = 1'b0;
        axi_write(AXIL_ADDR_W'(addr), data, strb);
        read_check(AXIL_ADDR_W'(addr));
      end
    end
    // Read-only counters ignore writes
    for (int sample = 0; sample < 64; sample ++) begin
      int addr = 'h100 + 4 * $urandom_range(('h1000 - 'h100) / 4 - 1, 0);
      axi_write(AXIL_ADDR_W'(addr), $urandom);
      read_check(AXIL_ADDR_W'(addr));
    end
    // Unaligned addresses select their word
    for (int sample = 0; sample < 16; sample ++) begin
      read_check(AXIL_ADDR_W'(4 * $urandom_range(20, 0) + $urandom_range(3, 1)));
    end
  endtask

  task automatic test_pulses();
    phase("pulses");
    for (int round = 0; round < 40; round++) begin
      logic [31:0] data = 32'($urandom_range(7, 0));
      logic [ 3:0] strb = ($urandom_range(3, 0) == 0) ? 4'hE : 4'hF;
      axi_write(REG_CTRL, data, strb);
      read_check(REG_CTRL);
      read_check(REG_STATUS);
    end
    axi_write(REG_CTRL, 32'h0);
  endtask

  task automatic test_concurrent();
    logic [31:0] data;
    phase("concurrent");
    for (int round = 0; round < 40; round++) begin
      fork
        axi_write(RW_REGS[$urandom_range($size(RW_REGS)-1, 1)], $urandom);
        axi_read(AXIL_ADDR_W'(4 * $urandom_range(20, 0)), data, READ_FREE);
      join
    end
    for (int index = 0; index < $size(RW_REGS); index++) read_check(RW_REGS[index]);
  endtask

  task automatic read_all_counters();
    quiet();
    for (int layer = 0; layer < LAYERS; layer++) begin
      for (int cls = 0; cls < LAYER_CLASSES; cls += (cls < CLS_COUNT_USED) ? 1 : 7) begin
        read_check(AXIL_ADDR_W'('h100 + 'h80 * layer + 4 * cls));
      end
    end
    for (int index = 0; index < 32; index++) begin
      read_check(AXIL_ADDR_W'('h400 + 4 * index));
    end
  endtask

  task automatic drive_strobes(input int cycles, input int percent);
    for (int count = 0; count < cycles; count++) begin
      fill_strobes(percent);
      @(posedge clk);
      #DRIVE_SKEW;
    end
    layer_strobe  = '0;
    event_strobe  = '0;
    refused_count = '0;
    veto          = '0;
    scan_frozen   = 1'b0;
  endtask

  task automatic fill_strobes(input int percent);
    layer_strobes_t [LAYERS-1:0] layers;
    logic [EV_STROBES-1:0] events;
    logic [HWM_COUNT-1:0][15:0] marks;
    foreach (layers[layer, cls]) layers[layer][cls] = ($urandom_range(99, 0) < percent);
    foreach (events[index]) events[index] = ($urandom_range(99, 0) < percent);
    foreach (marks[mark]) marks[mark] = 16'($urandom_range(600, 0));
    layer_strobe = layers;
    event_strobe = events;
    refused_count = ($urandom_range(99, 0) < percent) ? REFUSALS_W'($urandom_range(LAYERS, 1)) : '0;
    hwm = marks;
    foreach (veto[lane]) veto[lane] = ($urandom_range(99, 0) < percent);
    scan_frozen = ($urandom_range(99, 0) < percent);
  endtask

  task automatic test_counters();
    logic [31:0] data;
    phase("counters");
    drive_strobes(300, 50);
    read_all_counters();

    // A clear under steady strobes: the increments of the clear cycle are dropped
    for (int round = 0; round < 4; round++) begin
      fork
        drive_strobes(60, (round == 0) ? 100 : 60);
        begin
          wait_cycles($urandom_range(20, 5));
          axi_write(REG_CTRL, 32'h4);
        end
      join
      read_all_counters();
    end

    // Flush and clear together
    fork
      drive_strobes(40, 100);
      begin
        wait_cycles(10);
        axi_write(REG_CTRL, 32'h6);
      end
    join
    read_all_counters();
    axi_read(REG_CTRL, data);
    check(data == 32'h0, "pulse bits read back as set");
  endtask

  task automatic test_saturation();
    phase("saturation");
    // Start a few counters just below the top and run them into it
    // The forced value stays in the register after the release until the next edge
    quiet();
    @(negedge clk);
    force dut.u_counters.event_count_r[EV_ACCEPTED] = 32'hFFFF_FFFD;
    force dut.u_counters.layer_count_r[3][CLS_CRC] = 32'hFFFF_FFFE;
    force dut.u_counters.not_scanned_count_r = 32'hFFFF_FFFC;
    force dut.u_counters.veto_count_r = 32'hFFFF_FFFA;
    force dut.u_counters.event_count_r[EV_REFUSED] = 32'hFFFF_FFF0;
    model_event_count[EV_ACCEPTED] = 32'hFFFF_FFFD;
    model_event_count[EV_REFUSED] = 32'hFFFF_FFF0;
    model_not_scanned = 32'hFFFF_FFFC;
    model_vetoed = 32'hFFFF_FFFA;
    model_layer_count[3][CLS_CRC] = 32'hFFFF_FFFE;
    @(posedge clk);
    #DRIVE_SKEW;
    release dut.u_counters.event_count_r[EV_ACCEPTED];
    release dut.u_counters.layer_count_r[3][CLS_CRC];
    release dut.u_counters.not_scanned_count_r;
    release dut.u_counters.event_count_r[EV_REFUSED];
    release dut.u_counters.veto_count_r;
    // Three cycles of 3 refused IDs and three of 6 reach the top exactly, then run past it
    for (int count = 0; count < 6; count++) begin
      logic [EV_STROBES-1:0] events = '0;
      layer_strobes_t [LAYERS-1:0] layers = '0;
      events[EV_ACCEPTED] = 1'b1;
      layers[3][CLS_CRC] = 1'b1;
      event_strobe = events;
      layer_strobe = layers;
      refused_count = REFUSALS_W'(count < 3 ? 3 : LAYERS);
      scan_frozen = 1'b1;
      veto = LANES'($urandom_range((1 << LANES) - 1, 1));
      @(posedge clk);
      #DRIVE_SKEW;
    end
    read_all_counters();
    check(model_event_count[EV_ACCEPTED] == 32'hFFFF_FFFF, "model did not saturate");
    check(model_event_count[EV_REFUSED] == 32'hFFFF_FFFF, "model did not saturate refused IDs");
    check(model_not_scanned == 32'hFFFF_FFFF, "model did not saturate the not-scanned counter");
    check(model_vetoed == 32'hFFFF_FFFF, "model did not saturate the veto counter");
  endtask

  task automatic test_loader();
    logic [31:0] data;
    phase("loader");
    // Idle: every in-range beat is written, back to back at one per cycle
    axi_write(REG_CTRL, 32'h0);
    begin
      int taken_before = beats_taken;
      ld_tvalid = 1'b1;
      for (int beat = 0; beat < 64; beat++) begin
        ld_tdata = make_beat(1'b1);
        @(posedge clk);
        #DRIVE_SKEW;
      end
      ld_tvalid = 1'b0;
      @(posedge clk);
      #DRIVE_SKEW;
      check(beats_taken - taken_before == 64, "idle loader did not take one beat per cycle");
    end
    stream_beats(200, 80, 1'b0);
    wait_cycles(4);
    read_check(REG_LOADER_STATUS);

    // Run clear with a busy slot: TREADY stays low until the slot frees
    slot_busy = 8'h10;
    fork
      stream_beats(30, 90, 1'b1);
      begin
        wait_cycles(25);
        read_check(REG_STATUS);
        read_check(REG_LOADER_STATUS);
        slot_busy = 8'h00;
      end
    join
    wait_cycles(4);
    read_check(REG_STATUS);

    // Busy slots that come and go under a stream
    fork
      stream_beats(150, 90, 1'b0);
      begin
        for (int toggle = 0; toggle < 30; toggle++) begin
          slot_busy = ($urandom_range(1, 0) == 1) ? 8'($urandom) : 8'h00;
          wait_cycles($urandom_range(8, 1));
        end
        slot_busy = '0;
      end
    join

    // Run set: beats are taken and discarded
    axi_write(REG_CTRL, 32'h1);
    slot_busy = 8'h03;
    stream_beats(40, 100, 1'b1);
    wait_cycles(4);
    read_check(REG_LOADER_STATUS);
    read_check(REG_STATUS);
    read_check(AXIL_ADDR_W'(REG_EVENT_COUNTERS + 4 * EV_LOADER_DISCARD));
    slot_busy = '0;
    axi_write(REG_CTRL, 32'h0);
    wait_cycles(2);

    // Write one to clear the flag, with and without the byte lane
    axi_write(REG_LOADER_STATUS, 32'h1, 4'hE);
    read_check(REG_LOADER_STATUS);
    axi_write(REG_LOADER_STATUS, 32'h1);
    read_check(REG_LOADER_STATUS);

    // Out of range beats while idle are discarded the same way
    stream_beats(60, 0, 1'b0);
    wait_cycles(4);
    read_check(REG_LOADER_STATUS);
    read_check(AXIL_ADDR_W'(REG_EVENT_COUNTERS + 4 * EV_LOADER_DISCARD));
    axi_write(REG_LOADER_STATUS, 32'h1);
    axi_read(REG_LOADER_STATUS, data);
    check(data[0] == 1'b0, "discard flag did not clear");
  endtask

  task automatic readback(input logic [31:0] addr_word);
    logic [31:0] data;
    int polls = 0;
    axi_write(REG_READBACK_ADDR, addr_word);
    do begin
      axi_read(REG_READBACK_STATUS, data, READ_FREE);
      polls++;
    end while (data[0] == 1'b0 && polls < 50);
    check(polls < 50, "readback never became valid");
    read_check(REG_READBACK_STATUS);
    read_check(REG_READBACK_DATA0);
    read_check(REG_READBACK_DATA1);
    read_check(REG_READBACK_DATA2);
  endtask

  task automatic test_readback();
    logic [31:0] data;
    longint keys[$];
    phase("readback");
    foreach (model_table[key]) keys.push_back(key);
    check(keys.size() > 10, "too few loaded entries for readback");

    for (int round = 0; round < 60; round++) begin
      longint key = keys[$urandom_range(keys.size()-1, 0)];
      logic [3:0] target = 4'(key >> 24);
      logic [23:0] addr = 24'(key);
      // Put the ignored address bits back at random
      if (target == 4'd3) addr[23:9] = 15'($urandom);
      if (target == 4'd4) addr[23:7] = 17'($urandom);
      if (target == 4'd1) addr[23:15] = 9'($urandom);
      if (target == 4'd2) begin
        addr = {9'($urandom), addr[6:4], 8'($urandom), addr[3:0]};
      end
      owner_latency = $urandom_range(12, 1);
      readback({4'($urandom), target, addr});
    end

    // Entries never loaded and addresses outside the build
    for (int round = 0; round < 20; round++) begin
      logic [LOADER_W-1:0] beat = make_beat(round % 2 == 0);
      owner_latency = $urandom_range(6, 1);
      readback({4'h0, beat[127:124], beat[119:96]});
    end

    // The valid bit clears with the write
    owner_latency = 30;
    axi_write(REG_READBACK_ADDR, {4'h0, 4'd0, 24'd5});
    axi_read(REG_READBACK_STATUS, data);
    check(data[0] == 1'b0, "readback valid did not clear with the write");
    wait_cycles(40);
    read_check(REG_READBACK_STATUS);
    read_check(REG_READBACK_DATA0);

    // A second readback while the first is in flight is held back
    owner_latency = 20;
    axi_write(REG_READBACK_ADDR, {4'h0, 4'd0, 24'd7});
    axi_write(REG_READBACK_ADDR, {4'h0, 4'd2, 24'h1003});
    wait_cycles(30);
    read_check(REG_READBACK_ADDR);
    read_check(REG_READBACK_STATUS);
    for (int word = 0; word < 3; word++) read_check(AXIL_ADDR_W'(REG_READBACK_DATA0 + 4 * word));
    check(table_reads_seen == answers_seen, "table reads and answers do not pair up");
  endtask

  // A beat of one entry for the target, with its other address bits at random
  function automatic logic [LOADER_W-1:0] entry_beat(input logic [3:0] target,
                                                     input logic [23:0] addr);
    logic [23:0] field = 24'($urandom);
    case (target)
      4'd0: field = addr;
      4'd1: field[14:0] = addr[14:0];
      4'd2: {field[14:12], field[3:0]} = {addr[14:12], addr[3:0]};
      4'd3: field[8:0] = addr[8:0];
      default: field[6:0] = addr[6:0];
    endcase
    return {target, 4'($urandom), field, $urandom, $urandom, $urandom};
  endfunction

  // AW and W in one cycle, delay cycles after the call, with BREADY high
  task automatic quick_write(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                             input int delay);
    bit aw_done;
    bit w_done;
    wait_cycles(delay);
    axil_awvalid = 1'b1;
    axil_awaddr  = addr;
    axil_wvalid  = 1'b1;
    axil_wdata   = data;
    axil_wstrb   = 4'hF;
    axil_bready  = 1'b1;
    do begin
      @(negedge clk);
      aw_done = fires(CH_AW);
      w_done  = fires(CH_W);
      @(posedge clk);
      #DRIVE_SKEW;
      if (aw_done) axil_awvalid = 1'b0;
      if (w_done) axil_wvalid = 1'b0;
    end while (axil_awvalid || axil_wvalid);
    handshake(CH_B);
    axil_bready = 1'b0;
  endtask

  task automatic send_beat(input logic [LOADER_W-1:0] beat, input int delay);
    wait_cycles(delay);
    ld_tdata  = beat;
    ld_tvalid = 1'b1;
    handshake(CH_LOADER, 2000);
    ld_tvalid = 1'b0;
  endtask

  task automatic wait_readback();
    logic [31:0] data;
    int polls = 0;
    do begin
      axi_read(REG_READBACK_STATUS, data, READ_FREE);
      polls++;
    end while (data[0] == 1'b0 && polls < 50);
    check(polls < 50, "readback never became valid");
    read_check(REG_READBACK_STATUS);
    for (int word = 0; word < 3; word++) read_check(AXIL_ADDR_W'(REG_READBACK_DATA0 + 4 * word));
  endtask

  // A readback that takes effect offset cycles after a loader beat of its entry is taken, with
  // offset 0 meeting the write and a negative offset placing the beat after the readback
  task automatic test_readback_meets_write();
    int write_delay;
    int errors_before;
    longint start;
    phase("readback meets a loader write");
    axi_write(REG_CTRL, 32'h0);
    slot_busy = '0;

    // Cycles from the first drive to BVALID
    wait_cycles(1);
    start = cycle + 1;
    quick_write(REG_DUP_THRESHOLD, 32'd2, 0);
    write_delay = int'(last_write_cycle - start);

    for (int round = 0; round < 40; round++) begin
      logic [3:0] target = 4'(round % 5);
      int offset = (round / 5) % 5 - 1;
      logic [LOADER_W-1:0] beat = make_beat(1'b1);
      logic [LOADER_W-1:0] first;
      logic [LOADER_W-1:0] second;
      logic [23:0] addr;
      while (beat[127:124] != target) beat = make_beat(1'b1);
      addr = beat[119:96];
      first = entry_beat(target, addr);
      second = entry_beat(target, addr);
      owner_latency = $urandom_range(4, 1);
      send_beat(first, 0);
      wait_cycles(4);

      fork
        quick_write(REG_READBACK_ADDR, {4'h0, target, addr},
                    (offset > write_delay) ? offset - write_delay : 0);
        send_beat(second, (offset < write_delay) ? write_delay - offset : 0);
      join
      if (offset >= 0) begin
        check(last_write_cycle - last_beat_cycle == longint'(offset), $sformatf(
              "readback took effect %0d cycles after the beat, wanted %0d",
              last_write_cycle - last_beat_cycle,
              offset
              ));
      end else begin
        check(last_beat_cycle > last_write_cycle, "beat was taken before the readback");
      end
      check(model_readback_entry == table_bits(
            target, addr, (offset > 0) ? second[95:0] : first[95:0]), $sformatf(
            "model entry of target %0d at offset %0d", target, offset));
      // Count only the errors of the data, not those of the port cycle just after BVALID
      wait_cycles(1);
      errors_before = errors;
      wait_readback();
      if (errors > errors_before) begin
        $display("  readback of target %0d failed at offset %0d", target, offset);
      end
      wait_cycles(2);
    end
  endtask

  // A pattern beat whose road ID has a bit above bit 13 lies outside every build
  task automatic test_pattern_high_bits();
    phase("pattern address above the road ID bits");
    axi_write(REG_CTRL, 32'h0);
    slot_busy = '0;
    owner_latency = 2;
    for (int bit_index = 14; bit_index < 24; bit_index++) begin
      logic [23:0] road = 24'($urandom_range(PATTERNS - 1, 0));
      logic [23:0] addr = road | (24'd1 << bit_index);
      int written_before = beats_written_seen;
      axi_write(REG_LOADER_STATUS, 32'h1);
      send_beat(entry_beat(4'd0, addr), 0);
      wait_cycles(3);
      check(beats_written_seen == written_before, $sformatf(
            "pattern beat to 0x%06h was written", addr));
      read_check(REG_LOADER_STATUS);
      read_check(AXIL_ADDR_W'(REG_EVENT_COUNTERS + 4 * EV_LOADER_DISCARD));
      readback({4'h0, 4'd0, addr});
      readback({4'h0, 4'd0, road});
    end
  endtask

  // Loader beats at one per cycle while readbacks are asked for. The beats go to other
  // entries of the readback's own table, and in some rounds also to its entry.
  bit stream_on = 0;
  bit stream_to_entry = 0;
  logic [3:0] stream_target;
  logic [23:0] stream_entry;

  function automatic logic [LOADER_W-1:0] stream_beat();
    logic [LOADER_W-1:0] beat = make_beat(1'b1);
    while (beat[127:124] != stream_target) beat = make_beat(1'b1);
    if (stream_to_entry && $urandom_range(7, 0) == 0) begin
      return entry_beat(stream_target, stream_entry);
    end
    if (stream_target == 4'd1) beat[110:108] = stream_entry[14:12];  // the readback's lane
    if (table_key(stream_target, beat[119:96]) == table_key(stream_target, stream_entry)) begin
      beat[96] = !beat[96];
    end
    return beat;
  endfunction

  task automatic full_rate_stream();
    bit fired;
    ld_tdata  = stream_beat();
    ld_tvalid = 1'b1;
    while (stream_on) begin
      @(negedge clk);
      fired = fires(CH_LOADER);
      @(posedge clk);
      #DRIVE_SKEW;
      if (fired) ld_tdata = stream_beat();
    end
    ld_tvalid = 1'b0;
  endtask

  task automatic test_readback_under_stream();
    int errors_before;
    int taken_before;
    phase("readback under a full-rate loader stream");
    axi_write(REG_CTRL, 32'h0);
    slot_busy = '0;
    readback_longest = 0;
    stream_target = 4'd0;
    stream_entry = 24'($urandom_range(PATTERNS - 1, 0));
    stream_on = 1;
    taken_before = beats_taken;
    fork
      full_rate_stream();
      begin
        for (int round = 0; round < 40; round++) begin
          logic [LOADER_W-1:0] beat = make_beat(1'b1);
          // Patterns and module maps wait for writes, the other tables do not
          stream_target = (round % 4 == 3) ? 4'($urandom_range(4, 2)) : 4'(round % 2);
          while (beat[127:124] != stream_target) beat = make_beat(1'b1);
          stream_entry = beat[119:96];
          stream_to_entry = (round % 3 == 0);
          owner_latency = $urandom_range(4, 1);
          // Run set for a few rounds, where the beats are discarded and still wait
          if (round == 30) axi_write(REG_CTRL, 32'h1);
          wait_cycles($urandom_range(6, 1));
          errors_before = errors;
          axi_write(REG_READBACK_ADDR, {4'h0, stream_target, stream_entry});
          wait_readback();
          if (errors > errors_before) begin
            $display("  readback of target %0d failed in round %0d", stream_target, round);
          end
        end
        stream_on = 0;
      end
    join
    axi_write(REG_CTRL, 32'h0);
    check(beats_taken - taken_before > 400, "loader stream too thin");
    $display("  longest readback %0d cycles, %0d beats taken", readback_longest,
             beats_taken - taken_before);
  endtask

  task automatic open_slot(input int slot, input logic [15:0] id);
    slot_status[slot].event_id = id;
    slot_busy[slot] = 1'b1;
    @(posedge clk);
    #DRIVE_SKEW;
  endtask

  task automatic test_last_event();
    int next_slot = 0;
    logic [15:0] id = 16'($urandom);
    phase("last event");
    for (int round = 0; round < 40; round++) begin
      case ($urandom_range(
          3, 0
      ))
        0: begin
          // Two openings in one cycle, the later slot is the newer event
          slot_status[next_slot].event_id = id;
          slot_status[(next_slot+1)%SLOTS].event_id = id + 16'd1;
          slot_busy[next_slot] = 1'b1;
          slot_busy[(next_slot+1)%SLOTS] = 1'b1;
          @(posedge clk);
          #DRIVE_SKEW;
          next_slot = (next_slot + 2) % SLOTS;
          id += 16'd2;
        end
        1: begin
          // Restore: the newest event takes another ID after it opened
          open_slot(next_slot, id);
          wait_cycles(3);
          slot_status[next_slot].event_id = id + 16'h100;
          @(posedge clk);
          #DRIVE_SKEW;
          next_slot = (next_slot + 1) % SLOTS;
          id += 16'd1;
        end
        default: begin
          open_slot(next_slot, id);
          next_slot = (next_slot + 1) % SLOTS;
          id += 16'($urandom_range(3, 1));
        end
      endcase
      // Release the oldest slots, clearing their status
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_busy[slot] && $urandom_range(
                2, 0
            ) == 0 && slot != (next_slot + SLOTS - 1) % SLOTS) begin
          slot_busy[slot]   = 1'b0;
          slot_status[slot] = '0;
        end
      end
      // Slots must be free before they are taken again
      slot_busy[next_slot] = 1'b0;
      slot_busy[(next_slot+1)%SLOTS] = 1'b0;
      wait_cycles(3);
      read_check(REG_LAST_EVENT_ID);
      read_check(REG_STATUS);
      read_check(REG_LOADER_STATUS);
    end
    slot_busy   = '0;
    slot_status = '0;
    wait_cycles(3);
    read_check(REG_LAST_EVENT_ID);
  endtask

  task automatic test_mid_traffic_reset();
    phase("mid traffic reset");
    // Leave a write half done, a read and a loader stream running
    axil_awvalid = 1'b1;
    axil_awaddr = REG_MAJORITY;
    axil_arvalid = 1'b1;
    axil_araddr = REG_CHI2_CUT;
    ld_tvalid = 1'b1;
    ld_tdata = make_beat(1'b1);
    fill_strobes(50);
    wait_cycles(2);
    do_reset($urandom_range(4, 1));
    test_first_cycle_access();
    test_reset_values_quick();
  endtask

  task automatic test_reset_values_quick();
    for (int addr = 0; addr < 'h68; addr += 4) read_check(AXIL_ADDR_W'(addr));
    read_all_counters();
  endtask

  // ==========================================================================
  // USAGE COUNTS
  // ==========================================================================
  task automatic usage_read(input logic [31:0] addr_word, input logic [3:0] strb = 4'hF);
    logic [31:0] data;
    int polls = 0;
    count_latency = $urandom_range(COUNT_LATENCY_MAX, 1);
    axi_write(REG_USAGE_ADDR, addr_word, strb);
    do begin
      axi_read(REG_USAGE_DATA, data, READ_FREE);
      polls++;
    end while (data[USAGE_DONE] == 1'b0 && polls < 100);
    check(polls < 100, "usage count never became ready");
    read_check(REG_USAGE_DATA);
    read_check(REG_USAGE_ADDR);
  endtask

  task automatic wait_sweep_done();
    logic [31:0] data;
    int polls = 0;
    do begin
      axi_read(REG_STATUS, data, READ_FREE);
      polls++;
    end while (data[STATUS_USAGE_SWEEP] && polls < 200);
    check(polls < 200, "usage sweep never finished");
    read_check(REG_STATUS);
  endtask

  task automatic test_usage_readback();
    logic [31:0] data;
    int answers_before;
    phase("usage count readback");
    for (int round = 0; round < 60; round++) begin
      logic [31:0] word = $urandom;
      // Mostly addresses of the build, the rest beyond it where the build has room
      if ($urandom_range(3, 0) != 0 || PATTERNS == MAX_PATTERNS) begin
        word[ROAD_ID_W-1:0] = ROAD_ID_W'($urandom_range(PATTERNS - 1, 0));
      end else begin
        word[ROAD_ID_W-1:0] = ROAD_ID_W'($urandom_range(MAX_PATTERNS - 1, PATTERNS));
      end
      hold_request = ($urandom_range(2, 0) == 0);
      slot_busy = SLOTS'($urandom);
      usage_read(word, ($urandom_range(4, 0) == 0) ? 4'($urandom) : 4'hF);
    end
    hold_request = 0;
    slot_busy = '0;

    // The done bit clears with the write
    count_latency = 60;
    axi_write(REG_USAGE_ADDR, 32'd3);
    read_check(REG_USAGE_DATA);
    wait_cycles(70);
    read_check(REG_USAGE_DATA);

    // A second read while the first is in flight waits for its answer
    count_latency = COUNT_LATENCY_MAX;
    axi_write(REG_USAGE_ADDR, 32'(PATTERNS - 1));
    answers_before = count_answers_seen;
    axi_write(REG_USAGE_ADDR, 32'd1);
    check(count_answers_seen > answers_before, "second usage read was not held back");
    wait_cycles(COUNT_LATENCY_MAX + 4);
    read_check(REG_USAGE_ADDR);
    read_check(REG_USAGE_DATA);
    check(count_reads_seen == count_answers_seen, "count reads and answers do not pair up");
  endtask

  task automatic test_usage_sweep();
    logic [31:0] data;
    int sweeps_before;
    phase("usage sweep");
    axi_write(REG_CTRL, 32'h0);
    wait_sweep_done();

    // Stopped and empty: the sweep starts at once, and run waits for it
    sweeps_before = sweeps_seen;
    axi_write(REG_USAGE_CTRL, 32'h2);
    read_check(REG_STATUS);
    axi_write(REG_CTRL, 32'h1);
    read_check(REG_CTRL);
    read_check(REG_STATUS);
    wait_sweep_done();
    check(sweeps_seen == sweeps_before + 1, "clear while stopped did not sweep once");

    // Run set: the clear goes to the snapshot alone
    sweeps_before = sweeps_seen;
    axi_write(REG_USAGE_CTRL, 32'h3);
    read_check(REG_USAGE_CTRL);
    read_check(REG_STATUS);
    wait_cycles(10);
    check(sweeps_seen == sweeps_before, "clear with run set swept");

    // Busy slots, then a held copy, keep the sweep waiting
    axi_write(REG_CTRL, 32'h0);
    slot_busy = SLOTS'($urandom_range(255, 1));
    sweeps_before = sweeps_seen;
    axi_write(REG_USAGE_CTRL, 32'h2);
    wait_cycles(30);
    read_check(REG_STATUS);
    // The bank model raises the hold at the next edge, so the slots free a cycle later
    hold_request = 1;
    wait_cycles(1);
    slot_busy = '0;
    wait_cycles(30);
    check(sweeps_seen == sweeps_before, "sweep started while the block was busy");
    axi_write(REG_CTRL, 32'h1);
    read_check(REG_STATUS);
    hold_request = 0;
    wait_sweep_done();
    check(sweeps_seen == sweeps_before + 1, "waiting sweep did not run once");

    // A clear during a sweep starts no second one, nor does one without byte 0
    axi_write(REG_CTRL, 32'h0);
    sweeps_before = sweeps_seen;
    hold_left = 20;
    axi_write(REG_USAGE_CTRL, 32'h2);
    axi_write(REG_USAGE_CTRL, 32'h2);
    wait_sweep_done();
    axi_write(REG_USAGE_CTRL, 32'h2, 4'hE);
    wait_cycles(10);
    read_check(REG_STATUS);
    check(sweeps_seen == sweeps_before + 1, "sweep count after repeated clears");

    // A read during a sweep, waiting or running, reads zero without the bank
    slot_busy = SLOTS'($urandom_range(255, 1));
    axi_write(REG_USAGE_CTRL, 32'h2);
    usage_read(32'($urandom_range(PATTERNS - 1, 0)));
    slot_busy = '0;
    usage_read(32'($urandom_range(PATTERNS - 1, 0)));
    wait_sweep_done();

    // A read in flight holds the sweep back until its answer
    sweeps_before = sweeps_seen;
    count_latency = COUNT_LATENCY_MAX;
    axi_write(REG_USAGE_ADDR, 32'($urandom_range(PATTERNS - 1, 0)));
    axi_write(REG_USAGE_CTRL, 32'h2);
    wait_sweep_done();
    read_check(REG_USAGE_DATA);
    check(sweeps_seen == sweeps_before + 1, "sweep after a read in flight did not run once");

    // Random mix of run, settings, busy slots and held copies
    for (int round = 0; round < 60; round++) begin
      case ($urandom_range(
          5, 0
      ))
        0: axi_write(REG_CTRL, 32'($urandom_range(1, 0)));
        1, 2:
        axi_write(REG_USAGE_CTRL, $urandom, ($urandom_range(3, 0) == 0) ? 4'($urandom) : 4'hF);
        // Slots open only while run is in effect
        3: begin
          if (run && $urandom_range(1, 0) == 0) slot_busy = SLOTS'($urandom);
          else slot_busy = '0;
        end
        4: hold_left = $urandom_range(40, 0);
        default: usage_read(32'($urandom_range(PATTERNS - 1, 0)));
      endcase
      wait_cycles($urandom_range(20, 0));
      read_check(REG_STATUS);
      read_check(REG_USAGE_CTRL);
    end
    slot_busy = '0;
    axi_write(REG_CTRL, 32'h0);
    wait_sweep_done();

    // Right after reset the sweep waits for the banks' own
    do_reset(3);
    rst_n = 1'b1;
    sweeps_before = sweeps_seen;
    axi_write(REG_USAGE_CTRL, 32'h2);
    read_check(REG_STATUS);
    wait_sweep_done();
    check(sweeps_seen == sweeps_before + 1, "clear after reset did not sweep once");
    axi_write(REG_USAGE_CTRL, 32'h0);
  endtask

  // ==========================================================================
  // MAIN
  // ==========================================================================
  initial begin
    int seed;
    // The simulator's own seed drives $urandom unless +seed= names another
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    model_reset();

    do_reset(5);
    test_first_cycle_access();
    test_reset_values();
    test_access_types();
    test_pulses();
    test_concurrent();
    test_counters();
    test_saturation();
    test_loader();
    test_readback();
    test_readback_meets_write();
    test_pattern_high_bits();
    test_readback_under_stream();
    test_usage_readback();
    test_usage_sweep();
    test_last_event();
    test_mid_traffic_reset();
    test_loader();
    test_readback();
    quiet(10);

    check(flushes_seen > 0 && clears_seen > 0, "no flush or clear was exercised");
    check(beats_written_seen > 100 && beats_discarded > 50, "loader traffic too thin");
    check(sweeps_seen > 4 && count_reads_seen > 40 && frozen_seen > 50,
          "usage count traffic too thin");
    check(count_reads_seen == count_answers_seen, "count reads and answers do not pair up");
    $display("checks %0d, reads compared %0d, beats %0d written %0d discarded %0d", checks,
             reads_checked, beats_taken, beats_written_seen, beats_discarded);
    $display("usage: sweeps %0d, count reads %0d, frozen scans %0d", sweeps_seen, count_reads_seen,
             frozen_seen);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d of %0d checks failed", errors, checks);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
