// Control registers, loader, readback and counters behind the AXI4-Lite port.
module eam_cfg
  import eam_pkg::*;
#(
    parameter int BANKS = 16,
    parameter int PATTERNS_PER_BANK = 1024,
    parameter int LANES = 4,
    parameter int COMB_CAP = 512,
    parameter int TABLE_OWNERS = 4,
    parameter int LAYER_SOURCES = 4,
    parameter int EVENT_SOURCES = 5
) (
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    // AXI4-Lite
    input  logic                                               i_axil_awvalid,
    output logic                                               o_axil_awready,
    input  logic           [  AXIL_ADDR_W-1:0]                 i_axil_awaddr,
    input  logic           [              2:0]                 i_axil_awprot,
    input  logic                                               i_axil_wvalid,
    output logic                                               o_axil_wready,
    input  logic           [  AXIL_DATA_W-1:0]                 i_axil_wdata,
    input  logic           [AXIL_DATA_W/8-1:0]                 i_axil_wstrb,
    output logic                                               o_axil_bvalid,
    input  logic                                               i_axil_bready,
    output logic           [              1:0]                 o_axil_bresp,
    input  logic                                               i_axil_arvalid,
    output logic                                               o_axil_arready,
    input  logic           [  AXIL_ADDR_W-1:0]                 i_axil_araddr,
    input  logic           [              2:0]                 i_axil_arprot,
    output logic                                               o_axil_rvalid,
    input  logic                                               i_axil_rready,
    output logic           [  AXIL_DATA_W-1:0]                 o_axil_rdata,
    output logic           [              1:0]                 o_axil_rresp,
    // Loader stream
    input  logic                                               i_ld_tvalid,
    output logic                                               o_ld_tready,
    input  logic           [     LOADER_W-1:0]                 i_ld_tdata,
    input  logic                                               i_ld_tlast,
    // Control
    output snapshot_t                                          o_active,
    output logic                                               o_run,
    output logic                                               o_flush,
    // Usage counts
    output logic                                               o_count_sweep,
    input  logic                                               i_sweep_busy,
    input  logic                                               i_copy_hold,
    input  logic                                               i_scan_frozen,
    output logic                                               o_count_read,
    output logic           [    ROAD_ID_W-1:0]                 o_count_addr,
    input  logic                                               i_count_valid,
    input  logic           [USAGE_COUNT_W-1:0]                 i_count_data,
    // Tables
    output table_write_t                                       o_table_write,
    output table_read_t                                        o_table_read,
    input  table_rdata_t   [ TABLE_OWNERS-1:0]                 i_table_rdata,
    // Slots and counters
    input  logic           [        SLOTS-1:0]                 i_slot_busy,
    input  slot_status_t   [        SLOTS-1:0]                 i_slot_status,
    input  layer_strobes_t [LAYER_SOURCES-1:0][    LAYERS-1:0] i_layer_strobe,
    input  logic           [EVENT_SOURCES-1:0][EV_STROBES-1:0] i_event_strobe,
    input  logic           [   REFUSALS_W-1:0]                 i_refused_count,
    input  logic           [    HWM_COUNT-1:0][          15:0] i_hwm,
    input  logic           [        LANES-1:0]                 i_veto
);

  localparam int PATTERNS = BANKS * PATTERNS_PER_BANK;
  localparam int DATA_W = AXIL_DATA_W;
  localparam int STRB_W = AXIL_DATA_W / 8;
  localparam int WORD_W = AXIL_ADDR_W - 2;
  localparam int DEADLINE_W = 10;
  localparam int BANK_ENABLE_W = 16;
  localparam int READBACK_ADDR_W = 4 + LOADER_ADDR_W;
  localparam int BUSY_COUNT_W = $clog2(SLOTS + 1);
  localparam int REG_BLOCK_LSB = 7;  // registers sit below 0x080
  localparam int USAGE_CTRL_W = 2;

  localparam logic [BANKS-1:0] RESET_BANK_ENABLE = '1;
  localparam logic [DATA_W-1:0] BUILD_WORD = {
    4'd0, 12'(COMB_CAP), 4'($clog2(PATTERNS_PER_BANK)), 4'(LANES), 8'(BANKS)
  };

  // ==========================================================================
  // AXI4-LITE SLAVE
  // ==========================================================================
  logic wr_valid;
  logic [AXIL_ADDR_W-1:0] wr_addr;
  logic [DATA_W-1:0] wr_data;
  logic [STRB_W-1:0] wr_strb;
  logic wr_hold;
  logic rd_valid;
  logic [AXIL_ADDR_W-1:0] rd_addr;
  logic rd_data_valid_r;
  logic [DATA_W-1:0] rd_data;

  eam_cfg_axil u_axil (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr(i_axil_awaddr),
      .i_axil_wvalid(i_axil_wvalid),
      .o_axil_wready(o_axil_wready),
      .i_axil_wdata(i_axil_wdata),
      .i_axil_wstrb(i_axil_wstrb),
      .o_axil_bvalid(o_axil_bvalid),
      .i_axil_bready(i_axil_bready),
      .o_axil_bresp(o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr(i_axil_araddr),
      .o_axil_rvalid(o_axil_rvalid),
      .i_axil_rready(i_axil_rready),
      .o_axil_rdata(o_axil_rdata),
      .o_axil_rresp(o_axil_rresp),
      .o_wr_valid(wr_valid),
      .o_wr_addr(wr_addr),
      .o_wr_data(wr_data),
      .o_wr_strb(wr_strb),
      .i_wr_hold(wr_hold),
      .o_rd_valid(rd_valid),
      .o_rd_addr(rd_addr),
      .i_rd_valid(rd_data_valid_r),
      .i_rd_data(rd_data)
  );

  // PROT, TLAST and the byte offset carry no meaning here
  logic unused_inputs;
  assign unused_inputs = ^{i_axil_awprot, i_axil_arprot, i_ld_tlast, wr_addr[1:0], rd_addr[1:0]};

  // ==========================================================================
  // WRITE DECODE
  // ==========================================================================
  logic [WORD_W-1:0] wr_word;
  logic [DATA_W-1:0] wr_mask;
  logic [DATA_W-1:0] wr_ones;

  assign wr_word = wr_addr[AXIL_ADDR_W-1:2];

  always_comb begin
    for (int lane = 0; lane < STRB_W; lane++) begin
      wr_mask[8*lane+:8] = {8{wr_strb[lane]}};
    end
  end

  // Bits written as one, for the pulse and write-one-to-clear fields
  assign wr_ones = wr_data & wr_mask;

  // Byte-lane merge of a register whose fields start at bit 0
  function automatic logic [DATA_W-1:0] merge(
      input logic [DATA_W-1:0] old, input logic [DATA_W-1:0] data, input logic [DATA_W-1:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  function automatic logic hit(input logic [WORD_W-1:0] word,
                               input logic [AXIL_ADDR_W-1:0] reg_addr);
    return {word, 2'b00} == reg_addr;
  endfunction

  // ==========================================================================
  // THRESHOLD REGISTERS AND CONTROL
  // ==========================================================================
  logic run_r;
  logic [2:0] majority_r;
  logic [LAYERS-1:0] dead_layers_r;
  logic [BANKS-1:0] bank_enable_r;
  logic [FIT_W-1:0] chi2_cut_r;
  logic [FIT_W-1:0] chi2_cut_5p_r;
  logic [2:0] dup_threshold_r;
  logic [DEADLINE_W-1:0] out_latency_r;
  logic [DEADLINE_W-1:0] input_deadline_r;
  logic [DEADLINE_W-1:0] enc_deadline_r;
  logic [DEADLINE_W-1:0] comb_deadline_r;
  logic [DEADLINE_W-1:0] dup_deadline_r;
  logic flush_r;
  logic clear_r;
  logic [USAGE_CTRL_W-1:0] usage_ctrl_r;
  logic filter_enable_r;
  logic run_nxt;

  always_comb begin
    run_nxt = run_r;
    if (wr_valid && hit(wr_word, REG_CTRL) && wr_strb[0]) begin
      run_nxt = wr_data[CTRL_RUN];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
      majority_r <= RESET_MAJORITY;
      dead_layers_r <= '0;
      bank_enable_r <= RESET_BANK_ENABLE;
      chi2_cut_r <= RESET_CHI2_CUT;
      chi2_cut_5p_r <= RESET_CHI2_CUT_5P;
      dup_threshold_r <= RESET_DUP_THRESHOLD;
      out_latency_r <= RESET_OUT_LATENCY;
      input_deadline_r <= RESET_INPUT_DEADLINE;
      enc_deadline_r <= RESET_ENC_DEADLINE;
      comb_deadline_r <= RESET_COMB_DEADLINE;
      dup_deadline_r <= RESET_DUP_DEADLINE;
      flush_r <= 1'b0;
      clear_r <= 1'b0;
      usage_ctrl_r <= '0;
      filter_enable_r <= 1'b0;
    end else begin
      flush_r <= wr_valid && hit(wr_word, REG_CTRL) && wr_ones[CTRL_FLUSH];
      clear_r <= wr_valid && hit(wr_word, REG_CTRL) && wr_ones[CTRL_COUNTER_CLEAR];
      run_r   <= run_nxt;
      if (wr_valid) begin
        if (hit(wr_word, REG_MAJORITY)) begin
          majority_r <= 3'(merge(DATA_W'(majority_r), wr_data, wr_mask));
        end
        if (hit(wr_word, REG_DEAD_LAYERS)) begin
          dead_layers_r <= LAYERS'(merge(DATA_W'(dead_layers_r), wr_data, wr_mask));
        end
        if (hit(wr_word, REG_BANK_ENABLE)) begin
          bank_enable_r <= BANKS'(merge(DATA_W'(bank_enable_r), wr_data, wr_mask));
        end
        if (hit(wr_word, REG_CHI2_CUT)) begin
          chi2_cut_r <= FIT_W'(merge(DATA_W'(chi2_cut_r), wr_data, wr_mask));
        end
        if (hit(wr_word, REG_CHI2_CUT_5P)) begin
          chi2_cut_5p_r <= FIT_W'(merge(DATA_W'(chi2_cut_5p_r), wr_data, wr_mask));
        end
        if (hit(wr_word, REG_DUP_THRESHOLD)) begin
          dup_threshold_r <= 3'(merge(DATA_W'(dup_threshold_r), wr_data, wr_mask));
        end
        if (hit(wr_word, REG_OUT_LATENCY)) begin
          out_latency_r <= DEADLINE_W'(merge(DATA_W'(out_latency_r), wr_data, wr_mask));
        end
        if (hit(wr_word, REG_INPUT_DEADLINE)) begin
          input_deadline_r <= DEADLINE_W'(merge(DATA_W'(input_deadline_r), wr_data, wr_mask));
        end
        if (hit(wr_word, REG_ENC_DEADLINE)) begin
          enc_deadline_r <= DEADLINE_W'(merge(DATA_W'(enc_deadline_r), wr_data, wr_mask));
        end
        if (hit(wr_word, REG_COMB_DEADLINE)) begin
          comb_deadline_r <= DEADLINE_W'(merge(DATA_W'(comb_deadline_r), wr_data, wr_mask));
        end
        if (hit(wr_word, REG_DUP_DEADLINE)) begin
          dup_deadline_r <= DEADLINE_W'(merge(DATA_W'(dup_deadline_r), wr_data, wr_mask));
        end
        if (hit(wr_word, REG_USAGE_CTRL)) begin
          usage_ctrl_r <= USAGE_CTRL_W'(merge(DATA_W'(usage_ctrl_r), wr_data, wr_mask));
        end
        if (hit(wr_word, REG_FILTER_CTRL) && wr_strb[0]) begin
          filter_enable_r <= wr_data[FILTER_ENABLE];
        end
      end
    end
  end

  assign o_flush = flush_r;

  logic [BANK_ENABLE_W-1:0] bank_enable_wide;

  always_comb begin
    bank_enable_wide = '0;
    bank_enable_wide[BANKS-1:0] = bank_enable_r;
  end

  assign o_active = '{
          majority: majority_r,
          dead_layers: dead_layers_r,
          bank_enable: bank_enable_wide,
          chi2_cut: chi2_cut_r,
          chi2_cut_5p: chi2_cut_5p_r,
          dup_threshold: dup_threshold_r,
          out_latency: out_latency_r,
          input_deadline: input_deadline_r,
          enc_deadline: enc_deadline_r,
          comb_deadline: comb_deadline_r,
          dup_deadline: dup_deadline_r,
          count_freeze: usage_ctrl_r[USAGE_FREEZE],
          count_clear: usage_ctrl_r[USAGE_CLEAR],
          filter_enable: filter_enable_r
      };

  // ==========================================================================
  // USAGE SWEEP
  // ==========================================================================
  // A clear written while stopped waits until no slot is busy, bank 0 holds no
  // copy and no count read is in flight, so the sweep never meets a scan or a
  // read. Openings stay held from the write until bank 0 has finished it.
  typedef enum logic [1:0] {
    SWEEP_IDLE,
    SWEEP_WAIT,
    SWEEP_START,
    SWEEP_RUN
  } sweep_state_e;

  sweep_state_e sweep_state_r;
  sweep_state_e sweep_state_nxt;
  logic sweep_request;
  logic block_empty;
  logic sweep_pulse_r;
  logic run_out_r;
  logic usage_pending_r;  // a count read is in flight

  assign sweep_request = wr_valid && hit(wr_word, REG_USAGE_CTRL) && wr_ones[USAGE_CLEAR] && !run_r;
  assign block_empty = i_slot_busy == '0 && !i_copy_hold && !i_sweep_busy && !usage_pending_r;

  always_comb begin
    sweep_state_nxt = sweep_state_r;
    case (sweep_state_r)
      SWEEP_IDLE:  if (sweep_request) sweep_state_nxt = SWEEP_WAIT;
      SWEEP_WAIT:  if (block_empty) sweep_state_nxt = SWEEP_START;
      SWEEP_START: if (i_sweep_busy) sweep_state_nxt = SWEEP_RUN;
      SWEEP_RUN:   if (!i_sweep_busy) sweep_state_nxt = sweep_request ? SWEEP_WAIT : SWEEP_IDLE;
      default:     sweep_state_nxt = SWEEP_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_state_r <= SWEEP_IDLE;
      sweep_pulse_r <= 1'b0;
      run_out_r <= 1'b0;
    end else begin
      sweep_state_r <= sweep_state_nxt;
      sweep_pulse_r <= sweep_state_r == SWEEP_WAIT && sweep_state_nxt == SWEEP_START;
      run_out_r <= run_nxt && sweep_state_nxt == SWEEP_IDLE;
    end
  end

  assign o_count_sweep = sweep_pulse_r;
  assign o_run = run_out_r;

  // ==========================================================================
  // LOADER
  // ==========================================================================
  logic loader_discard;
  logic loader_waiting;
  logic [15:0] loader_written;
  logic discard_flag_r;
  logic readback_hold_r;

  eam_cfg_loader #(
      .PATTERNS(PATTERNS)
  ) u_loader (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_tvalid(i_ld_tvalid),
      .o_ld_tready(o_ld_tready),
      .i_ld_tdata(i_ld_tdata),
      .i_run(run_r),
      .i_slot_busy(i_slot_busy),
      .i_count_clear(clear_r),
      .i_hold(readback_hold_r),
      .o_table_write(o_table_write),
      .o_discard(loader_discard),
      .o_waiting(loader_waiting),
      .o_written(loader_written)
  );

  // A discard in the cycle of a write-one-to-clear leaves the flag set
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_flag_r <= 1'b0;
    end else if (loader_discard) begin
      discard_flag_r <= 1'b1;
    end else if (wr_valid && hit(wr_word, REG_LOADER_STATUS) && wr_ones[0]) begin
      discard_flag_r <= 1'b0;
    end
  end

  // ==========================================================================
  // READBACK
  // ==========================================================================
  // One readback is in flight at a time. A second write to READBACK_ADDR is
  // held on the bus until the first answer has arrived, so every answer
  // belongs to the address currently in the register.
  logic [READBACK_ADDR_W-1:0] readback_addr_r;
  logic [READBACK_ADDR_W-1:0] readback_addr_nxt;
  logic readback_start;
  logic readback_in_range;
  logic readback_pattern;
  logic read_late_r;
  logic readback_pending_r;
  logic readback_valid_r;
  logic readback_local_r;
  logic readback_answer;
  logic [LOADER_DATA_W-1:0] readback_data_r;
  table_read_t table_read_r;
  table_rdata_t table_rdata;

  // Owners' answers, each taken only with its own valid
  always_comb begin
    table_rdata = '0;
    for (int owner = 0; owner < TABLE_OWNERS; owner++) begin
      table_rdata.valid = table_rdata.valid | i_table_rdata[owner].valid;
      if (i_table_rdata[owner].valid) begin
        table_rdata.data = table_rdata.data | i_table_rdata[owner].data;
      end
    end
  end

  assign readback_start = wr_valid && hit(wr_word, REG_READBACK_ADDR);
  assign readback_addr_nxt = READBACK_ADDR_W'(merge(DATA_W'(readback_addr_r), wr_data, wr_mask));

  eam_cfg_table_range #(
      .PATTERNS(PATTERNS)
  ) u_readback_range (
      .i_target(readback_addr_nxt[LOADER_ADDR_W+:4]),
      .i_addr(readback_addr_nxt[LOADER_ADDR_W-1:0]),
      .o_in_range(readback_in_range)
  );

  // A loader beat reaches the owners a cycle after it is taken. The maps and constant stores
  // answer a read that meets a write with the old word, so their reads leave a cycle later,
  // after the write of a beat taken in the cycle before the readback. comb's copy already
  // returns a word written in the cycle of the read.
  assign readback_pattern = readback_addr_nxt[LOADER_ADDR_W+:4] == 4'(TGT_PATTERN);

  // An address outside the build is answered here with zero data
  assign readback_answer  = readback_pending_r && (table_rdata.valid || readback_local_r);

  // The loader stream waits from the cycle after BVALID until the answer. comb's copy and the
  // map lanes serve a readback only in a cycle without a write of another entry, so a loader
  // stream at full rate would hold the answer off for good.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      readback_hold_r <= 1'b0;
    end else begin
      readback_hold_r <= readback_pending_r && !readback_answer;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      readback_addr_r <= '0;
      readback_pending_r <= 1'b0;
      readback_valid_r <= 1'b0;
      readback_local_r <= 1'b0;
      read_late_r <= 1'b0;
      readback_data_r <= '0;
      table_read_r <= '0;
    end else begin
      readback_local_r <= readback_start && !readback_in_range;
      read_late_r <= readback_start && readback_in_range && !readback_pattern;
      table_read_r.valid <= (readback_start && readback_in_range && readback_pattern)
          || read_late_r;
      if (readback_start) begin
        readback_addr_r <= readback_addr_nxt;
        table_read_r.target <= readback_addr_nxt[LOADER_ADDR_W+:4];
        table_read_r.addr <= readback_addr_nxt[LOADER_ADDR_W-1:0];
        readback_pending_r <= 1'b1;
        readback_valid_r <= 1'b0;
      end else if (readback_answer) begin
        readback_pending_r <= 1'b0;
        readback_valid_r <= 1'b1;
        readback_data_r <= readback_local_r ? '0 : table_rdata.data;
      end
    end
  end

  assign o_table_read = table_read_r;

  // ==========================================================================
  // USAGE COUNT READBACK
  // ==========================================================================
  // The request goes to the bank of the address through the top's register. One
  // read is in flight, as for the tables. While a sweep is waiting or running
  // the read is answered here with zero, the count after the sweep, because a
  // bank read could still see the counts before it.
  logic [ROAD_ID_W-1:0] usage_addr_r;
  logic [ROAD_ID_W-1:0] usage_addr_nxt;
  logic usage_start;
  logic usage_in_range;
  logic usage_local_r;
  logic usage_done_r;
  logic [USAGE_COUNT_W-1:0] usage_count_r;
  logic count_read_r;

  assign usage_start = wr_valid && hit(wr_word, REG_USAGE_ADDR);
  assign usage_addr_nxt = ROAD_ID_W'(merge(DATA_W'(usage_addr_r), wr_data, wr_mask));
  assign usage_in_range = {1'b0, usage_addr_nxt} < (ROAD_ID_W + 1)'(PATTERNS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      usage_addr_r <= '0;
      usage_pending_r <= 1'b0;
      usage_local_r <= 1'b0;
      usage_done_r <= 1'b0;
      usage_count_r <= '0;
      count_read_r <= 1'b0;
    end else begin
      usage_local_r <= usage_start && (!usage_in_range || sweep_state_r != SWEEP_IDLE);
      count_read_r  <= usage_start && usage_in_range && sweep_state_r == SWEEP_IDLE;
      if (usage_start) begin
        usage_addr_r <= usage_addr_nxt;
        usage_pending_r <= 1'b1;
        usage_done_r <= 1'b0;
      end else if (usage_pending_r && (i_count_valid || usage_local_r)) begin
        usage_pending_r <= 1'b0;
        usage_done_r <= 1'b1;
        usage_count_r <= usage_local_r ? '0 : i_count_data;
      end
    end
  end

  assign o_count_read = count_read_r;
  assign o_count_addr = usage_addr_r;

  // Either readback holds a second write of its address until the answer
  logic table_hold;
  logic usage_hold;

  assign table_hold = hit(wr_word, REG_READBACK_ADDR) && readback_pending_r;
  assign usage_hold = hit(wr_word, REG_USAGE_ADDR) && usage_pending_r;
  assign wr_hold = table_hold || usage_hold;

  // ==========================================================================
  // LAST OPENED EVENT
  // ==========================================================================
  // Slots open in round-robin order, so among slots that turn busy in one
  // cycle the newest is the one furthest after the last slot opened.
  logic [SLOTS-1:0] busy_prev_r;
  logic [SLOTS-1:0] opened;
  logic [SLOT_W-1:0] newest_slot;
  logic [SLOT_W-1:0] last_slot_r;
  logic any_opened_r;
  logic [EVENT_ID_W-1:0] last_event_id_r;

  assign opened = i_slot_busy & ~busy_prev_r;

  always_comb begin
    newest_slot = last_slot_r;
    for (int step = 1; step <= SLOTS; step++) begin
      if (opened[last_slot_r+SLOT_W'(step)]) begin
        newest_slot = last_slot_r + SLOT_W'(step);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_prev_r <= '0;
      last_slot_r <= SLOT_W'(SLOTS - 1);
      any_opened_r <= 1'b0;
      last_event_id_r <= '0;
    end else begin
      busy_prev_r <= i_slot_busy;
      last_slot_r <= newest_slot;
      if (opened != '0) begin
        any_opened_r <= 1'b1;
      end
      // Follow the slot while it is busy, because a restored ID can change it after the opening
      if (any_opened_r && i_slot_busy[last_slot_r]) begin
        last_event_id_r <= i_slot_status[last_slot_r].event_id;
      end
    end
  end

  // ==========================================================================
  // COUNTERS
  // ==========================================================================
  layer_strobes_t [LAYERS-1:0] layer_strobe;
  logic [EV_STROBES-1:0] event_strobe;
  logic [DATA_W-1:0] counter_data;

  // Strobes of every source, merged ahead of the counters' input registers
  always_comb begin
    layer_strobe = '0;
    for (int source = 0; source < LAYER_SOURCES; source++) begin
      layer_strobe = layer_strobe | i_layer_strobe[source];
    end
    event_strobe = '0;
    for (int source = 0; source < EVENT_SOURCES; source++) begin
      event_strobe = event_strobe | i_event_strobe[source];
    end
    event_strobe[EV_LOADER_DISCARD] = event_strobe[EV_LOADER_DISCARD] | loader_discard;
  end

  eam_cfg_counters #(
      .LANES(LANES)
  ) u_counters (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_layer_strobe(layer_strobe),
      .i_event_strobe(event_strobe),
      .i_refused_count(i_refused_count),
      .i_hwm(i_hwm),
      .i_not_scanned(i_scan_frozen),
      .i_veto(i_veto),
      .i_clear(clear_r),
      .i_rd_valid(rd_valid),
      .i_rd_addr(rd_addr),
      .o_rd_data(counter_data)
  );

  // ==========================================================================
  // READ MUX
  // ==========================================================================
  logic [WORD_W-1:0] rd_word;
  logic [BUSY_COUNT_W-1:0] busy_count;
  logic [DATA_W-1:0] reg_word;
  logic [DATA_W-1:0] reg_word_r;
  logic reg_block_r;

  assign rd_word = rd_addr[AXIL_ADDR_W-1:2];

  always_comb begin
    busy_count = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      busy_count = busy_count + BUSY_COUNT_W'(i_slot_busy[slot]);
    end
  end

  always_comb begin
    reg_word = '0;
    case (rd_word)
      REG_CTRL[AXIL_ADDR_W-1:2]: reg_word[CTRL_RUN] = run_r;
      REG_STATUS[AXIL_ADDR_W-1:2]: begin
        reg_word[BUSY_COUNT_W-1:0] = busy_count;
        reg_word[4] = run_r;
        reg_word[5] = !run_r && (i_slot_busy == '0);
        reg_word[STATUS_USAGE_SWEEP] = sweep_state_r != SWEEP_IDLE;
      end
      REG_MAJORITY[AXIL_ADDR_W-1:2]: reg_word[2:0] = majority_r;
      REG_DEAD_LAYERS[AXIL_ADDR_W-1:2]: reg_word[LAYERS-1:0] = dead_layers_r;
      REG_BANK_ENABLE[AXIL_ADDR_W-1:2]: reg_word[BANKS-1:0] = bank_enable_r;
      REG_CHI2_CUT[AXIL_ADDR_W-1:2]: reg_word[FIT_W-1:0] = chi2_cut_r;
      REG_CHI2_CUT_5P[AXIL_ADDR_W-1:2]: reg_word[FIT_W-1:0] = chi2_cut_5p_r;
      REG_FILTER_CTRL[AXIL_ADDR_W-1:2]: reg_word[FILTER_ENABLE] = filter_enable_r;
      REG_DUP_THRESHOLD[AXIL_ADDR_W-1:2]: reg_word[2:0] = dup_threshold_r;
      REG_OUT_LATENCY[AXIL_ADDR_W-1:2]: reg_word[DEADLINE_W-1:0] = out_latency_r;
      REG_INPUT_DEADLINE[AXIL_ADDR_W-1:2]: reg_word[DEADLINE_W-1:0] = input_deadline_r;
      REG_ENC_DEADLINE[AXIL_ADDR_W-1:2]: reg_word[DEADLINE_W-1:0] = enc_deadline_r;
      REG_COMB_DEADLINE[AXIL_ADDR_W-1:2]: reg_word[DEADLINE_W-1:0] = comb_deadline_r;
      REG_DUP_DEADLINE[AXIL_ADDR_W-1:2]: reg_word[DEADLINE_W-1:0] = dup_deadline_r;
      REG_LOADER_STATUS[AXIL_ADDR_W-1:2]: begin
        reg_word[0] = discard_flag_r;
        reg_word[1] = loader_waiting;
        reg_word[31:16] = loader_written;
      end
      REG_READBACK_ADDR[AXIL_ADDR_W-1:2]: reg_word[READBACK_ADDR_W-1:0] = readback_addr_r;
      REG_READBACK_STATUS[AXIL_ADDR_W-1:2]: reg_word[0] = readback_valid_r;
      REG_READBACK_DATA0[AXIL_ADDR_W-1:2]: reg_word = readback_data_r[0+:DATA_W];
      REG_READBACK_DATA1[AXIL_ADDR_W-1:2]: reg_word = readback_data_r[DATA_W+:DATA_W];
      REG_READBACK_DATA2[AXIL_ADDR_W-1:2]: reg_word = readback_data_r[2*DATA_W+:DATA_W];
      REG_BUILD[AXIL_ADDR_W-1:2]: reg_word = BUILD_WORD;
      REG_VERSION[AXIL_ADDR_W-1:2]: reg_word = VERSION_ID;
      REG_LAST_EVENT_ID[AXIL_ADDR_W-1:2]: reg_word[EVENT_ID_W-1:0] = last_event_id_r;
      REG_USAGE_CTRL[AXIL_ADDR_W-1:2]: reg_word[USAGE_CTRL_W-1:0] = usage_ctrl_r;
      REG_USAGE_ADDR[AXIL_ADDR_W-1:2]: reg_word[ROAD_ID_W-1:0] = usage_addr_r;
      REG_USAGE_DATA[AXIL_ADDR_W-1:2]: begin
        reg_word[USAGE_COUNT_W-1:0] = usage_count_r;
        reg_word[USAGE_DONE] = usage_done_r;
      end
      default: reg_word = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_data_valid_r <= 1'b0;
    end else begin
      rd_data_valid_r <= rd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_valid) begin
      reg_word_r  <= reg_word;
      reg_block_r <= (rd_addr[AXIL_ADDR_W-1:REG_BLOCK_LSB] == '0);
    end
  end

  assign rd_data = reg_block_r ? reg_word_r : counter_data;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // Armed one cycle after reset, so no attempt starts on the reset edge
  logic check_armed_r;
  always_ff @(posedge i_clk) check_armed_r <= i_rst_n;

  // A map lane reads only in a cycle without a stub lookup, up to MAX_STUBS in a row
  localparam int AGE_W = 8;
  localparam logic [AGE_W-1:0] READBACK_TIMEOUT = AGE_W'(64);
  localparam logic [AGE_W-1:0] READBACK_MAP_TIMEOUT = AGE_W'(160);

  logic [AGE_W-1:0] readback_age_r;
  logic [AGE_W-1:0] readback_limit;

  assign readback_limit = readback_addr_r[LOADER_ADDR_W+:4] == 4'(TGT_MODULE_MAP) ?
      READBACK_MAP_TIMEOUT : READBACK_TIMEOUT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !readback_pending_r) begin
      readback_age_r <= '0;
    end else if (readback_age_r != readback_limit) begin
      readback_age_r <= readback_age_r + 1'b1;
    end
  end

  a_readback_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r) readback_age_r != readback_limit);

  a_answer_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r)
      table_rdata.valid |-> readback_pending_r && !readback_local_r);

  logic [TABLE_OWNERS-1:0] owner_valid;
  always_comb begin
    for (int owner = 0; owner < TABLE_OWNERS; owner++) begin
      owner_valid[owner] = i_table_rdata[owner].valid;
    end
  end

  a_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r) $onehot0(owner_valid));

  a_late_read_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r)
      o_table_read.valid |-> (o_table_read.target != 4'(TGT_PATTERN)) == $past(
      read_late_r
  ));

  a_table_read_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r) o_table_read.valid |=> !o_table_read.valid);

  a_flush_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r) o_flush |=> !o_flush);

  a_active_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r) !wr_valid |=> $stable(
      o_active
  ));

  a_readback_start_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r) readback_start |-> !readback_pending_r);

  // Bank answer within a scan or sweep and a read, plus the top's two registers
  localparam int COUNT_AGE_W = 9;
  localparam logic [COUNT_AGE_W-1:0] COUNT_TIMEOUT = COUNT_AGE_W'(PATTERNS_PER_BANK / 8 + 12);

  logic [COUNT_AGE_W-1:0] count_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !usage_pending_r) begin
      count_age_r <= '0;
    end else if (count_age_r != COUNT_TIMEOUT) begin
      count_age_r <= count_age_r + 1'b1;
    end
  end

  a_count_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r) count_age_r != COUNT_TIMEOUT);

  a_count_answer_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r)
      i_count_valid |-> usage_pending_r && !usage_local_r);

  a_count_read_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r) o_count_read |=> !o_count_read);

  a_usage_start_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r) usage_start |-> !usage_pending_r);

  a_sweep_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r) o_count_sweep |=> !o_count_sweep);

  a_sweep_on_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r)
      o_count_sweep |-> i_slot_busy == '0 && !usage_pending_r);

  a_sweep_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r) o_count_sweep |=> i_sweep_busy);

  a_run_held_by_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_armed_r)
      sweep_state_r != SWEEP_IDLE |-> !o_run);
`endif

endmodule
