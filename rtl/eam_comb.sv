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

  localparam int PHASE_W = $clog2(CONTEXTS);
  localparam int INFLIGHT_W = 5;
  localparam int RELEASE_W = $clog2(LANES) + 1;

  // ==========================================================================
  // ROAD INPUT
  // ==========================================================================
  // A beat is taken only when the road queue can hold every beat still in the
  // count pipeline plus this one, so nothing behind the pattern reads stalls.
  logic accept;
  logic beat_done;
  logic [INFLIGHT_W-1:0] inflight_r;
  logic [QUEUE_W-1:0] queue_free;

  assign o_road_ready = (QUEUE_W + 1)'(queue_free)
      >= (QUEUE_W + 1)'(ROADS_PER_CYCLE) * ((QUEUE_W + 1)'(inflight_r) + 1'b1);
  assign accept = i_road_valid && o_road_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= '0;
    end else begin
      inflight_r <= inflight_r + INFLIGHT_W'(accept) - INFLIGHT_W'(beat_done);
    end
  end

  // ==========================================================================
  // COUNT AND GRANT
  // ==========================================================================
  counted_beat_t counted;
  logic [ROADS_PER_CYCLE-1:0] push;
  road_desc_t [ROADS_PER_CYCLE-1:0] push_desc;

  eam_comb_count #(
      .PATTERNS(PATTERNS)
  ) u_count (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_road(i_road),
      .i_accept(accept),
      .i_snapshot(i_snapshot),
      .i_slot_status(i_slot_status),
      .o_head_read(o_head_read),
      .i_head_row(i_head_row),
      .i_table_write(i_table_write),
      .i_table_read(i_table_read),
      .o_table_rdata(o_table_rdata),
      .o_counted(counted)
  );

  eam_comb_grant #(
      .COMB_CAP(COMB_CAP)
  ) u_grant (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_counted(counted),
      .i_abort(i_abort),
      .o_push(push),
      .o_push_desc(push_desc),
      .o_beat_done(beat_done),
      .o_event_strobe(o_event_strobe)
  );

  // ==========================================================================
  // ROAD QUEUE
  // ==========================================================================
  logic [DISPATCH-1:0] head_valid;
  road_desc_t [DISPATCH-1:0] head;
  logic [DISPATCH_W-1:0] pop;

  eam_comb_queue u_queue (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push(push),
      .i_push_desc(push_desc),
      .o_free(queue_free),
      .o_head_valid(head_valid),
      .o_head(head),
      .i_pop(pop)
  );

  // ==========================================================================
  // POOL AND LANES
  // ==========================================================================
  logic [PHASE_W-1:0] phase_r;
  logic [LANES-1:0] lane_ready;
  logic [LANES-1:0] lane_push;
  lane_desc_t [LANES-1:0] lane_desc;
  pool_write_t [LANES-1:0][LAYERS-1:0] pool_write;
  logic [BUFFER_W:0] tail;
  logic [POOL_BUFFERS-1:0] ready;
  buffer_info_t [POOL_BUFFERS-1:0] info;
  logic [RELEASE_W-1:0] release_count;
  logic [LANES-1:0][BUFFER_W-1:0] table_buffer;
  logic [LANES-1:0][GRANT_W-2:0] table_index;
  comb_entry_t [LANES-1:0] table_entry;
  logic [LANES-1:0][BUFFER_W-1:0] stub_buffer;
  logic [LANES-1:0][LAYERS-1:0][POS_W-1:0] stub_pos;
  pool_stub_t [LANES-1:0][LAYERS-1:0] pool_stub;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else if (phase_r == PHASE_W'(CONTEXTS - 1)) begin
      phase_r <= '0;
    end else begin
      phase_r <= phase_r + 1'b1;
    end
  end

  eam_comb_pool #(
      .LANES(LANES)
  ) u_pool (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_head_valid(head_valid),
      .i_head(head),
      .o_pop(pop),
      .i_lane_ready(lane_ready),
      .o_lane_push(lane_push),
      .o_lane_desc(lane_desc),
      .i_write(pool_write),
      .o_tail(tail),
      .o_ready(ready),
      .o_info(info),
      .i_release(release_count),
      .i_table_buffer(table_buffer),
      .i_table_index(table_index),
      .o_table(table_entry),
      .i_stub_buffer(stub_buffer),
      .i_stub_pos(stub_pos),
      .o_stub(pool_stub)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    stub_read_t  [LAYERS-1:0] lane_read;
    stub_entry_t [LAYERS-1:0] lane_stub;

    for (genvar layer = 0; layer < LAYERS; layer++) begin : g_layer
      assign o_stub_read[layer][lane] = lane_read[layer];
      assign lane_stub[layer] = i_stub[layer][lane];
    end

    eam_comb_lane u_lane (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_phase(phase_r),
        .i_push(lane_push[lane]),
        .i_desc(lane_desc[lane]),
        .o_ready(lane_ready[lane]),
        .o_stub_read(lane_read),
        .i_stub(lane_stub),
        .o_write(pool_write[lane])
    );
  end

  // ==========================================================================
  // ENUMERATOR
  // ==========================================================================
  eam_comb_enum #(
      .LANES(LANES)
  ) u_enum (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_tail(tail),
      .i_ready(ready),
      .i_info(info),
      .i_abort(i_abort),
      .o_release(release_count),
      .o_table_buffer(table_buffer),
      .o_table_index(table_index),
      .i_table(table_entry),
      .o_stub_buffer(stub_buffer),
      .o_stub_pos(stub_pos),
      .i_stub(pool_stub),
      .o_comb(o_comb),
      .i_comb_ready(i_comb_ready),
      .o_report(o_report),
      .o_hwm_combs(o_hwm_combs)
  );

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_road_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_road_valid && !o_road_ready |=> i_road_valid && $stable(
      i_road
  ))
  else $error("road beat changed while waiting");

  a_inflight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r <= INFLIGHT_W'(12))
  else $error("count pipeline holds more beats than it has stages");

  a_beat_done_inflight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_done |-> inflight_r != '0)
  else $error("count pipeline produced a beat it never took");

  a_report_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_report.valid |-> o_report.count <= COMB_COUNT_W'(COMB_CAP))
  else $error("event issued more combinations than the cap");
`endif

endmodule
