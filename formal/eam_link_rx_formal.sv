// Formal harness of the link receiver: its token queue never holds more than its depth.
module eam_link_rx_formal
  import eam_pkg::*;
  import eam_link_rx_pkg::*;
#(
    parameter int ENTRY_GAP = MAX_STUBS + 2  // least cycles between two slot entries of the layer
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_tvalid,
    input logic     [STUB_W-1:0] i_tdata,
    input logic     [       1:0] i_tuser,
    input logic                  i_tlast,
    input hdr_rsp_t              i_hdr_rsp,
    input logic                  i_abort
);

  localparam int GAP_W = $clog2(ENTRY_GAP + 1);
  localparam int COUNT_W = $clog2(TOKEN_FIFO_DEPTH) + 1;

  // ==========================================================================
  // RESET
  // ==========================================================================
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // ==========================================================================
  // UNIT
  // ==========================================================================
  logic tready;
  hdr_req_t hdr_req;
  layer_close_t close;
  link_token_t token;
  layer_strobes_t strobe;

  eam_link_rx u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_tvalid (i_tvalid),
      .o_tready (tready),
      .i_tdata  (i_tdata),
      .i_tuser  (i_tuser),
      .i_tlast  (i_tlast),
      .o_hdr_req(hdr_req),
      .i_hdr_rsp(i_hdr_rsp),
      .o_close  (close),
      .i_abort  (i_abort),
      .o_token  (token),
      .o_strobe (strobe)
  );

  // ==========================================================================
  // HEADER RESPONSES
  // ==========================================================================
  // The event manager answers every header exactly HDR_LATENCY cycles after its beat
  logic [HDR_LATENCY-1:0] header_r;
  logic header_taken;

  assign header_taken = i_tvalid && tready && beat_type_e'(i_tuser) == BEAT_HEADER;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      header_r <= '0;
    end else begin
      header_r <= {header_r[HDR_LATENCY-2:0], header_taken};
    end
  end

  always_comb begin
    if (i_rst_n) begin
      assume (i_hdr_rsp.valid == header_r[HDR_LATENCY-1]);
    end
  end

  // ==========================================================================
  // ENTRY SPACING
  // ==========================================================================
  // An event pushes at most its START, 128 kept stubs and its END, so entries ENTRY_GAP
  // cycles apart leave the queue room to drain. Entries 129 cycles apart can add one token each.
  logic [GAP_W-1:0] since_r;  // cycles since the last entry, up to ENTRY_GAP
  logic entry;

  assign entry = i_hdr_rsp.valid && i_hdr_rsp.action == HDR_ENTER;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_r <= GAP_W'(ENTRY_GAP);
    end else if (entry) begin
      since_r <= GAP_W'(1);
    end else if (32'(since_r) < ENTRY_GAP) begin
      since_r <= since_r + 1'b1;
    end
  end

  always_comb begin
    if (i_rst_n) begin
      assume (!entry || 32'(since_r) == ENTRY_GAP);
    end
  end

  // ==========================================================================
  // PROPERTIES
  // ==========================================================================
  // Only an END pushed beside a START or a stub raises the queue, once per event. Entries
  // ENTRY_GAP apart leave a cycle without a push before the next one, so three tokens at most
  // are queued. The four properties after the bound make it inductive.
  logic [COUNT_W-1:0] count;
  logic in_event;
  logic [STUB_IDX_W:0] kept;
  logic [GAP_W-1:0] wait_cycles;  // until the next entry is allowed

  assign count = u_dut.u_fifo.count_r;
  assign in_event = u_dut.mode_r == MODE_IN;
  assign kept = u_dut.kept_r;
  assign wait_cycles = GAP_W'(ENTRY_GAP) - since_r;

  p_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count) <= TOKEN_FIFO_DEPTH);

  p_queue_three :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count) <= 3);

  p_in_event_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !in_event || 32'(count) <= 2);

  p_in_event_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(in_event && 32'(count) >= 2) || 32'(wait_cycles) + 32'(kept) > MAX_STUBS);

  p_outside_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_event || 32'(count) <= 32'(wait_cycles) + 2);

  p_kept_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(kept) <= MAX_STUBS);

  p_since_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      since_r != '0 && 32'(since_r) <= ENTRY_GAP);

  // ==========================================================================
  // COVER
  // ==========================================================================
  // A stub with an abort, the END of its event beside it, raises the queue to two. The bound of
  // three needs a second entry 130 cycles on, past the depth of the cover task.
  c_entry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) entry);

  c_queue_two :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count) == 2);

endmodule
