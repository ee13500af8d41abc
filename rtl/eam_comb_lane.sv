// One list-walking lane of the combination builder.
module eam_comb_lane
  import eam_pkg::*;
  import eam_comb_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic        [$clog2(CONTEXTS)-1:0] i_phase,
    input  logic                               i_push,
    input  lane_desc_t                         i_desc,
    output logic                               o_ready,
    output stub_read_t  [          LAYERS-1:0] o_stub_read,
    input  stub_entry_t [          LAYERS-1:0] i_stub,
    output pool_write_t [          LAYERS-1:0] o_write
);

  localparam int PTR_W = $clog2(LANE_DEPTH) + 1;
  localparam int LIST_W = $clog2(SS_PER_ROW);

  typedef struct packed {
    logic busy;
    logic [BUFFER_W-1:0] buffer;
    logic [SLOT_W-1:0] slot;
    logic [STUB_IDX_W-1:0] index;
    logic [POS_W-1:0] pos;
    logic [POS_W-1:0] remaining;  // hops after the one in flight
  } context_t;

  // ==========================================================================
  // ROAD FIFO
  // ==========================================================================
  lane_desc_t [LANE_DEPTH-1:0] desc_r;
  logic [PTR_W-1:0] tail_r;
  logic [LAYERS-1:0][PTR_W-1:0] head_r;
  logic [LAYERS-1:0][PTR_W-1:0] head_nxt;
  logic [PTR_W-1:0] occupancy;

  always_comb begin
    occupancy = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (tail_r - head_r[layer] > occupancy) begin
        occupancy = tail_r - head_r[layer];
      end
    end
  end

  assign o_ready = occupancy < PTR_W'(LANE_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r <= '0;
    end else if (i_push) begin
      tail_r <= tail_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      desc_r[tail_r[PTR_W-2:0]] <= i_desc;
    end
  end

  // ==========================================================================
  // NEXT LIST
  // ==========================================================================
  // The next list of each layer waits in a register, so that a context that
  // frees can start it in the same cycle without the list search in the path.
  typedef struct packed {
    logic valid;
    logic [BUFFER_W-1:0] buffer;
    logic [SLOT_W-1:0] slot;
    logic [STUB_IDX_W-1:0] index;
    logic [POS_W-1:0] pos;
    logic [POS_W-1:0] remaining;
  } list_t;

  list_t [LAYERS-1:0] staged_r;
  list_t [LAYERS-1:0] staged_nxt;
  logic [LAYERS-1:0] take_staged;
  logic [LAYERS-1:0][LIST_W-1:0] list_r;
  logic [LAYERS-1:0][LIST_W-1:0] list_nxt;

  always_comb begin
    staged_nxt = staged_r;
    list_nxt   = list_r;
    head_nxt   = head_r;

    for (int layer = 0; layer < LAYERS; layer++) begin
      lane_desc_t entry;
      logic available;
      logic [SS_PER_ROW-1:0] candidate;
      logic [SS_PER_ROW-1:0][SUM_W-1:0] base;
      logic [SS_PER_ROW-1:0][POS_W:0] hops;
      logic found;
      logic more;
      int first;

      entry = desc_r[head_r[layer][PTR_W-2:0]];
      available = head_r[layer] != tail_r;

      // Lists of the current road on this layer, each limited to the granted
      // combinations because no combination uses a stub past that position
      for (int list = 0; list < SS_PER_ROW; list++) begin
        logic [SUM_W-1:0] limit;
        base[list] = '0;
        for (int earlier = 0; earlier < list; earlier++) begin
          base[list] += SUM_W'(entry.row[layer][earlier].count);
        end
        limit = SUM_W'(entry.combs) - base[list];
        if (base[list] >= SUM_W'(entry.combs)) begin
          hops[list] = '0;
        end else if (SUM_W'(entry.row[layer][list].count) < limit) begin
          hops[list] = (POS_W + 1)'(entry.row[layer][list].count);
        end else begin
          hops[list] = (POS_W + 1)'(limit);
        end
        candidate[list] = available && LIST_W'(list) >= list_r[layer] && hops[list] != '0;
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

      if (!staged_r[layer].valid || take_staged[layer]) begin
        staged_nxt[layer].valid = found;
        staged_nxt[layer].buffer = entry.buffer;
        staged_nxt[layer].slot = entry.slot;
        staged_nxt[layer].index = entry.row[layer][first].head;
        staged_nxt[layer].pos = POS_W'(base[first]);
        staged_nxt[layer].remaining = POS_W'(hops[first] - 1'b1);
        if (found && more) begin
          list_nxt[layer] = LIST_W'(first + 1);
        end else if (available) begin
          list_nxt[layer] = '0;
          head_nxt[layer] = head_r[layer] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // LIST WALKS
  // ==========================================================================
  // Context i owns the read port in phase i. Its data returns DO_READ_LATENCY
  // cycles after the request, in its next own phase, and the next hop goes out
  // in that same cycle. The request is therefore a mux of the returned pointer
  // and the staged list head, not a register.
  context_t [LAYERS-1:0][CONTEXTS-1:0] context_r;
  context_t [LAYERS-1:0][CONTEXTS-1:0] context_nxt;
  pool_write_t [LAYERS-1:0] write_nxt;

  always_comb begin
    context_nxt = context_r;
    write_nxt   = '0;
    take_staged = '0;
    o_stub_read = '0;

    for (int layer = 0; layer < LAYERS; layer++) begin
      context_t current;
      logic free;

      current = context_r[layer][i_phase];

      // Returned stub
      free = !current.busy;
      if (current.busy) begin
        write_nxt[layer].valid = 1'b1;
        write_nxt[layer].buffer = current.buffer;
        write_nxt[layer].pos = current.pos;
        write_nxt[layer].stub.index = current.index;
        write_nxt[layer].stub.coord = i_stub[layer].coord;
        if (current.remaining != '0) begin
          context_nxt[layer][i_phase].index = i_stub[layer].next;
          context_nxt[layer][i_phase].pos = current.pos + 1'b1;
          context_nxt[layer][i_phase].remaining = current.remaining - 1'b1;
          o_stub_read[layer].valid = 1'b1;
          o_stub_read[layer].slot = current.slot;
          o_stub_read[layer].index = i_stub[layer].next;
        end else begin
          context_nxt[layer][i_phase].busy = 1'b0;
          free = 1'b1;
        end
      end

      // Staged list
      if (free && staged_r[layer].valid) begin
        take_staged[layer] = 1'b1;
        context_nxt[layer][i_phase].busy = 1'b1;
        context_nxt[layer][i_phase].buffer = staged_r[layer].buffer;
        context_nxt[layer][i_phase].slot = staged_r[layer].slot;
        context_nxt[layer][i_phase].index = staged_r[layer].index;
        context_nxt[layer][i_phase].pos = staged_r[layer].pos;
        context_nxt[layer][i_phase].remaining = staged_r[layer].remaining;
        o_stub_read[layer].valid = 1'b1;
        o_stub_read[layer].slot = staged_r[layer].slot;
        o_stub_read[layer].index = staged_r[layer].index;
      end
    end
  end

  pool_write_t [LAYERS-1:0] pool_write_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      list_r <= '0;
      staged_r <= '0;
      pool_write_r <= '0;
      context_r <= '0;
    end else begin
      head_r <= head_nxt;
      list_r <= list_nxt;
      staged_r <= staged_nxt;
      pool_write_r <= write_nxt;
      context_r <= context_nxt;
    end
  end

  assign o_write = pool_write_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_push_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_ready)
  else $error("lane push while full");

  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_assert
    a_list_continues :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        context_r[layer][i_phase].busy && context_r[layer][i_phase].remaining != '0
        |-> i_stub[layer].has_next)
    else $error("list on layer %0d ends before its count", layer);

    a_read_in_turn :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_stub_read[layer].valid |-> context_nxt[layer][i_phase].busy)
    else $error("read issued by an idle context");

    a_data_in_phase :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        context_r[layer][i_phase].busy |-> $past(
        o_stub_read[layer].valid, DO_READ_LATENCY
    ))
    else $error("context on layer %0d takes data it never requested", layer);

    a_staged_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        take_staged[layer] |-> staged_r[layer].valid)
    else $error("idle staged list started");

    a_cursor_behind_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        tail_r - head_r[layer] <= PTR_W'(LANE_DEPTH))
    else $error("lane cursor past its write pointer");
  end
`endif

endmodule
