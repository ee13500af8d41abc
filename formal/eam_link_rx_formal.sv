// Formal harness of the link receiver: one token per cycle and a token queue of one entry.
module eam_link_rx_formal
  import eam_pkg::*;
  import eam_link_rx_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_tvalid,
    input logic     [STUB_W-1:0] i_tdata,
    input logic     [       1:0] i_tuser,
    input logic                  i_tlast,
    input hdr_rsp_t              i_hdr_rsp,
    input logic                  i_abort
);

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
  // STREAM STATE
  // ==========================================================================
  // Beats, header responses and aborts are all free. The event state that the pushed tokens
  // imply is kept here, and its copy two cycles late stands for the tokens sent.
  logic push;
  token_entry_t entry;
  logic push_open_r;
  logic [SLOT_W-1:0] push_slot_r;
  logic [1:0] pushed_r;  // pushes of the last two cycles, newest in bit 0
  token_entry_t [1:0] entry_r;
  logic [1:0] open_r;
  logic [1:0][SLOT_W-1:0] slot_r;
  logic out_open_r;
  logic [SLOT_W-1:0] out_slot_r;
  token_entry_t sent;

  assign push  = u_dut.push;
  assign entry = u_dut.push_entry;
  assign sent  = '{kind: token.kind, ends: token.ends, slot: token.slot, stub: token.stub};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_open_r <= 1'b0;
      push_slot_r <= '0;
      pushed_r <= '0;
      entry_r <= '0;
      open_r <= '0;
      slot_r <= '0;
      out_open_r <= 1'b0;
      out_slot_r <= '0;
    end else begin
      if (push) begin
        push_open_r <= entry.kind == TOKEN_START || entry.kind == TOKEN_STUB && !entry.ends;
        push_slot_r <= entry.slot;
      end
      pushed_r <= {pushed_r[0], push};
      entry_r  <= {entry_r[0], entry};
      open_r   <= {open_r[0], push_open_r};
      slot_r   <= {slot_r[0], push_slot_r};
      if (token.valid) begin
        out_open_r <= token.kind == TOKEN_START || token.kind == TOKEN_STUB && !token.ends;
        out_slot_r <= token.slot;
      end
    end
  end

  // ==========================================================================
  // PROPERTIES
  // ==========================================================================
  // The first two are the bound. The rest show that each token leaves two cycles after its
  // decision, unchanged, and that the stream keeps every start and end of the layer's events.
  p_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(u_dut.start && u_dut.stub_kept) && !(u_dut.end_before && u_dut.end_after)
      && !(u_dut.start && u_dut.end_after) && !(u_dut.stub_kept && u_dut.end_before));

  p_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(u_dut.u_fifo.held_r) - 32'(u_dut.u_fifo.pop) + 32'(push) <= TOKEN_QUEUE_DEPTH);

  p_token_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      token.valid == pushed_r[1] && (!token.valid || sent == entry_r[1]));

  p_push_tracks_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push_open_r == (u_dut.mode_r == MODE_IN) && (!push_open_r || push_slot_r == u_dut.slot_r));

  p_push_start_ends_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(push && entry.kind == TOKEN_START) || entry.ends == push_open_r);

  p_push_stub_end_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(push && entry.kind != TOKEN_START) || push_open_r && entry.slot == push_slot_r);

  p_start_ends_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(token.valid && token.kind == TOKEN_START) || token.ends == out_open_r);

  p_stub_end_when_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(token.valid && token.kind != TOKEN_START) || out_open_r && token.slot == out_slot_r);

  p_end_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(token.valid && token.kind == TOKEN_END) || !token.ends);

  // Helpers for the induction: the queue and the sent state follow the pushes
  h_queue_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_dut.u_fifo.held_r == pushed_r[0]
      && (!pushed_r[0] || u_dut.u_fifo.entry_r == entry_r[0]));

  h_sent_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_open_r == open_r[1] && (!out_open_r || out_slot_r == slot_r[1]));

  // ==========================================================================
  // COVER
  // ==========================================================================
  c_start_ends :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      token.valid && token.kind == TOKEN_START && token.ends);

  c_stub_ends :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      token.valid && token.kind == TOKEN_STUB && token.ends);

  c_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) token.valid && token.kind == TOKEN_END);

  c_push_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) push && u_dut.u_fifo.held_r);

endmodule
