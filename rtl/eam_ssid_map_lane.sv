// Superstrip mapping of one layer: module map, sector window, hot strips and duplicates.
module eam_ssid_map_lane
  import eam_pkg::*;
#(
    localparam int HOT_ADDR_W = $clog2(HOT_WORDS)
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  link_token_t                        i_token,
    output ss_token_t                          o_token,
    input  logic                               i_map_write,
    input  logic           [     MODULE_W-1:0] i_map_write_addr,
    input  map_entry_t                         i_map_write_data,
    input  logic                               i_hot_write,
    input  logic           [   HOT_ADDR_W-1:0] i_hot_write_addr,
    input  logic           [   HOT_WORD_W-1:0] i_hot_write_data,
    input  logic                               i_map_read,
    input  logic           [     MODULE_W-1:0] i_map_read_addr,
    input  logic                               i_hot_read,
    input  logic           [   HOT_ADDR_W-1:0] i_hot_read_addr,
    output logic                               o_read_valid,
    output logic           [LOADER_DATA_W-1:0] o_read_data,
    output layer_strobes_t                     o_strobe
);

  localparam int SHIFT_W = 3;
  localparam int SS_OFFSET_W = STRIP_W + ZSTRIP_W;  // widest offset before the base
  localparam int SS_WIDE_W = SS_OFFSET_W + 1;
  localparam logic [SHIFT_W-1:0] Z_SHIFT_MAX = SHIFT_W'(ZSTRIP_W);

  // ==========================================================================
  // STAGE 0: MAP PORT
  // ==========================================================================
  // Stub lookups own the port. A readback waits for a cycle without a lookup or a
  // write, except that a write to the same entry answers it with the old word.
  logic lookup;
  logic read_wait_r;
  logic [MODULE_W-1:0] read_addr_r;
  logic read_want;
  logic [MODULE_W-1:0] read_addr;
  logic read_issue;
  logic read_issued_r;
  logic ram_enable;
  logic [MODULE_W-1:0] ram_addr;
  map_entry_t entry;

  assign lookup = i_token.valid && i_token.kind == TOKEN_STUB;
  assign read_want = read_wait_r || i_map_read;
  assign read_addr = i_map_read ? i_map_read_addr : read_addr_r;
  assign read_issue = read_want && !lookup && (!i_map_write || i_map_write_addr == read_addr);

  assign ram_enable = lookup || i_map_write || read_issue;

  always_comb begin
    if (lookup) begin
      ram_addr = i_token.stub.module_id;
    end else if (i_map_write) begin
      ram_addr = i_map_write_addr;
    end else begin
      ram_addr = read_addr;
    end
  end

  eam_ram_1p #(
      .DEPTH(MODULES),
      .WIDTH(MAP_ENTRY_W)
  ) u_map (
      .i_clk(i_clk),
      .i_en(ram_enable),
      .i_we(i_map_write && !lookup),
      .i_addr(ram_addr),
      .i_wdata(i_map_write_data),
      .o_rdata(entry)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_wait_r   <= 1'b0;
      read_issued_r <= 1'b0;
      read_addr_r   <= '0;
    end else begin
      read_wait_r   <= read_want && !read_issue;
      read_issued_r <= read_issue;
      if (i_map_read) begin
        read_addr_r <= i_map_read_addr;
      end
    end
  end

  // ==========================================================================
  // STAGE 1: WINDOW AND Z FIELD
  // ==========================================================================
  link_token_t token1_r;
  logic in_window;
  logic [SHIFT_W-1:0] z_shift;

  typedef struct packed {
    link_token_t token;
    logic in_window;
    logic [STRIP_W-1:0] strip_offset;
    logic [SHIFT_W-1:0] phi_shift;
    logic [SHIFT_W-1:0] z_bits;
    logic [ZSTRIP_W-1:0] z_part;
    logic [SS_W-1:0] ss_base;
    coord_t coord;
  } stage2_t;

  stage2_t stage2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      token1_r <= '0;
    end else begin
      token1_r <= i_token;
    end
  end

  assign in_window = entry.in_sector && token1_r.stub.strip >= entry.phi_low
      && token1_r.stub.strip <= entry.phi_high;
  assign z_shift = entry.z_shift > Z_SHIFT_MAX ? Z_SHIFT_MAX : entry.z_shift;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage2_r <= '0;
    end else begin
      stage2_r.token <= token1_r;
      stage2_r.in_window <= in_window;
      stage2_r.strip_offset <= token1_r.stub.strip - entry.phi_low;
      stage2_r.phi_shift <= entry.phi_shift;
      stage2_r.z_bits <= Z_SHIFT_MAX - z_shift;
      stage2_r.z_part <= token1_r.stub.zstrip >> z_shift;
      stage2_r.ss_base <= entry.ss_base;
      stage2_r.coord <= '{
          phi: {entry.phi_pos, token1_r.stub.strip},
          z: {entry.z_pos, token1_r.stub.zstrip}
      };
    end
  end

  // ==========================================================================
  // STAGE 2: SUPERSTRIP OFFSET
  // ==========================================================================
  typedef struct packed {
    link_token_t token;
    logic in_window;
    logic [SS_OFFSET_W-1:0] offset;
    logic [SS_W-1:0] ss_base;
    coord_t coord;
  } stage3_t;

  stage3_t stage3_r;
  logic [SS_OFFSET_W-1:0] phi_part;

  assign phi_part = SS_OFFSET_W'(stage2_r.strip_offset >> stage2_r.phi_shift) << stage2_r.z_bits;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage3_r <= '0;
    end else begin
      stage3_r.token <= stage2_r.token;
      stage3_r.in_window <= stage2_r.in_window;
      stage3_r.offset <= phi_part | SS_OFFSET_W'(stage2_r.z_part);
      stage3_r.ss_base <= stage2_r.ss_base;
      stage3_r.coord <= stage2_r.coord;
    end
  end

  // ==========================================================================
  // STAGE 3: SUPERSTRIP AND SECTOR CHECK
  // ==========================================================================
  typedef struct packed {
    link_token_t token;
    logic out_of_sector;
    logic [SS_W-1:0] ss;
    coord_t coord;
  } stage4_t;

  stage4_t stage4_r;
  logic [SS_WIDE_W-1:0] ss_wide;

  assign ss_wide = SS_WIDE_W'(stage3_r.ss_base) + SS_WIDE_W'(stage3_r.offset);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage4_r <= '0;
    end else begin
      stage4_r.token <= stage3_r.token;
      stage4_r.out_of_sector <= !stage3_r.in_window || ss_wide >= SS_WIDE_W'(SUPERSTRIPS);
      stage4_r.ss <= ss_wide[SS_W-1:0];
      stage4_r.coord <= stage3_r.coord;
    end
  end

  // ==========================================================================
  // STAGE 4: HOT MASK AND DUPLICATE COMPARE
  // ==========================================================================
  logic [SUPERSTRIPS-1:0] hot_mask_r;
  logic [HOT_WORD_W-1:0] hot_read_data_r;
  logic hot_read_valid_r;

  // Table contents, not reset
  always_ff @(posedge i_clk) begin
    if (i_hot_write) begin
      hot_mask_r[i_hot_write_addr*HOT_WORD_W+:HOT_WORD_W] <= i_hot_write_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hot_read_valid_r <= 1'b0;
    end else begin
      hot_read_valid_r <= i_hot_read;
    end
  end

  always_ff @(posedge i_clk) begin
    hot_read_data_r <= hot_mask_r[i_hot_read_addr*HOT_WORD_W+:HOT_WORD_W];
  end

  typedef struct packed {
    link_token_t token;
    logic out_of_sector;
    logic hot;
    logic [SS_W-1:0] ss;
    coord_t coord;
  } stage5_t;

  stage5_t stage5_r;
  logic is_stub5;
  logic duplicate;
  logic accept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage5_r <= '0;
    end else begin
      stage5_r.token <= stage4_r.token;
      stage5_r.out_of_sector <= stage4_r.out_of_sector;
      stage5_r.hot <= hot_mask_r[stage4_r.ss];
      stage5_r.ss <= stage4_r.ss;
      stage5_r.coord <= stage4_r.coord;
    end
  end

  assign is_stub5 = stage5_r.token.valid && stage5_r.token.kind == TOKEN_STUB;

  eam_ssid_map_cam u_cam (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_lookup(stage4_r.token.valid && stage4_r.token.kind == TOKEN_STUB),
      .i_lookup_word(stage4_r.token.stub),
      .i_decide(is_stub5),
      .i_decide_word(stage5_r.token.stub),
      .i_write(accept),
      .i_clear(stage5_r.token.valid && stage5_r.token.kind == TOKEN_START),
      .o_hit(duplicate)
  );

  // ==========================================================================
  // STAGE 5: DECISION
  // ==========================================================================
  ss_token_t token_r;
  layer_strobes_t strobe_r;
  logic drop;

  assign accept = is_stub5 && !stage5_r.out_of_sector && !stage5_r.hot && !duplicate;
  assign drop   = is_stub5 && !accept;

  // A dropped stub that ends its event leaves as the END of that event
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      token_r  <= '0;
      strobe_r <= '0;
    end else begin
      token_r.valid <= stage5_r.token.valid && (!drop || stage5_r.token.ends);
      token_r.kind <= drop ? TOKEN_END : stage5_r.token.kind;
      token_r.ends <= stage5_r.token.ends && !drop;
      token_r.slot <= stage5_r.token.slot;
      token_r.ss <= accept ? stage5_r.ss : '0;
      token_r.coord <= accept ? stage5_r.coord : '0;
      strobe_r <= '0;
      strobe_r[CLS_DROP_SECTOR] <= is_stub5 && stage5_r.out_of_sector;
      strobe_r[CLS_DROP_HOT] <= is_stub5 && !stage5_r.out_of_sector && stage5_r.hot;
      strobe_r[CLS_DROP_DUPLICATE] <= is_stub5 && !stage5_r.out_of_sector && !stage5_r.hot
          && duplicate;
    end
  end

  assign o_token = token_r;
  assign o_strobe = strobe_r;

  // ==========================================================================
  // READBACK
  // ==========================================================================
  // The parent ORs the answers of the lanes into its output register, so the answer reads
  // zero while no readback is in this cycle.
  assign o_read_valid = read_issued_r || hot_read_valid_r;

  always_comb begin
    if (read_issued_r) begin
      o_read_data = LOADER_DATA_W'(entry);
    end else if (hot_read_valid_r) begin
      o_read_data = LOADER_DATA_W'(hot_read_data_r);
    end else begin
      o_read_data = '0;
    end
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_write_without_stubs :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) !(i_map_write && lookup))
  else $error("module map written while a stub is looked up");

  a_one_readback :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) !(i_map_read && (read_wait_r || i_hot_read)));

  a_readback_sources :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) !(read_issued_r && hot_read_valid_r));

  a_readback_zero_idle :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) !o_read_valid |-> o_read_data == '0);

  a_one_drop_class :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) $onehot0(
      {o_strobe[CLS_DROP_SECTOR], o_strobe[CLS_DROP_HOT], o_strobe[CLS_DROP_DUPLICATE]}
  ));

  a_end_alone :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) o_token.valid && o_token.kind == TOKEN_END |-> !o_token.ends);

  a_ends_kept :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) stage5_r.token.valid && stage5_r.token.ends |=> o_token.valid);

  a_stub_in_range :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) o_token.valid && o_token.kind == TOKEN_STUB |-> 32'(o_token.ss) < SUPERSTRIPS);
`endif

endmodule
