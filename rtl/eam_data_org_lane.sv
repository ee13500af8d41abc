// One layer of the data organizer: stub store, superstrip lists and broadcast FIFO.
module eam_data_org_lane
  import eam_pkg::*;
#(
    parameter int LAYER = 0,
    parameter int LANES = 4
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  ss_token_t                                  i_token,
    input  logic           [                SLOTS-1:0] i_open,
    // Comb reads
    input  head_read_t     [                      1:0] i_head_read,
    output head_row_t      [                      1:0] o_head_row,
    input  stub_read_t     [                LANES-1:0] i_stub_read,
    output stub_entry_t    [                LANES-1:0] o_stub,
    // Broadcast FIFO head
    output logic                                       o_head_valid,
    output logic           [               SLOT_W-1:0] o_head_slot,
    output logic                                       o_head_end,
    output logic                                       o_head_stub,
    output logic           [                 SS_W-1:0] o_head_ss,
    input  logic                                       i_pop,
    output logic           [$clog2(BROADCAST_DEPTH):0] o_count,
    // Event state
    output logic                                       o_start,
    output logic           [               SLOT_W-1:0] o_start_slot,
    output logic           [                SLOTS-1:0] o_overflow,
    output stage_report_t                              o_report,
    output layer_strobes_t                             o_strobe
);

  localparam int ROWS = SUPERSTRIPS / SS_PER_ROW;
  localparam int SEL_W = $clog2(SS_PER_ROW);
  localparam int HEAD_DEPTH = SLOTS * ROWS;
  localparam int HEAD_ADDR_W = SLOT_W + SS_ROW_W;
  localparam int HEAD_ROW_W = $bits(head_row_t);
  localparam int STUB_DEPTH = SLOTS * MAX_STUBS;
  localparam int STUB_ADDR_W = SLOT_W + STUB_IDX_W;
  localparam int STUB_ENTRY_W = $bits(stub_entry_t);
  localparam int INDEX_W = STUB_IDX_W + 1;
  localparam int FIFO_COUNT_W = $clog2(BROADCAST_DEPTH) + 1;
  localparam int ENTRY_W = SLOT_W + 2 + SS_W;
  localparam int ENTRY_STUB = SS_W;
  localparam int ENTRY_END = SS_W + 1;
  localparam int ENTRY_SLOT = SS_W + 2;
  // One entry per slot stays free for the END of each event in flight
  localparam int STUB_LIMIT = BROADCAST_DEPTH - SLOTS;

  // ==========================================================================
  // INPUT REGISTER
  // ==========================================================================
  ss_token_t token_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      token_r.valid <= 1'b0;
    end else begin
      token_r.valid <= i_token.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    token_r.kind <= i_token.kind;
    token_r.ends <= i_token.ends;
    token_r.slot <= i_token.slot;
    token_r.ss <= i_token.ss;
    token_r.coord <= i_token.coord;
  end

  // ==========================================================================
  // READ STAGE
  // ==========================================================================
  logic read_stub;
  logic read_start;
  logic [SS_ROW_W-1:0] read_row;
  logic [SLOTS-1:0][ROWS-1:0] row_valid_r;
  logic [SLOTS-1:0][ROWS-1:0] row_valid_nxt;
  logic [SLOTS-1:0] overflow_r;
  logic [SLOTS-1:0] overflow_nxt;
  logic read_end;  // the token ends an event
  logic [SLOT_W-1:0] read_end_slot;
  logic [SLOT_W-1:0] open_slot_r;  // slot of the layer's last START

  assign read_stub = token_r.valid && token_r.kind == TOKEN_STUB;
  assign read_start = token_r.valid && token_r.kind == TOKEN_START;
  assign read_row = token_r.ss[SS_W-1:SEL_W];
  assign read_end = token_r.valid && (token_r.kind == TOKEN_END || token_r.ends);
  assign read_end_slot = read_start ? open_slot_r : token_r.slot;

  // A START with ends set ends the event of the layer's previous START, so that slot is kept
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_slot_r <= '0;
    end else if (read_start) begin
      open_slot_r <= token_r.slot;
    end
  end

  // ==========================================================================
  // MERGE STAGE
  // ==========================================================================
  logic merge_valid_r;
  token_e merge_kind_r;
  logic merge_end_r;
  logic [SLOT_W-1:0] merge_slot_r;
  logic [SLOT_W-1:0] merge_end_slot_r;
  logic [SS_W-1:0] merge_ss_r;
  coord_t merge_coord_r;
  logic merge_row_valid_r;
  logic [INDEX_W-1:0] index_r;
  logic [INDEX_W-1:0] index_nxt;

  logic [HEAD_ROW_W-1:0] head_a_rdata;
  logic [SS_ROW_W-1:0] merge_row;
  logic [SEL_W-1:0] merge_sel;
  head_row_t merge_old;
  head_row_t merge_new;
  head_entry_t merge_entry;
  logic merge_stub;
  logic merge_capped;
  logic merge_stored;
  stub_entry_t merge_stub_entry;

  // ==========================================================================
  // WRITE STAGE
  // ==========================================================================
  logic write_valid_r;
  logic write_end_r;
  logic [SLOT_W-1:0] write_slot_r;
  logic [SLOT_W-1:0] write_end_slot_r;
  logic [SS_W-1:0] write_ss_r;
  logic [STUB_IDX_W-1:0] write_index_r;
  logic write_stored_r;
  logic write_capped_r;
  head_row_t write_row_r;
  stub_entry_t write_stub_r;
  logic [HEAD_ADDR_W-1:0] write_head_addr;
  logic [STUB_ADDR_W-1:0] write_stub_addr;

  logic written_valid_r;
  logic [HEAD_ADDR_W-1:0] written_head_addr_r;
  head_row_t written_row_r;

  logic [FIFO_COUNT_W-1:0] stub_count_r;
  logic [FIFO_COUNT_W-1:0] stub_count_nxt;
  logic push;
  logic push_stub;
  logic push_end;
  logic overflow_new;
  logic [ENTRY_W-1:0] push_data;
  logic [ENTRY_W-1:0] head_data;

  assign write_head_addr = {write_slot_r, write_ss_r[SS_W-1:SEL_W]};
  assign write_stub_addr = {write_slot_r, write_index_r};

  // ==========================================================================
  // ROW-VALID AND OVERFLOW FLAGS
  // ==========================================================================
  always_comb begin
    row_valid_nxt = row_valid_r;
    overflow_nxt  = overflow_r;
    if (write_stored_r) begin
      row_valid_nxt[write_slot_r][write_ss_r[SS_W-1:SEL_W]] = 1'b1;
    end
    if (overflow_new) begin
      overflow_nxt[write_slot_r] = 1'b1;
    end
    // A layer that never joins still reads as empty for the new event
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (i_open[slot]) begin
        row_valid_nxt[slot] = '0;
        overflow_nxt[slot]  = 1'b0;
      end
    end
    if (read_start) begin
      row_valid_nxt[token_r.slot] = '0;
      overflow_nxt[token_r.slot]  = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_valid_r <= '0;
      overflow_r  <= '0;
    end else begin
      row_valid_r <= row_valid_nxt;
      overflow_r  <= overflow_nxt;
    end
  end

  // ==========================================================================
  // HEAD TABLE, COPY A FOR THE READ-MODIFY-WRITE
  // ==========================================================================
  eam_ram_1r1w #(
      .DEPTH(HEAD_DEPTH),
      .WIDTH(HEAD_ROW_W),
      .GROUP_ROWS(1)
  ) u_head_a (
      .i_clk(i_clk),
      .i_re(read_stub),
      .i_raddr({token_r.slot, read_row}),
      .o_rdata(head_a_rdata),
      .i_we(write_stored_r),
      .i_waddr(write_head_addr),
      .i_wdata(write_row_r)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      merge_valid_r <= 1'b0;
    end else begin
      merge_valid_r <= token_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    merge_kind_r <= token_r.kind;
    merge_end_r <= read_end;
    merge_slot_r <= token_r.slot;
    merge_end_slot_r <= read_end_slot;
    merge_ss_r <= token_r.ss;
    merge_coord_r <= token_r.coord;
    merge_row_valid_r <= row_valid_r[token_r.slot][read_row];
  end

  // ==========================================================================
  // MERGE
  // ==========================================================================
  // The RAM read misses the two rows still being written. The newest copy of
  // the row wins, so neighbours in the row and repeats of one superstrip both
  // see every earlier insertion.
  assign merge_row  = merge_ss_r[SS_W-1:SEL_W];
  assign merge_sel  = merge_ss_r[SEL_W-1:0];
  assign merge_stub = merge_valid_r && merge_kind_r == TOKEN_STUB;

  always_comb begin
    if (write_stored_r && write_head_addr == {merge_slot_r, merge_row}) begin
      merge_old = write_row_r;
    end else if (written_valid_r && written_head_addr_r == {merge_slot_r, merge_row}) begin
      merge_old = written_row_r;
    end else if (merge_row_valid_r) begin
      merge_old = head_a_rdata;
    end else begin
      merge_old = '0;
    end

    merge_entry = merge_old[merge_sel];
    merge_capped = merge_stub && merge_entry.count == SS_COUNT_W'(SS_CAP);
    merge_stored = merge_stub && !merge_capped;

    merge_new = merge_old;
    merge_new[merge_sel].head = index_r[STUB_IDX_W-1:0];
    merge_new[merge_sel].count = merge_entry.count + 1'b1;

    merge_stub_entry.coord = merge_coord_r;
    merge_stub_entry.has_next = merge_entry.count != '0;
    merge_stub_entry.next = merge_entry.head;

    if (merge_valid_r && merge_kind_r == TOKEN_START) begin
      index_nxt = '0;
    end else if (merge_stored) begin
      index_nxt = index_r + 1'b1;
    end else begin
      index_nxt = index_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r <= '0;
      write_valid_r <= 1'b0;
      write_stored_r <= 1'b0;
      write_capped_r <= 1'b0;
      written_valid_r <= 1'b0;
    end else begin
      index_r <= index_nxt;
      write_valid_r <= merge_valid_r;
      write_stored_r <= merge_stored;
      write_capped_r <= merge_capped;
      written_valid_r <= write_stored_r;
    end
  end

  always_ff @(posedge i_clk) begin
    write_end_r <= merge_end_r;
    write_slot_r <= merge_slot_r;
    write_end_slot_r <= merge_end_slot_r;
    write_ss_r <= merge_ss_r;
    write_index_r <= index_r[STUB_IDX_W-1:0];
    write_row_r <= merge_new;
    write_stub_r <= merge_stub_entry;
    written_head_addr_r <= write_head_addr;
    written_row_r <= write_row_r;
  end

  // ==========================================================================
  // HEAD TABLE, COPIES B AND C FOR COMB
  // ==========================================================================
  for (genvar port = 0; port < 2; port++) begin : g_head_port
    logic [HEAD_ROW_W-1:0] rdata;
    logic valid_r;
    logic [SLOT_W-1:0] slot_r;
    logic [SS_ROW_W-1:0] row_r;
    head_row_t row_nxt;

    eam_ram_1r1w #(
        .DEPTH(HEAD_DEPTH),
        .WIDTH(HEAD_ROW_W),
        .GROUP_ROWS(1)
    ) u_head (
        .i_clk(i_clk),
        .i_re(i_head_read[port].valid),
        .i_raddr({i_head_read[port].slot, i_head_read[port].row}),
        .o_rdata(rdata),
        .i_we(write_stored_r),
        .i_waddr(write_head_addr),
        .i_wdata(write_row_r)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r <= 1'b0;
      end else begin
        valid_r <= i_head_read[port].valid;
      end
    end

    always_ff @(posedge i_clk) begin
      slot_r <= i_head_read[port].slot;
      row_r  <= i_head_read[port].row;
    end

    // A row the event has not written reads as empty
    assign row_nxt = valid_r && row_valid_r[slot_r][row_r] ? rdata : '0;

    always_ff @(posedge i_clk) begin
      o_head_row[port] <= row_nxt;
    end
  end

  // ==========================================================================
  // STUB STORE, ONE COPY PER LANE
  // ==========================================================================
  for (genvar lane = 0; lane < LANES; lane++) begin : g_stub_port
    // The read data leaves without a register, so that comb's list walks step in two cycles
    eam_ram_1r1w #(
        .DEPTH(STUB_DEPTH),
        .WIDTH(STUB_ENTRY_W),
        .GROUP_ROWS(1)
    ) u_stub (
        .i_clk(i_clk),
        .i_re(i_stub_read[lane].valid),
        .i_raddr({i_stub_read[lane].slot, i_stub_read[lane].index}),
        .o_rdata(o_stub[lane]),
        .i_we(write_stored_r),
        .i_waddr(write_stub_addr),
        .i_wdata(write_stub_r)
    );
  end

  // ==========================================================================
  // BROADCAST FIFO
  // ==========================================================================
  // Stubs stop at STUB_LIMIT entries, so the END of every event in flight
  // still finds room and the broadcast of an overflowed event completes. The
  // last stub of an event and its end share one entry.
  assign push_stub = write_stored_r && !overflow_r[write_slot_r]
      && stub_count_r < FIFO_COUNT_W'(STUB_LIMIT);
  assign overflow_new = write_stored_r && !overflow_r[write_slot_r]
      && stub_count_r >= FIFO_COUNT_W'(STUB_LIMIT);
  assign push_end = write_valid_r && write_end_r;
  assign push = push_stub || push_end;
  assign push_data = {
    push_end ? write_end_slot_r : write_slot_r,
    push_end,
    push_stub,
    push_stub ? write_ss_r : SS_W'(0)
  };

  always_comb begin
    stub_count_nxt = stub_count_r;
    if (push_stub) begin
      stub_count_nxt = stub_count_nxt + 1'b1;
    end
    if (i_pop && o_head_stub) begin
      stub_count_nxt = stub_count_nxt - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stub_count_r <= '0;
    end else begin
      stub_count_r <= stub_count_nxt;
    end
  end

  eam_data_org_fifo #(
      .DEPTH(BROADCAST_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push(push),
      .i_push_data(push_data),
      .i_pop(i_pop),
      .o_head_valid(o_head_valid),
      .o_head_data(head_data),
      .o_count(o_count)
  );

  assign o_head_slot = head_data[ENTRY_SLOT+:SLOT_W];
  assign o_head_end = head_data[ENTRY_END];
  assign o_head_stub = head_data[ENTRY_STUB];
  assign o_head_ss = head_data[SS_W-1:0];
  assign o_start = read_start;
  assign o_start_slot = token_r.slot;
  assign o_overflow = overflow_r;

  // ==========================================================================
  // REPORTS
  // ==========================================================================
  stage_report_t  report_nxt;
  layer_strobes_t strobe_nxt;

  always_comb begin
    report_nxt = '0;
    report_nxt.valid = write_capped_r || overflow_new;
    report_nxt.slot = write_slot_r;
    report_nxt.status[ST_SS_CAP] = write_capped_r;
    report_nxt.status[ST_FIFO_OVERFLOW] = overflow_new;
    report_nxt.invalid[LAYER] = overflow_new;

    strobe_nxt = '0;
    strobe_nxt[CLS_DROP_SS_CAP] = write_capped_r;
    strobe_nxt[CLS_FIFO_OVERFLOW] = overflow_new;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_report <= '0;
      o_strobe <= '0;
    end else begin
      o_report <= report_nxt;
      o_strobe <= strobe_nxt;
    end
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_index_range :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) merge_stored |-> index_r < INDEX_W'(MAX_STUBS))
  else $error("layer %0d stores more than %0d stubs in one event", LAYER, MAX_STUBS);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) merge_stub |-> merge_entry.count <= SS_COUNT_W'(SS_CAP));

  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) o_count <= FIFO_COUNT_W'(BROADCAST_DEPTH) && stub_count_r <= o_count);

  a_end_pushed :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) push_end |-> o_count < FIFO_COUNT_W'(BROADCAST_DEPTH))
  else $error("layer %0d drops an END", LAYER);

  a_start_in_flight :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) read_start |-> !(merge_valid_r && merge_slot_r == token_r.slot && (
                      merge_kind_r == TOKEN_START || merge_kind_r == TOKEN_STUB && !merge_end_r)) &&
      !(write_stored_r && write_slot_r == token_r.slot))
  else $error("layer %0d starts slot %0d with its last event still in flight", LAYER, token_r.slot);

  // Event state as the token stream implies it
  logic open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else if (token_r.valid) begin
      open_r <= read_start || read_stub && !token_r.ends;
    end
  end

  a_start_ends_open :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) read_start |-> token_r.ends == open_r)
  else $error("layer %0d: START with ends %0b while open %0b", LAYER, token_r.ends, open_r);

  a_token_open_slot :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) token_r.valid && !read_start |-> open_r && token_r.slot == open_slot_r)
  else $error("layer %0d: token of slot %0d outside its event", LAYER, token_r.slot);

  a_end_alone :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) token_r.valid && token_r.kind == TOKEN_END |-> !token_r.ends);

  a_capped_not_stored :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) !(write_capped_r && write_stored_r));

  a_overflow_sticky :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) overflow_new |=> overflow_r[$past(
      write_slot_r
  )]);
`endif

endmodule
