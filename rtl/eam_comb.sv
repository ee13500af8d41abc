// Combination builder: one-stub-per-layer combinations of every road, in road order.
module eam_comb
  import eam_pkg::*;
  import eam_comb_pkg::*;
#(
    parameter int LANES = 4,
    parameter int COMB_CAP = 512,
    parameter int PATTERNS = 16384
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  road_beat_t                                i_road,
    input  logic                                      i_road_valid,
    output logic                                      o_road_ready,
    input  snapshot_t     [     SLOTS-1:0]            i_snapshot,
    input  slot_status_t  [     SLOTS-1:0]            i_slot_status,
    input  logic          [     SLOTS-1:0]            i_abort,
    output head_read_t    [    LAYERS-1:0][      1:0] o_head_read,
    input  head_row_t     [    LAYERS-1:0][      1:0] i_head_row,
    output stub_read_t    [    LAYERS-1:0][LANES-1:0] o_stub_read,
    input  stub_entry_t   [    LAYERS-1:0][LANES-1:0] i_stub,
    input  table_write_t                              i_table_write,
    input  table_read_t                               i_table_read,
    output table_rdata_t                              o_table_rdata,
    output comb_beat_t    [     LANES-1:0]            o_comb,
    input  logic                                      i_comb_ready,
    output stage_report_t                             o_report,
    output logic          [EV_STROBES-1:0]            o_event_strobe,
    output logic          [          15:0]            o_hwm_combs
);

  localparam int INFLIGHT_W = 5;
  localparam int INFLIGHT_MAX = 15;  // beats between the road port and the queue write

  // ==========================================================================
  // RESET
  // ==========================================================================
  // The reset port has a long input delay, so comb's registers are reset from rst_n_r and leave
  // reset a cycle after the block. The port reaches only these two flops, the road ready, the
  // road valid register and the output gates.
  logic rst_n_r;
  logic out_on_r;  // low from the cycle after reset to the second cycle after it
  logic out_on;

  always_ff @(posedge i_clk) begin
    rst_n_r  <= i_rst_n;
    out_on_r <= i_rst_n && rst_n_r;
  end

  // The outputs are held low from the first cycle of reset, because comb's registers keep their
  // contents to the end of the first cycle after it. out_on_r is a flop of its own, low one cycle
  // longer than rst_n_r, so that the output gates stay off the reset tree and synthesis does not
  // join the two.
  assign out_on = i_rst_n && out_on_r;

  // ==========================================================================
  // ROAD INPUT
  // ==========================================================================
  // The road port goes straight into registers, so that its hold buffers stay out of the pattern
  // copies' address logic. A beat is taken only when the road queue can hold every beat still in
  // flight plus this one, so nothing behind the pattern reads stalls. A pattern readback that
  // has waited long enough holds the port for one cycle.
  logic road_room;
  logic road_hold;
  logic road_open;
  logic accept;
  logic beat_done;
  logic [INFLIGHT_W-1:0] inflight_r;
  logic [QUEUE_W-1:0] queue_free;
  road_beat_t road_r;
  logic road_valid_r;

  assign road_room = (QUEUE_W + 1)'(queue_free)
      >= (QUEUE_W + 1)'(ROADS_PER_CYCLE) * ((QUEUE_W + 1)'(inflight_r) + 1'b1);

  // In comb's last reset cycle the ready is high, and the beat goes into the road register and
  // the in-flight count, whose reset value takes it. The valid register takes the port's
  // handshake, so a beat offered while the reset port is low never reaches the count stage.
  assign road_open = !rst_n_r || road_room && !road_hold;
  assign accept = i_road_valid && road_open;
  assign o_road_ready = i_rst_n && road_open;

  always_ff @(posedge i_clk) begin
    road_r <= i_road;
    road_valid_r <= i_road_valid && o_road_ready;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      inflight_r <= INFLIGHT_W'(accept);
    end else begin
      inflight_r <= inflight_r + INFLIGHT_W'(accept) - INFLIGHT_W'(beat_done);
    end
  end

  // ==========================================================================
  // TABLE PORTS
  // ==========================================================================
  // The loader's writes and readback requests are registered together, so that they keep their
  // order at the pattern copies and the ports' hold buffers stay out of the copies' address and
  // write data.
  table_write_t table_write_r;
  table_read_t  table_read_r;

  always_ff @(posedge i_clk) begin
    table_write_r <= i_table_write;
    table_read_r  <= i_table_read;
  end

  // ==========================================================================
  // ABORT
  // ==========================================================================
  // The abort port has a long input delay, so the abort is registered here and every part of
  // comb takes it from this register. Work of a slot read, stored or decided in the abort's
  // first cycle is dropped at its next stage. The register has no reset, so that it takes an
  // abort in the first cycle after reset.
  logic [SLOTS-1:0] abort_r;

  always_ff @(posedge i_clk) begin
    abort_r <= i_abort;
  end

  // ==========================================================================
  // COUNT AND GRANT
  // ==========================================================================
  counted_beat_t counted;
  head_read_t [LAYERS-1:0][1:0] head_read;
  table_rdata_t table_rdata;
  logic [EV_STROBES-1:0] event_strobe;
  logic [ROADS_PER_CYCLE-1:0] push;
  road_desc_t [ROADS_PER_CYCLE-1:0] push_desc;

  eam_comb_count #(
      .PATTERNS(PATTERNS)
  ) u_count (
      .i_clk(i_clk),
      .i_rst_n(rst_n_r),
      .i_road(road_r),
      .i_accept(road_valid_r),
      .i_snapshot(i_snapshot),
      .i_slot_status(i_slot_status),
      .o_head_read(head_read),
      .i_head_row(i_head_row),
      .i_table_write(table_write_r),
      .i_table_read(table_read_r),
      .o_table_rdata(table_rdata),
      .o_road_hold(road_hold),
      .o_counted(counted)
  );

  eam_comb_grant #(
      .LANES(LANES),
      .COMB_CAP(COMB_CAP)
  ) u_grant (
      .i_clk(i_clk),
      .i_rst_n(rst_n_r),
      .i_counted(counted),
      .i_abort(abort_r),
      .o_push(push),
      .o_push_desc(push_desc),
      .o_beat_done(beat_done),
      .o_event_strobe(event_strobe)
  );

  // ==========================================================================
  // ROAD QUEUE
  // ==========================================================================
  logic [DISPATCH-1:0] head_valid;
  road_desc_t [DISPATCH-1:0] head;
  logic [DISPATCH_W-1:0] pop;
  logic skip;
  logic [SLOT_W-1:0] skip_slot;

  eam_comb_queue u_queue (
      .i_clk(i_clk),
      .i_rst_n(rst_n_r),
      .i_push(push),
      .i_push_desc(push_desc),
      .o_free(queue_free),
      .o_head_valid(head_valid),
      .o_head(head),
      .i_pop(pop),
      .i_skip(skip),
      .i_skip_slot(skip_slot)
  );

  // ==========================================================================
  // DEAL
  // ==========================================================================
  logic [LANES-1:0] lane_ready;
  logic [LANES-1:0][PENDING_W-1:0] lane_pending;
  logic [LANES-1:0] lane_push;
  lane_road_t [LANES-1:0] lane_road;
  logic [$clog2(END_DEPTH):0] end_free;
  logic end_write;
  end_entry_t end_write_entry;

  eam_comb_deal #(
      .LANES(LANES)
  ) u_deal (
      .i_clk(i_clk),
      .i_rst_n(rst_n_r),
      .i_head_valid(head_valid),
      .i_head(head),
      .o_pop(pop),
      .o_skip(skip),
      .o_skip_slot(skip_slot),
      .i_abort(abort_r),
      .i_lane_ready(lane_ready),
      .i_lane_pending(lane_pending),
      .o_lane_push(lane_push),
      .o_lane_road(lane_road),
      .i_end_free(end_free),
      .o_end_write(end_write),
      .o_end_entry(end_write_entry)
  );

  // ==========================================================================
  // EVENT ENDS
  // ==========================================================================
  logic end_valid;
  end_entry_t end_head;
  logic end_pop;

  eam_comb_ends u_ends (
      .i_clk(i_clk),
      .i_rst_n(rst_n_r),
      .i_write(end_write),
      .i_write_entry(end_write_entry),
      .o_free(end_free),
      .o_valid(end_valid),
      .o_head(end_head),
      .i_pop(end_pop)
  );

  // ==========================================================================
  // LANES
  // ==========================================================================
  logic [LANES-1:0][INDEX_W-$clog2(LANES)-1:0] group;  // by lane
  logic [LANES-1:0][$clog2(WINDOW_DEPTH)-1:0] read_row;
  logic [LANES-1:0][LANES-1:0] row_valid;  // by lane and position
  slot_t [LANES-1:0][LANES-1:0] row_slot;
  logic row_take;
  comb_t [LANES-1:0][LANES-1:0] take_comb;
  logic [LANES-1:0][SLOTS-1:0] lane_busy;
  stub_read_t [LAYERS-1:0][LANES-1:0] stub_read;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    stub_read_t  [LAYERS-1:0] lane_read;
    stub_entry_t [LAYERS-1:0] lane_stub;

    for (genvar layer = 0; layer < LAYERS; layer++) begin : g_layer
      assign stub_read[layer][lane] = lane_read[layer];
      assign lane_stub[layer] = i_stub[layer][lane];
    end

    eam_comb_lane #(
        .LANES(LANES)
    ) u_lane (
        .i_clk(i_clk),
        .i_rst_n(rst_n_r),
        .i_push(lane_push[lane]),
        .i_road(lane_road[lane]),
        .o_ready(lane_ready[lane]),
        .o_pending(lane_pending[lane]),
        .i_abort(abort_r),
        .o_stub_read(lane_read),
        .i_stub(lane_stub),
        .i_group(group[lane]),
        .i_read_row(read_row[lane]),
        .o_row_valid(row_valid[lane]),
        .o_row_slot(row_slot[lane]),
        .i_row_take(row_take),
        .o_take_comb(take_comb[lane]),
        .o_busy(lane_busy[lane])
    );
  end

  // ==========================================================================
  // MERGE
  // ==========================================================================
  comb_beat_t [LANES-1:0] comb;
  stage_report_t report;
  logic [15:0] hwm_combs;

  eam_comb_merge #(
      .LANES(LANES),
      .COMB_CAP(COMB_CAP)
  ) u_merge (
      .i_clk(i_clk),
      .i_rst_n(rst_n_r),
      .i_end_valid(end_valid),
      .i_end(end_head),
      .o_end_pop(end_pop),
      .i_abort(abort_r),
      .o_group(group),
      .o_read_row(read_row),
      .i_row_valid(row_valid),
      .i_row_slot(row_slot),
      .o_row_take(row_take),
      .i_take_comb(take_comb),
      .i_busy(lane_busy),
      .i_push(lane_push),
      .o_comb(comb),
      .i_comb_ready(i_comb_ready),
      .o_report(report),
      .o_hwm_combs(hwm_combs)
  );

  // ==========================================================================
  // OUTPUT GATES
  // ==========================================================================
  // Only the valids take the reset port. Payloads that the block reads without a valid (the
  // readback data, which the top ORs, and the high-water mark, which cfg takes every cycle) are
  // gated by out_on_r alone, because their readers are in reset in the first cycle of reset.
  always_comb begin
    o_head_read = head_read;
    for (int layer = 0; layer < LAYERS; layer++) begin
      for (int k = 0; k < 2; k++) begin
        o_head_read[layer][k].valid = out_on && head_read[layer][k].valid;
      end
    end
  end

  always_comb begin
    o_stub_read = stub_read;
    for (int layer = 0; layer < LAYERS; layer++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        o_stub_read[layer][lane].valid = out_on && stub_read[layer][lane].valid;
      end
    end
  end

  always_comb begin
    o_comb = comb;
    for (int position = 0; position < LANES; position++) begin
      o_comb[position].valid = out_on && comb[position].valid;
      o_comb[position].last  = out_on && comb[position].last;
    end
  end

  always_comb begin
    o_report = report;
    o_report.valid = out_on && report.valid;
  end

  always_comb begin
    o_table_rdata.valid = out_on && table_rdata.valid;
    o_table_rdata.data  = out_on_r ? table_rdata.data : '0;
  end

  assign o_event_strobe = out_on ? event_strobe : '0;
  assign o_hwm_combs = out_on_r ? hwm_combs : '0;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_road_ready_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_road_ready)
  else $error("road ready in reset");

  a_road_stable :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_road_valid && !o_road_ready |=> i_road_valid && $stable(
      i_road
  ))
  else $error("road beat changed while waiting");

  a_inflight_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      rst_n_r
  )) inflight_r <= INFLIGHT_W'(INFLIGHT_MAX))
  else $error("count pipeline holds more beats than it has stages");

  a_beat_done_inflight :
  assert property (@(posedge i_clk) disable iff (!$sampled(rst_n_r)) beat_done |-> inflight_r != '0)
  else $error("count pipeline produced a beat it never took");

  // A group leaves comb two cycles after its decision, so nothing of a slot leaves two cycles or
  // more after the slot's abort was high at the port
  logic [SLOTS-1:0] port_abort_before_r;

  always_ff @(posedge i_clk) begin
    port_abort_before_r <= abort_r;
  end

  for (genvar position = 0; position < LANES; position++) begin : g_assert_position
    a_not_aborted_at_port :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        rst_n_r
    )) o_comb[position].valid |-> !port_abort_before_r[o_comb[position].comb.slot])
    else
      $error("combination of slot %0d sent two cycles after its abort", o_comb[position].comb.slot);
  end

  // Quiet outputs from the first cycle of reset through the first cycle after it. The checks of
  // the cycle after a reset edge use |=>, so that no history register is read at the first edge.
  logic outputs_quiet;
  logic [LANES-1:0] comb_valid;
  logic [LANES-1:0] comb_last;
  logic [LAYERS-1:0][1:0] head_valid_out;
  logic [LAYERS-1:0][LANES-1:0] stub_valid_out;

  always_comb begin
    for (int position = 0; position < LANES; position++) begin
      comb_valid[position] = o_comb[position].valid;
      comb_last[position]  = o_comb[position].last;
    end
    for (int layer = 0; layer < LAYERS; layer++) begin
      for (int k = 0; k < 2; k++) begin
        head_valid_out[layer][k] = o_head_read[layer][k].valid;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        stub_valid_out[layer][lane] = o_stub_read[layer][lane].valid;
      end
    end
  end

  assign outputs_quiet = comb_valid == '0 && comb_last == '0 && !o_report.valid
      && o_event_strobe == '0 && !o_table_rdata.valid && head_valid_out == '0
      && stub_valid_out == '0;

  a_outputs_quiet :
  assert property (@(posedge i_clk) !i_rst_n |-> outputs_quiet)
  else $error("comb output valid in reset");

  a_outputs_quiet_after :
  assert property (@(posedge i_clk) !i_rst_n |=> outputs_quiet)
  else $error("comb output valid in the first cycle after reset");

  a_outputs_cleared :
  assert property (@(posedge i_clk) !i_rst_n |=> o_table_rdata.data == '0 && o_hwm_combs == '0)
  else $error("comb readback data or high-water mark left over from before reset");
`endif

endmodule
