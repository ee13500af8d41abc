// Arrival side of a layer link: framing, CRC and count, header requests and closes.
module eam_link_rx_frame
  import eam_pkg::*;
  import eam_link_rx_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_take,
    input  logic         [STUB_W-1:0] i_tdata,
    input  logic         [       1:0] i_tuser,
    input  logic                      i_tlast,
    input  logic                      i_duplicate,   // decision for the oldest pending header
    input  logic                      i_abort,
    output hdr_req_t                  o_hdr_req,     // one cycle after the header beat
    output layer_close_t              o_close,       // one cycle after the CRC beat
    output beat_t                     o_decide_beat  // beat whose header decision is due now
);

  // A header may turn out a duplicate, which leaves the current frame untouched. Until
  // its decision returns, every header keeps a frame of its own beside the frame it
  // would replace, and each beat updates all of them. A CRC beat is judged in each of
  // these frames and the close carries every verdict. evt_mgr and the decision point
  // below pick the verdict of the frame that the header decisions leave in place.

  // ==========================================================================
  // SIGNALS
  // ==========================================================================
  beat_type_e kind;
  logic is_header;
  logic [PENDING:1] pending;

  pipe_beat_t [PENDING:1] pipe_r;
  pipe_beat_t [PENDING:1] pipe_nxt;
  frame_ctx_t [PENDING:1] header_ctx_r;
  frame_ctx_t [PENDING:1] header_ctx_nxt;
  frame_ctx_t base_r;
  frame_ctx_t base_nxt;
  frame_ctx_t base_decided;
  frame_ctx_t fresh;

  // Frames that see this beat: the decided one first, then headers 1 to PENDING - 1
  frame_ctx_t [PENDING-1:0] live_ctx;
  frame_ctx_t [PENDING-1:0] live_nxt;
  logic [PENDING-1:0][CRC_W-1:0] live_crc;
  logic [CRC_W-1:0] fresh_crc;

  // Verdicts of a CRC beat, frame 0 the decided one and frame k that of the header k cycles back
  logic [PENDING-1:0] frame_open;
  logic [PENDING-1:0] close_valid;
  logic [PENDING-1:0] overlong_hit;  // the beat is the frame's first stub past the cap
  verdict_t [PENDING-1:0] verdict;

  // Headers decided in the last cycles that were not duplicates, newest in bit 1
  logic [PENDING-1:1] restart_r;
  logic [PENDING-1:1] restart_nxt;
  verdict_t decide_verdict;
  logic unused_stubs;

  // Messages to evt_mgr
  hdr_req_t req_nxt;
  hdr_req_t req_r;
  layer_close_t close_nxt;
  layer_close_t close_r;

  assign kind = beat_type_e'(i_tuser);
  assign is_header = kind == BEAT_HEADER;

  always_comb begin
    for (int stage = 1; stage <= PENDING; stage++) begin
      pending[stage] = pipe_r[stage].valid && pipe_r[stage].kind == BEAT_HEADER;
    end
  end

  // ==========================================================================
  // HEADER DECISION
  // ==========================================================================
  // An abort ends the frame before the header decided with it, as in evt_mgr
  always_comb begin
    base_decided = base_r;
    if (i_abort) begin
      base_decided.state = FRAME_OUTSIDE;
    end
    if (pending[PENDING] && !i_duplicate) begin
      base_decided = header_ctx_r[PENDING];
    end
  end

  always_comb begin
    live_ctx[0] = base_decided;
    for (int stage = 1; stage < PENDING; stage++) begin
      live_ctx[stage] = header_ctx_r[stage];
    end
  end

  // ==========================================================================
  // CLOSE
  // ==========================================================================
  // The overlong flag leaves with the stub that crosses the cap rather than with the CRC beat,
  // because a layer that leaves by an abort or a later header sends no close.
  always_comb begin
    unused_stubs = 1'b0;
    for (int frame = 0; frame < PENDING; frame++) begin
      frame_open[frame] = frame == 0 || pending[frame];
      overlong_hit[frame] = i_take && kind == BEAT_STUB && frame_open[frame] &&
          beat_fits(live_ctx[frame].state, kind, i_tlast) && !live_ctx[frame].overlong &&
          live_ctx[frame].stubs >= STUB_COUNT_W'(MAX_STUBS);
      close_valid[frame] = i_take && kind == BEAT_CRC && frame_open[frame] &&
          beat_fits(live_ctx[frame].state, kind, i_tlast);
      verdict[frame] = '{
          close: close_valid[frame],
          crc_ok: (live_ctx[frame].crc ^ CRC_XOR_OUT) == i_tdata,
          count_ok: live_ctx[frame].count_ok
      };
      close_nxt.valid[frame] = close_valid[frame];
      close_nxt.good[frame] = close_valid[frame] && verdict[frame].crc_ok
          && live_ctx[frame].count_ok && !live_ctx[frame].bad;
      close_nxt.overlong[frame] = overlong_hit[frame];
      unused_stubs = unused_stubs ^ (^live_ctx[frame].stubs);
    end
  end

  assign req_nxt = '{valid: i_take && is_header, id: i_tdata[EVENT_ID_W-1:0]};

  // evt_mgr takes both messages from these registers as its first stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r   <= '0;
      close_r <= '0;
    end else begin
      req_r   <= req_nxt;
      close_r <= close_nxt;
    end
  end

  assign o_hdr_req = req_r;
  assign o_close   = close_r;

  // ==========================================================================
  // FRAME UPDATE
  // ==========================================================================
  for (genvar index = 0; index < PENDING; index++) begin : g_crc
    eam_link_rx_crc u_crc (
        .i_crc (live_ctx[index].crc),
        .i_data(i_tdata),
        .o_crc (live_crc[index])
    );
  end

  eam_link_rx_crc u_fresh_crc (
      .i_crc (CRC_INIT),
      .i_data(i_tdata),
      .o_crc (fresh_crc)
  );

  always_comb begin
    for (int index = 0; index < PENDING; index++) begin
      frame_ctx_t ctx;
      logic fits;
      logic in_frame;
      ctx = live_ctx[index];
      fits = beat_fits(ctx.state, kind, i_tlast);
      in_frame = ctx.state != FRAME_OUTSIDE;
      live_nxt[index] = ctx;
      if (i_take) begin
        case (kind)
          BEAT_STUB: begin
            if (fits) begin
              live_nxt[index].crc = live_crc[index];
              live_nxt[index].stubs = ctx.stubs + 1'b1;
              live_nxt[index].overlong = ctx.overlong || ctx.stubs >= STUB_COUNT_W'(MAX_STUBS);
            end else if (in_frame) begin
              live_nxt[index].bad = 1'b1;
            end
          end
          BEAT_COUNT: begin
            if (fits) begin
              live_nxt[index].crc = live_crc[index];
              live_nxt[index].state = FRAME_COUNTED;
              live_nxt[index].count_ok = i_tdata[STUB_COUNT_W-1:0] == ctx.stubs;
            end else if (in_frame) begin
              live_nxt[index].bad = 1'b1;
            end
          end
          BEAT_CRC: begin
            if (fits) begin
              live_nxt[index].state = FRAME_OUTSIDE;
            end else if (in_frame) begin
              live_nxt[index].bad = 1'b1;
            end
          end
          default: ;
        endcase
      end
    end
  end

  assign fresh = '{
          state: FRAME_STUBS,
          crc: fresh_crc,
          stubs: '0,
          overlong: 1'b0,
          count_ok: 1'b0,
          bad: 1'b0
      };

  always_comb begin
    base_nxt = live_nxt[0];
    header_ctx_nxt[1] = fresh;
    for (int stage = 1; stage < PENDING; stage++) begin
      header_ctx_nxt[stage+1] = live_nxt[stage];
    end
  end

  // ==========================================================================
  // BEAT PIPE
  // ==========================================================================
  always_comb begin
    pipe_nxt[1] = '{valid: i_take, kind: kind, last: i_tlast, data: i_tdata, verdict: verdict};
    for (int stage = 1; stage < PENDING; stage++) begin
      pipe_nxt[stage+1] = pipe_r[stage];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r <= '0;
      header_ctx_r <= '0;
      pipe_r <= '0;
      restart_r <= '0;
    end else begin
      base_r <= base_nxt;
      header_ctx_r <= header_ctx_nxt;
      pipe_r <= pipe_nxt;
      restart_r <= restart_nxt;
    end
  end

  // ==========================================================================
  // FRAME AT THE DECISION POINT
  // ==========================================================================
  // The headers that were pending at a CRC beat are decided in the cycles before it reaches
  // this point, so the newest of them that was not a duplicate picks the verdict, as in evt_mgr.
  always_comb begin
    restart_nxt = {restart_r[PENDING-2:1], pending[PENDING] && !i_duplicate};
    decide_verdict = pipe_r[PENDING].verdict[0];
    for (int frame = PENDING - 1; frame >= 1; frame--) begin
      if (restart_r[frame]) begin
        decide_verdict = pipe_r[PENDING].verdict[frame];
      end
    end
  end

  assign o_decide_beat = '{
          valid: pipe_r[PENDING].valid,
          kind: pipe_r[PENDING].kind,
          last: pipe_r[PENDING].last,
          data: pipe_r[PENDING].data,
          close: decide_verdict.close,
          crc_ok: decide_verdict.crc_ok,
          count_ok: decide_verdict.count_ok
      };

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_req_or_close :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) !(o_hdr_req.valid && |o_close.valid));

  a_close_on_last :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) |close_nxt.valid |-> i_tlast);

  a_good_only_closed :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) (o_close.good & ~o_close.valid) == '0);

  a_overlong_on_stub :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) (o_close.overlong & o_close.valid) == '0);

  // Frame 1 has seen no count beat yet
  a_no_close_after_header :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) !o_close.valid[1]);

  a_outside_after_abort :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_abort && !(pending[PENDING] && !i_duplicate) |=> base_r.state == FRAME_OUTSIDE);
`endif

endmodule
