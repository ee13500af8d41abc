// List walker of one layer of a combination lane, filling that layer of the lane's road buffers.
module eam_comb_walk
  import eam_pkg::*;
  import eam_comb_pkg::*;
(
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic        [$clog2(CONTEXTS)-1:0]              i_phase,
    input  logic        [     LANE_BUFFER_W:0]              i_oldest,
    input  logic        [     LANE_BUFFER_W:0]              i_tail,
    input  logic        [    LANE_BUFFERS-1:0][ SLOT_W-1:0] i_slot,
    input  logic        [    LANE_BUFFERS-1:0][GRANT_W-1:0] i_combs,
    input  head_row_t   [    LANE_BUFFERS-1:0]              i_row,
    input  logic        [           SLOTS-1:0]              i_abort,
    output stub_read_t                                      o_stub_read,
    input  stub_entry_t                                     i_stub,
    output logic                                            o_write,
    output logic        [   LANE_BUFFER_W-1:0]              o_write_buffer,
    output logic        [           POS_W-1:0]              o_write_pos,
    output logic        [      STUB_IDX_W-1:0]              o_write_index,
    output coord_t                                          o_write_coord,
    output logic        [     LANE_BUFFER_W:0]              o_pointer,
    output logic                                            o_oldest_held,
    input  logic        [   LANE_BUFFER_W-1:0]              i_probe_buffer,
    input  logic        [           POS_W-1:0]              i_probe_pos,
    output logic                                            o_probe_written
);

  localparam int PTR_W = LANE_BUFFER_W + 1;
  localparam int LIST_W = $clog2(SS_PER_ROW);
  localparam int PHASE_W = $clog2(CONTEXTS);

  // A list to walk, or the walk of one
  typedef struct packed {
    logic busy;
    logic [LANE_BUFFER_W-1:0] buffer;
    logic [SLOT_W-1:0] slot;
    logic [STUB_IDX_W-1:0] index;
    logic [POS_W-1:0] pos;
    logic [POS_W-1:0] remaining;  // steps after the one in flight
  } walk_t;

  // ==========================================================================
  // NEXT LIST
  // ==========================================================================
  // The next list waits in a register, so a context that frees can start it in the same
  // cycle without the list search in its path.
  logic [PTR_W-1:0] pointer_r;
  logic [PTR_W-1:0] pointer_nxt;
  logic [LIST_W-1:0] list_r;
  logic [LIST_W-1:0] list_nxt;
  walk_t staged_r;
  walk_t staged_nxt;
  logic take_staged;
  logic [SUM_W-1:0] list_base;  // first position of list_r in the buffer at pointer_r

  // The buffer at the pointer is read into registers, so that the list search starts at a
  // register rather than behind the 32-way read. The registers hold the buffer as it was a
  // cycle before, so a pushed buffer counts as available a cycle after the tail has passed it.
  head_row_t row_r;
  logic [GRANT_W-1:0] combs_r;
  logic [SLOT_W-1:0] slot_r;
  logic [PTR_W-1:0] tail_r;

  always_comb begin
    logic [LANE_BUFFER_W-1:0] buffer;
    logic available;
    logic [SS_PER_ROW-1:0] candidate;
    logic [SS_PER_ROW-1:0][SUM_W-1:0] base;
    logic [SS_PER_ROW-1:0][POS_W:0] steps;
    logic found;
    logic more;
    int first;

    staged_nxt = staged_r;
    list_nxt = list_r;
    pointer_nxt = pointer_r;
    list_base = '0;

    buffer = pointer_r[LANE_BUFFER_W-1:0];
    available = pointer_r != tail_r;

    // Lists of the road on this layer, each cut at the granted combinations because no
    // combination uses a stub past that position
    for (int list = 0; list < SS_PER_ROW; list++) begin
      logic [SUM_W-1:0] limit;
      base[list] = '0;
      for (int earlier = 0; earlier < list; earlier++) begin
        base[list] += SUM_W'(row_r[earlier].count);
      end
      limit = SUM_W'(combs_r) - base[list];
      if (base[list] >= SUM_W'(combs_r)) begin
        steps[list] = '0;
      end else if (SUM_W'(row_r[list].count) < limit) begin
        steps[list] = (POS_W + 1)'(row_r[list].count);
      end else begin
        steps[list] = (POS_W + 1)'(limit);
      end
      candidate[list] = available && !i_abort[slot_r]
          && LIST_W'(list) >= list_r && steps[list] != '0;
    end

    for (int list = 0; list < SS_PER_ROW; list++) begin
      if (LIST_W'(list) == list_r) begin
        list_base = base[list];
      end
    end

    found = 1'b0;
    first = 0;
    for (int list = SS_PER_ROW - 1; list >= 0; list--) begin
      if (candidate[list]) begin
        found = 1'b1;
        first = list;
      end
    end
    more = 1'b0;
    for (int list = 0; list < SS_PER_ROW; list++) begin
      if (list > first && candidate[list]) begin
        more = 1'b1;
      end
    end

    if (!staged_r.busy || take_staged) begin
      staged_nxt.busy = found;
      staged_nxt.buffer = buffer;
      staged_nxt.slot = slot_r;
      staged_nxt.index = row_r[first].head;
      staged_nxt.pos = POS_W'(base[first]);
      staged_nxt.remaining = POS_W'(steps[first] - 1'b1);
      if (found && more) begin
        list_nxt = LIST_W'(first + 1);
      end else if (available) begin
        list_nxt = '0;
        pointer_nxt = pointer_r + 1'b1;
      end
    end
  end

  // Both reads are addressed from pointer_r, and the step only selects between them
  always_ff @(posedge i_clk) begin
    logic [LANE_BUFFER_W-1:0] here;
    logic [LANE_BUFFER_W-1:0] after;
    here  = pointer_r[LANE_BUFFER_W-1:0];
    after = here + 1'b1;
    if (pointer_nxt != pointer_r) begin
      row_r   <= i_row[after];
      combs_r <= i_combs[after];
      slot_r  <= i_slot[after];
    end else begin
      row_r   <= i_row[here];
      combs_r <= i_combs[here];
      slot_r  <= i_slot[here];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r <= '0;
    end else begin
      tail_r <= i_tail;
    end
  end

  // ==========================================================================
  // LIST WALKS
  // ==========================================================================
  // Context i loads the request register in phase i. The request is at the port a cycle
  // later and its data returns STUB_READ_LATENCY cycles after that, in phase i again, when the
  // returned pointer forms the next request.
  walk_t [CONTEXTS-1:0] context_r;
  walk_t [CONTEXTS-1:0] context_nxt;
  stub_read_t request_r;
  stub_read_t request_nxt;
  walk_t current;
  walk_t updated;
  logic start;

  always_comb begin
    current = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (i_phase == PHASE_W'(c)) begin
        current = context_r[c];
      end
    end
  end

  always_comb begin
    logic proceed;

    updated = current;
    request_nxt = '0;

    // Returned stub
    proceed = current.busy && !i_abort[current.slot] && current.remaining != '0;
    if (proceed) begin
      updated.index = i_stub.next;
      updated.pos = current.pos + 1'b1;
      updated.remaining = current.remaining - 1'b1;
      request_nxt.valid = 1'b1;
      request_nxt.slot = current.slot;
      request_nxt.index = i_stub.next;
    end else begin
      updated.busy = 1'b0;
    end

    // Staged list, dropped when its event is aborted
    start = !proceed && staged_r.busy && !i_abort[staged_r.slot];
    take_staged = start || (staged_r.busy && i_abort[staged_r.slot]);
    if (start) begin
      updated = staged_r;
      request_nxt.valid = 1'b1;
      request_nxt.slot = staged_r.slot;
      request_nxt.index = staged_r.index;
    end

    for (int c = 0; c < CONTEXTS; c++) begin
      context_nxt[c] = i_phase == PHASE_W'(c) ? updated : context_r[c];
    end
  end

  assign o_write = current.busy && !i_abort[current.slot];
  assign o_write_buffer = current.buffer;
  assign o_write_pos = current.pos;
  assign o_write_index = current.index;
  assign o_write_coord = i_stub.coord;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pointer_r <= '0;
      list_r <= '0;
      staged_r <= '0;
      context_r <= '0;
      request_r <= '0;
    end else begin
      pointer_r <= pointer_nxt;
      list_r <= list_nxt;
      staged_r <= staged_nxt;
      context_r <= context_nxt;
      request_r <= request_nxt;
    end
  end

  assign o_stub_read = request_r;
  assign o_pointer   = pointer_r;

  // ==========================================================================
  // OLDEST BUFFER
  // ==========================================================================
  always_comb begin
    logic [LANE_BUFFER_W-1:0] oldest;
    oldest = i_oldest[LANE_BUFFER_W-1:0];
    o_oldest_held = staged_r.busy && staged_r.buffer == oldest;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (context_r[c].busy && context_r[c].buffer == oldest) begin
        o_oldest_held = 1'b1;
      end
    end
  end

  // ==========================================================================
  // WRITTEN POSITIONS
  // ==========================================================================
  // Lists are staged in buffer order and, within a buffer, in position order, and each is
  // walked in order by one context. A position of a held buffer is therefore written once it
  // lies before the next list to stage and outside the staged list and the rest of every walk.
  // Positions of an aborted road read as written, which no candidate uses because its road's
  // candidates are dropped.
  always_comb begin
    logic [LANE_BUFFER_W-1:0] oldest;
    logic [PTR_W-1:0] pointer_offset;
    logic [LANE_BUFFER_W-1:0] probe_offset;
    logic staged;
    logic waiting;
    oldest = i_oldest[LANE_BUFFER_W-1:0];
    pointer_offset = pointer_r - i_oldest;
    probe_offset = i_probe_buffer - oldest;
    staged = PTR_W'(probe_offset) < pointer_offset
        || (i_probe_buffer == pointer_r[LANE_BUFFER_W-1:0]
        && SUM_W'(i_probe_pos) < list_base);
    waiting = 1'b0;
    for (int walk = 0; walk <= CONTEXTS; walk++) begin
      logic busy;
      logic [LANE_BUFFER_W-1:0] buffer;
      logic [POS_W-1:0] pos;
      logic [POS_W:0] last;
      busy = walk == CONTEXTS ? staged_r.busy : context_r[walk].busy;
      buffer = walk == CONTEXTS ? staged_r.buffer : context_r[walk].buffer;
      pos = walk == CONTEXTS ? staged_r.pos : context_r[walk].pos;
      last = (POS_W + 1)'(pos)
          + (POS_W + 1)'(walk == CONTEXTS ? staged_r.remaining : context_r[walk].remaining);
      if (busy && buffer == i_probe_buffer && i_probe_pos >= pos
          && (POS_W + 1)'(i_probe_pos) <= last) begin
        waiting = 1'b1;
      end
    end
    o_probe_written = staged && !waiting;
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  logic [PHASE_W-1:0] request_phase;
  assign request_phase = i_phase == '0 ? PHASE_W'(CONTEXTS - 1) : i_phase - 1'b1;

  a_phase_range :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) int'(i_phase) < CONTEXTS)
  else $error("walk phase %0d out of range", i_phase);

  a_list_continues :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) current.busy && current.remaining != '0 |-> i_stub.has_next)
  else $error("list ends before its count");

  a_read_from_context :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) o_stub_read.valid |-> context_r[request_phase].busy && context_r[request_phase].slot ==
      o_stub_read.slot && context_r[request_phase].index == o_stub_read.index)
  else $error("stub read issued by no walk");

  // Edges out of reset, for the checks that look back into it
  logic [STUB_READ_LATENCY-1:0] out_of_reset_r;  // bit n: the last n + 1 edges were out of reset

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_of_reset_r <= '0;
    end else begin
      out_of_reset_r <= STUB_READ_LATENCY'({out_of_reset_r, 1'b1});
    end
  end

  a_data_own_request :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) out_of_reset_r[STUB_READ_LATENCY-1] && current.busy |-> $past(
      o_stub_read.valid, STUB_READ_LATENCY
  ) && $past(
      o_stub_read.index, STUB_READ_LATENCY
  ) == current.index && $past(
      o_stub_read.slot, STUB_READ_LATENCY
  ) == current.slot)
  else $error("walk takes data it never requested");

  a_pointer_held :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) pointer_r - i_oldest <= i_tail - i_oldest)
  else $error("walk pointer outside the held buffers");

  logic [CONTEXTS:0][LANE_BUFFER_W-1:0] offset;
  assign offset[CONTEXTS] = staged_r.buffer - i_oldest[LANE_BUFFER_W-1:0];

  a_staged_held :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) staged_r.busy |-> PTR_W'(offset[CONTEXTS]) < i_tail - i_oldest)
  else $error("staged list of a buffer not held");

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_assert_context
    assign offset[c] = context_r[c].buffer - i_oldest[LANE_BUFFER_W-1:0];

    a_context_held :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) context_r[c].busy |-> PTR_W'(offset[c]) < i_tail - i_oldest)
    else $error("walk %0d writes a buffer not held", c);
  end
`endif

endmodule
