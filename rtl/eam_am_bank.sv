// Associative-memory bank of ternary patterns with per-event match flags.
module eam_am_bank
  import eam_pkg::*;
#(
    parameter int BANK_INDEX = 0,
    parameter int PATTERNS   = 1024,
    parameter int COUNT_W    = USAGE_COUNT_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input bcast_t [LAYERS-1:0] i_bcast,
    input match_end_t i_match_end,
    input table_write_t i_table_write,
    output logic [PATTERNS-1:0] o_flags,
    output logic o_flag_full,
    output logic [SLOT_W-1:0] o_flag_slot,
    input logic i_release,
    input logic [ROADS_PER_CYCLE-1:0][$clog2(PATTERNS)-1:0] i_mask_addr,
    output logic [ROADS_PER_CYCLE-1:0][LAYERS-1:0] o_mask,

    // Usage counts
    input logic i_count_sweep,
    output logic o_sweep_busy,
    output logic o_copy_hold,
    input logic i_count_read,
    input logic [$clog2(PATTERNS)-1:0] i_count_addr,
    output logic o_count_valid,
    output logic [COUNT_W-1:0] o_count_data,
    output logic o_not_scanned
);

  localparam int INDEX_W = $clog2(PATTERNS);
  localparam int COPY_PATTERNS = 64;  // patterns served by one copy of the buses
  localparam int COPIES = PATTERNS > COPY_PATTERNS ? PATTERNS / COPY_PATTERNS : 1;
  localparam int HIT_COUNT_W = $clog2(LAYERS + 1);

  typedef struct packed {
    logic [DC_W-1:0] dc;
    logic [SS_W-1:0] ss;
  } pattern_word_t;

  typedef pattern_word_t [LAYERS-1:0] pattern_t;

  typedef struct packed {
    logic valid;
    logic [LAYERS-1:0] enabled;
    logic [2:0] majority;
    logic bank_enable;
  } end_copy_t;

  // ==========================================================================
  // PATTERN STORE
  // ==========================================================================
  table_write_t write_r;
  logic write_hit;
  pattern_t [PATTERNS-1:0] pattern_r;
  logic [PATTERNS-1:0] loaded_r;
  logic [PATTERNS-1:0] loaded_nxt;

  // The loader bus is registered first because it fans out to every pattern
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r.valid <= 1'b0;
    end else begin
      write_r.valid <= i_table_write.valid;
    end
    write_r.target <= i_table_write.target;
    write_r.addr   <= i_table_write.addr;
    write_r.data   <= i_table_write.data;
  end

  assign write_hit = write_r.valid && write_r.target == TGT_PATTERN
      && write_r.addr[LOADER_ADDR_W-1:INDEX_W] == (LOADER_ADDR_W - INDEX_W)'(BANK_INDEX);

  always_comb begin
    loaded_nxt = loaded_r;
    if (write_hit) begin
      loaded_nxt[write_r.addr[INDEX_W-1:0]] = write_r.data[PATTERN_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_hit) begin
      pattern_r[write_r.addr[INDEX_W-1:0]] <= write_r.data[PATTERN_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loaded_r <= '0;
    end else begin
      loaded_r <= loaded_nxt;
    end
  end

  // ==========================================================================
  // BROADCAST PIPELINE
  // ==========================================================================
  bcast_t [LAYERS-1:0] bcast_r;
  match_end_t end_r;
  bcast_t [COPIES-1:0][LAYERS-1:0] bcast_copy_r;
  end_copy_t [COPIES-1:0] end_copy_r;
  logic end_valid_r;  // control copy of the end
  logic [SLOT_W-1:0] end_slot_r;
  logic end_freeze_r;
  logic end_clear_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int layer = 0; layer < LAYERS; layer++) begin
        bcast_r[layer].valid <= 1'b0;
      end
      end_r.valid <= 1'b0;
    end else begin
      for (int layer = 0; layer < LAYERS; layer++) begin
        bcast_r[layer].valid <= i_bcast[layer].valid;
      end
      end_r.valid <= i_match_end.valid;
    end
    for (int layer = 0; layer < LAYERS; layer++) begin
      bcast_r[layer].ss <= i_bcast[layer].ss;
    end
    end_r.slot         <= i_match_end.slot;
    end_r.enabled      <= i_match_end.enabled;
    end_r.majority     <= i_match_end.majority;
    end_r.bank_enable  <= i_match_end.bank_enable;
    end_r.count_freeze <= i_match_end.count_freeze;
    end_r.count_clear  <= i_match_end.count_clear;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int copy = 0; copy < COPIES; copy++) begin
        for (int layer = 0; layer < LAYERS; layer++) begin
          bcast_copy_r[copy][layer].valid <= 1'b0;
        end
        end_copy_r[copy].valid <= 1'b0;
      end
      end_valid_r <= 1'b0;
    end else begin
      for (int copy = 0; copy < COPIES; copy++) begin
        for (int layer = 0; layer < LAYERS; layer++) begin
          bcast_copy_r[copy][layer].valid <= bcast_r[layer].valid;
        end
        end_copy_r[copy].valid <= end_r.valid;
      end
      end_valid_r <= end_r.valid;
    end
    for (int copy = 0; copy < COPIES; copy++) begin
      for (int layer = 0; layer < LAYERS; layer++) begin
        bcast_copy_r[copy][layer].ss <= bcast_r[layer].ss;
      end
      end_copy_r[copy].enabled     <= end_r.enabled;
      end_copy_r[copy].majority    <= end_r.majority;
      end_copy_r[copy].bank_enable <= end_r.bank_enable[BANK_INDEX];
    end
    end_slot_r   <= end_r.slot;
    end_freeze_r <= end_r.count_freeze;
    end_clear_r  <= end_r.count_clear;
  end

  // ==========================================================================
  // COMPARE, LATCHES AND FLAG BUFFER
  // ==========================================================================
  logic [PATTERNS-1:0][LAYERS-1:0] latch_r;
  logic [PATTERNS-1:0][LAYERS-1:0] latch_nxt;
  logic [PATTERNS-1:0][LAYERS-1:0] matched;
  logic [PATTERNS-1:0] road;
  logic [PATTERNS-1:0] flag_r;
  logic [PATTERNS-1:0] flag_nxt;
  logic [PATTERNS-1:0][LAYERS-1:0] mask_r;
  logic full_r;
  logic full_nxt;
  logic [SLOT_W-1:0] flag_slot_r;

  always_comb begin
    for (int pattern = 0; pattern < PATTERNS; pattern++) begin
      automatic int copy = pattern / COPY_PATTERNS;
      automatic end_copy_t event_end = end_copy_r[copy];
      automatic logic [HIT_COUNT_W-1:0] hits = '0;
      for (int layer = 0; layer < LAYERS; layer++) begin
        automatic pattern_word_t word = pattern_r[pattern][layer];
        automatic bcast_t bus = bcast_copy_r[copy][layer];
        automatic logic [SS_W-1:0] care;
        automatic logic hit;
        unique case (word.dc)
          2'd0: care = '1;
          2'd1: care = {{(SS_W - 1) {1'b1}}, 1'b0};
          2'd2: care = {{(SS_W - 2) {1'b1}}, 2'b00};
          default: care = '0;
        endcase
        hit = bus.valid && ((bus.ss ^ word.ss) & care) == '0;
        matched[pattern][layer] = latch_r[pattern][layer] || word.dc == DC_WILDCARD;

        // Copy cycle: the bus already carries the next event
        if (event_end.valid) begin
          latch_nxt[pattern][layer] = hit;
        end else begin
          latch_nxt[pattern][layer] = latch_r[pattern][layer] || hit;
        end
        hits += HIT_COUNT_W'(matched[pattern][layer] && event_end.enabled[layer]);
      end
      road[pattern] = loaded_r[pattern] && event_end.bank_enable
          && hits >= HIT_COUNT_W'(event_end.majority);
      flag_nxt[pattern] = event_end.valid ? road[pattern] : flag_r[pattern];
    end
  end

  always_comb begin
    full_nxt = full_r;
    if (i_release) begin
      full_nxt = 1'b0;
    end
    if (end_valid_r) begin
      full_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      latch_r <= '0;
      flag_r  <= '0;
      full_r  <= 1'b0;
    end else begin
      latch_r <= latch_nxt;
      flag_r  <= flag_nxt;
      full_r  <= full_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int copy = 0; copy < COPIES; copy++) begin
      if (end_copy_r[copy].valid) begin
        for (
            int pattern = copy * COPY_PATTERNS;
            pattern < (copy + 1) * COPY_PATTERNS && pattern < PATTERNS;
            pattern++
        ) begin
          mask_r[pattern] <= matched[pattern];
        end
      end
    end
    if (end_valid_r) begin
      flag_slot_r <= end_slot_r;
    end
  end

  // ==========================================================================
  // MASK READ PORT
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    for (int port = 0; port < ROADS_PER_CYCLE; port++) begin
      o_mask[port] <= mask_r[i_mask_addr[port]];
    end
  end

  // ==========================================================================
  // USAGE COUNTS
  // ==========================================================================
  eam_am_bank_count #(
      .PATTERNS(PATTERNS),
      .COUNT_W (COUNT_W)
  ) u_count (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flags      (flag_r),
      .i_copy_next  (end_r.valid),
      .i_copy       (end_valid_r),
      .i_copy_freeze(end_freeze_r),
      .i_copy_clear (end_clear_r),
      .i_flag_full  (full_r),
      .i_release    (i_release),
      .i_count_sweep(i_count_sweep),
      .o_sweep_busy (o_sweep_busy),
      .o_copy_hold  (o_copy_hold),
      .i_count_read (i_count_read),
      .i_count_addr (i_count_addr),
      .o_count_valid(o_count_valid),
      .o_count_data (o_count_data),
      .o_not_scanned(o_not_scanned)
  );

  assign o_flags = flag_r;
  assign o_flag_full = full_r;
  assign o_flag_slot = flag_slot_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  if (PATTERNS < 2 || (1 << INDEX_W) != PATTERNS) begin : g_size_check
    $error("eam_am_bank: PATTERNS must be a power of two");
  end

  a_end_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_match_end.valid |-> !o_copy_hold && !full_r && !end_r.valid && !end_valid_r);

  a_release_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> full_r);

  a_copy_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_match_end.valid |-> ##(BANK_LATENCY + 1)
          o_flag_full && o_flag_slot == $past(
      i_match_end.slot, BANK_LATENCY + 1
  ));

  a_flags_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !end_valid_r |=> $stable(o_flags));

  a_end_copies_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_copy_r[COPIES-1].valid == end_valid_r && end_copy_r[0].valid == end_valid_r);
`endif

endmodule
