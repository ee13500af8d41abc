// One combination lane: road buffers, their list walkers, the issue of ready combinations and the window.
module eam_comb_lane
  import eam_pkg::*;
  import eam_comb_pkg::*;
#(
    parameter int LANES = 4
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_push,
    input  lane_road_t                              i_road,
    output logic                                    o_ready,
    output logic        [            PENDING_W-1:0] o_pending,
    input  logic        [                SLOTS-1:0] i_abort,
    output stub_read_t  [               LAYERS-1:0] o_stub_read,
    input  stub_entry_t [               LAYERS-1:0] i_stub,
    input  logic        [INDEX_W-$clog2(LANES)-1:0] i_group,
    input  logic        [ $clog2(WINDOW_DEPTH)-1:0] i_read_row,   // i_group's row, for the RAMs
    output logic        [                LANES-1:0] o_row_valid,
    output slot_t       [                LANES-1:0] o_row_slot,
    input  logic                                    i_row_take,
    output comb_t       [                LANES-1:0] o_take_comb,
    output logic        [                SLOTS-1:0] o_busy
);

  localparam int LANE_BITS = $clog2(LANES);
  localparam int GROUP_W = INDEX_W - LANE_BITS;
  localparam int PTR_W = LANE_BUFFER_W + 1;
  localparam int SPOT_W = LANE_CANDIDATE_W + 1;
  localparam int BLOCK_W = 3;  // 0 for full combinations, 1 + L when layer L is left out
  localparam int RAM_DEPTH = LANE_BUFFERS * FETCH_CAP;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);

  typedef struct packed {
    logic [STUB_IDX_W-1:0] index;
    coord_t coord;
  } buffer_stub_t;

  if (LANES < 2 || LANES > MAX_LANES || (LANES & (LANES - 1)) != 0) begin : g_lanes_check
    $error("eam_comb_lane: LANES must be a power of two from 2 to %0d", MAX_LANES);
  end

  if (LANE_CANDIDATES != 2 ** LANE_CANDIDATE_W || LANE_BUFFERS != 2 ** LANE_BUFFER_W)
  begin : g_size_check
    $error("eam_comb_lane: candidates and buffers must be powers of two of their widths");
  end

  // ==========================================================================
  // ROAD BUFFERS
  // ==========================================================================
  // Buffers are taken at tail_r, enumerated at enum_r and freed at free_r, in road order. A
  // buffer is freed once every combination of its road has been read from it and its walks
  // have ended, which can be after its last combination because a layer cut at the grant can
  // fetch stubs that no combination uses.
  logic [PTR_W-1:0] tail_r;
  logic [PTR_W-1:0] enum_r;
  logic [PTR_W-1:0] enum_nxt;
  logic [PTR_W-1:0] free_r;
  logic [PTR_W-1:0] free_nxt;
  logic [LANE_BUFFER_W-1:0] tail_buffer;
  logic [LANE_BUFFER_W-1:0] free_buffer;
  lane_buffer_t [LANE_BUFFERS-1:0] road_r;
  logic [LANE_BUFFERS-1:0][GRANT_W-1:0] remaining_r;  // combinations not yet read
  logic [LANE_BUFFERS-1:0] held;
  logic [LANE_BUFFERS-1:0] buffer_aborted;
  logic [LAYERS-1:0][PTR_W-1:0] walk_pointer;
  logic [LAYERS-1:0] free_held;  // a walk or staged list of the oldest buffer

  logic [LAYERS-1:0] write;
  logic [LAYERS-1:0][LANE_BUFFER_W-1:0] write_buffer;
  logic [LAYERS-1:0][POS_W-1:0] write_pos;
  buffer_stub_t [LAYERS-1:0] write_stub;

  logic read_valid_r;
  logic [LANE_BUFFER_W-1:0] read_buffer_r;
  logic [SLOTS-1:0] pending_abort_r;  // abort a cycle late, for the free and the pending counts

  assign tail_buffer = tail_r[LANE_BUFFER_W-1:0];
  assign free_buffer = free_r[LANE_BUFFER_W-1:0];

  always_comb begin
    logic [PTR_W-1:0] count;
    count = tail_r - free_r;
    for (int buffer = 0; buffer < LANE_BUFFERS; buffer++) begin
      logic [LANE_BUFFER_W-1:0] offset;
      offset = LANE_BUFFER_W'(buffer) - free_buffer;
      held[buffer] = PTR_W'(offset) < count;
      buffer_aborted[buffer] = i_abort[road_r[buffer].slot];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      road_r[tail_buffer].slot  <= i_road.slot;
      road_r[tail_buffer].road  <= i_road.road;
      road_r[tail_buffer].combs <= i_road.combs;
      road_r[tail_buffer].first <= i_road.first;
      for (int layer = 0; layer < LAYERS; layer++) begin
        road_r[tail_buffer].row[layer] <= i_road.layer[layer].row;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r <= '0;
      free_r <= '0;
      remaining_r <= '0;
    end else begin
      tail_r <= tail_r + PTR_W'(i_push);
      free_r <= free_nxt;
      for (int buffer = 0; buffer < LANE_BUFFERS; buffer++) begin
        if (i_push && tail_buffer == LANE_BUFFER_W'(buffer)) begin
          remaining_r[buffer] <= i_road.combs;
        end else if (read_valid_r && read_buffer_r == LANE_BUFFER_W'(buffer)) begin
          remaining_r[buffer] <= remaining_r[buffer] - 1'b1;
        end
      end
    end
  end

  // Oldest buffer, once the enumerator has left it, its combinations are read and no walk or
  // staged list of it is left
  always_comb begin
    logic quiet;
    quiet = free_r != enum_r && (remaining_r[free_buffer] == '0
        || (buffer_aborted[free_buffer] && pending_abort_r[road_r[free_buffer].slot]));
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (walk_pointer[layer] == free_r || free_held[layer]) begin
        quiet = 1'b0;
      end
    end
    free_nxt = free_r + PTR_W'(quiet);
  end

  // ==========================================================================
  // LIST WALKERS
  // ==========================================================================
  logic [$clog2(CONTEXTS)-1:0] phase_r;
  logic [LANE_BUFFERS-1:0][SLOT_W-1:0] buffer_slot;
  logic [LANE_BUFFERS-1:0][GRANT_W-1:0] buffer_combs;
  head_row_t [LAYERS-1:0][LANE_BUFFERS-1:0] buffer_row;
  logic [LANE_BUFFER_W-1:0] probe_buffer;  // the enumerator's combination
  logic [LAYERS-1:0][POS_W-1:0] probe_pos;
  logic [LAYERS-1:0] probe_written;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else if (phase_r == $clog2(CONTEXTS)'(CONTEXTS - 1)) begin
      phase_r <= '0;
    end else begin
      phase_r <= phase_r + 1'b1;
    end
  end

  always_comb begin
    for (int buffer = 0; buffer < LANE_BUFFERS; buffer++) begin
      buffer_slot[buffer]  = road_r[buffer].slot;
      buffer_combs[buffer] = road_r[buffer].combs;
      for (int layer = 0; layer < LAYERS; layer++) begin
        buffer_row[layer][buffer] = road_r[buffer].row[layer];
      end
    end
  end

  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_walk
    eam_comb_walk u_walk (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_phase(phase_r),
        .i_oldest(free_r),
        .i_tail(tail_r),
        .i_slot(buffer_slot),
        .i_combs(buffer_combs),
        .i_row(buffer_row[layer]),
        .i_abort(i_abort),
        .o_stub_read(o_stub_read[layer]),
        .i_stub(i_stub[layer]),
        .o_write(write[layer]),
        .o_write_buffer(write_buffer[layer]),
        .o_write_pos(write_pos[layer]),
        .o_write_index(write_stub[layer].index),
        .o_write_coord(write_stub[layer].coord),
        .o_pointer(walk_pointer[layer]),
        .o_oldest_held(free_held[layer]),
        .i_probe_buffer(probe_buffer),
        .i_probe_pos(probe_pos[layer]),
        .o_probe_written(probe_written[layer])
    );
  end

  // ==========================================================================
  // ENUMERATOR
  // ==========================================================================
  // The enumerator turns the held roads into candidates, one combination per cycle in road
  // order and odometer order, ahead of their stubs. It waits while the candidates are full or
  // its next combination lies past the window. Combinations are numbered in increasing order
  // along the lane, so every later one lies past the window as well.
  logic act_valid_r;
  logic [LANE_BUFFER_W-1:0] act_buffer_r;
  logic [SLOT_W-1:0] act_slot_r;
  logic [COMB_IDX_W-1:0] act_index_r;
  logic [GRANT_W-1:0] act_left_r;  // combinations still to enumerate, this one included
  logic [INDEX_W-1:0] act_event_r;  // running index of this combination
  logic [LAYERS-1:0] act_present_r;
  logic [LAYERS-1:0][RADIX_W-1:0] act_radix_r;
  logic [LAYERS-1:0][POS_W-1:0] act_digit_r;
  logic [BLOCK_W-1:0] act_block_r;

  logic [PTR_W-1:0] next_pointer;
  logic [LANE_BUFFER_W-1:0] next_buffer;
  logic [SLOT_W-1:0] next_slot;
  logic [GRANT_W-1:0] next_combs;
  logic [INDEX_W-1:0] next_first;
  logic [LAYERS-1:0] next_present;
  logic [LAYERS-1:0][RADIX_W-1:0] next_radix;
  logic next_held;
  logic act_aborted;
  logic [GROUP_W-1:0] act_ahead;
  logic act_in_window;
  logic candidate_room;
  logic enumerate;
  logic finish;
  logic load;
  logic skip;
  logic [LAYERS-1:0][POS_W-1:0] advance_digit;
  logic advance_carry;
  logic [LAYERS-1:0] left_mask;
  logic [LAYERS-1:0] comb_present;

  assign next_pointer = act_valid_r ? enum_r + 1'b1 : enum_r;
  assign next_buffer = next_pointer[LANE_BUFFER_W-1:0];
  assign next_slot = road_r[next_buffer].slot;
  assign next_combs = road_r[next_buffer].combs;
  assign next_first = road_r[next_buffer].first;

  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      next_radix[layer]   = row_radix(road_r[next_buffer].row[layer]);
      next_present[layer] = next_radix[layer] != '0;
    end
  end
  assign next_held = next_pointer != tail_r;

  assign act_aborted = i_abort[act_slot_r];
  assign act_ahead = act_event_r[INDEX_W-1:LANE_BITS] - i_group;
  assign act_in_window = act_ahead < GROUP_W'(WINDOW_DEPTH);
  assign enumerate = act_valid_r && !act_aborted && candidate_room && act_in_window;
  assign finish = act_valid_r && (act_aborted || (enumerate && act_left_r == GRANT_W'(1)));
  assign load = (!act_valid_r || finish) && next_held && !i_abort[next_slot];
  assign skip = !act_valid_r && next_held && i_abort[next_slot];
  assign enum_nxt = enum_r + PTR_W'(finish || skip);

  // Odometer with the highest layer fastest. A missing layer has radix one and the left-out
  // layer of a block stays at position zero.
  always_comb begin
    advance_carry = 1'b1;
    advance_digit = act_digit_r;
    for (int layer = LAYERS - 1; layer >= 0; layer--) begin
      if (advance_carry && act_block_r != BLOCK_W'(layer + 1)) begin
        if (RADIX_W'(act_digit_r[layer]) + 1'b1 >= act_radix_r[layer]) begin
          advance_digit[layer] = '0;
        end else begin
          advance_digit[layer] = act_digit_r[layer] + 1'b1;
          advance_carry = 1'b0;
        end
      end
    end
  end

  always_comb begin
    left_mask = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (act_block_r == BLOCK_W'(layer + 1)) begin
        left_mask[layer] = 1'b1;
      end
    end
    comb_present = act_present_r & ~left_mask;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enum_r <= '0;
      act_valid_r <= 1'b0;
    end else begin
      enum_r <= enum_nxt;
      if (load) begin
        act_valid_r <= 1'b1;
      end else if (finish) begin
        act_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      act_buffer_r <= next_buffer;
      act_slot_r   <= next_slot;
      act_index_r  <= '0;
      act_left_r   <= next_combs;
      act_event_r  <= next_first;
      act_digit_r  <= '0;
      act_block_r  <= '0;
      for (int layer = 0; layer < LAYERS; layer++) begin
        act_present_r[layer] <= next_present[layer];
        act_radix_r[layer]   <= next_present[layer] ? next_radix[layer] : RADIX_W'(1);
      end
    end else if (enumerate) begin
      act_index_r <= act_index_r + 1'b1;
      act_left_r  <= act_left_r - 1'b1;
      act_event_r <= act_event_r + 1'b1;
      act_digit_r <= advance_digit;
      if (advance_carry) begin
        act_block_r <= act_block_r + 1'b1;
      end
    end
  end

  // ==========================================================================
  // CANDIDATES
  // ==========================================================================
  // Candidates sit in enumeration order between spot_head_r and spot_tail_r, with holes where
  // one has issued. Each keeps a bit per layer for its stub, set from the written bits when it
  // is enumerated and by the walker's writes after that, so its ready bit is a register.
  lane_candidate_t [LANE_CANDIDATES-1:0] spot_r;
  logic [LANE_CANDIDATES-1:0] spot_valid_r;
  logic [LANE_CANDIDATES-1:0][LAYERS-1:0] spot_have_r;
  logic [SPOT_W-1:0] spot_head_r;
  logic [SPOT_W-1:0] spot_head_nxt;
  logic [SPOT_W-1:0] spot_tail_r;
  logic [LANE_CANDIDATE_W-1:0] spot_tail;
  logic [LANE_CANDIDATES-1:0] spot_ready;
  logic [LANE_CANDIDATES-1:0] spot_kill;
  logic [LAYERS-1:0] enum_have;
  spot_search_t pick;
  spot_search_t oldest;
  logic [LANE_CANDIDATE_W-1:0] head_step;  // wraps within the ring
  logic issue;
  logic [LANE_CANDIDATE_W-1:0] issue_spot;

  assign spot_tail = spot_tail_r[LANE_CANDIDATE_W-1:0];
  assign candidate_room = spot_tail_r - spot_head_r != SPOT_W'(LANE_CANDIDATES);

  // Stubs of the combination being enumerated. A write of this cycle counts, because it
  // reaches the RAM before the earliest read of the candidate.
  assign probe_buffer = act_buffer_r;
  assign probe_pos = act_digit_r;

  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      enum_have[layer] = !comb_present[layer]
          || probe_written[layer]
          || (write[layer] && write_buffer[layer] == act_buffer_r
          && write_pos[layer] == act_digit_r[layer]);
    end
  end

  always_comb begin
    for (int spot = 0; spot < LANE_CANDIDATES; spot++) begin
      spot_kill[spot]  = i_abort[spot_r[spot].slot];
      spot_ready[spot] = spot_valid_r[spot] && spot_have_r[spot] == '1 && !spot_kill[spot];
    end
  end

  // The pick and the head's skip both search from the head, wrapping once
  function automatic spot_search_t first_from_head(input logic [LANE_CANDIDATES-1:0] bits,
                                                   input logic [LANE_CANDIDATE_W-1:0] head);
    spot_search_t upper;
    spot_search_t any;
    upper = '0;
    any   = '0;
    for (int spot = LANE_CANDIDATES - 1; spot >= 0; spot--) begin
      if (bits[spot] && LANE_CANDIDATE_W'(spot) >= head) begin
        upper.found = 1'b1;
        upper.spot  = LANE_CANDIDATE_W'(spot);
      end
      if (bits[spot]) begin
        any.found = 1'b1;
        any.spot  = LANE_CANDIDATE_W'(spot);
      end
    end
    return upper.found ? upper : any;
  endfunction

  // Oldest ready candidate
  assign pick = first_from_head(spot_ready, spot_head_r[LANE_CANDIDATE_W-1:0]);
  assign issue = pick.found;
  assign issue_spot = pick.spot;

  // The head skips to the oldest valid candidate of this cycle's state, so a candidate that
  // issues now is passed a cycle later. This keeps the pick out of the head's path.
  assign oldest = first_from_head(spot_valid_r, spot_head_r[LANE_CANDIDATE_W-1:0]);
  assign head_step = oldest.spot - spot_head_r[LANE_CANDIDATE_W-1:0];
  assign spot_head_nxt = oldest.found ? spot_head_r + SPOT_W'(head_step) : spot_tail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spot_head_r  <= '0;
      spot_tail_r  <= '0;
      spot_valid_r <= '0;
      spot_have_r  <= '0;
    end else begin
      spot_head_r <= spot_head_nxt;
      spot_tail_r <= spot_tail_r + SPOT_W'(enumerate);
      for (int spot = 0; spot < LANE_CANDIDATES; spot++) begin
        if (enumerate && spot_tail == LANE_CANDIDATE_W'(spot)) begin
          spot_valid_r[spot] <= 1'b1;
          spot_have_r[spot]  <= enum_have;
        end else begin
          if (spot_kill[spot] || (issue && issue_spot == LANE_CANDIDATE_W'(spot))) begin
            spot_valid_r[spot] <= 1'b0;
          end
          for (int layer = 0; layer < LAYERS; layer++) begin
            if (write[layer] && write_buffer[layer] == spot_r[spot].buffer
                && write_pos[layer] == spot_r[spot].position[layer]) begin
              spot_have_r[spot][layer] <= 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (enumerate) begin
      spot_r[spot_tail].slot <= act_slot_r;
      spot_r[spot_tail].buffer <= act_buffer_r;
      spot_r[spot_tail].index <= act_index_r;
      spot_r[spot_tail].left_out <= act_block_r != '0;
      spot_r[spot_tail].present <= comb_present;
      spot_r[spot_tail].position <= act_digit_r;
    end
  end

  // ==========================================================================
  // STUB READ
  // ==========================================================================
  // Each layer's buffer RAM has one write port for its walker and one read port for the
  // issued combination, read a cycle after the pick.
  lane_candidate_t read_r;
  buffer_stub_t [LAYERS-1:0] read_stub;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      read_r <= spot_r[issue_spot];
    end
  end

  assign read_buffer_r = read_r.buffer;

  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_buffer
    eam_ram_1r1w #(
        .DEPTH(RAM_DEPTH),
        .WIDTH($bits(buffer_stub_t))
    ) u_ram (
        .i_clk(i_clk),
        .i_re(read_valid_r),
        .i_raddr(RAM_ADDR_W'({read_r.buffer, read_r.position[layer]})),
        .o_rdata(read_stub[layer]),
        .i_we(write[layer]),
        .i_waddr(RAM_ADDR_W'({write_buffer[layer], write_pos[layer]})),
        .i_wdata(write_stub[layer])
    );
  end

  // Road fields and the running index, in the read cycle
  logic store_valid_r;
  logic [INDEX_W-1:0] store_index_r;
  comb_t store_comb_r;
  comb_t store_comb;
  logic [INDEX_W-1:0] read_first;
  logic [ROAD_ID_W-1:0] read_road;

  assign read_first = road_r[read_r.buffer].first;
  assign read_road  = road_r[read_r.buffer].road;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      store_valid_r <= 1'b0;
    end else begin
      store_valid_r <= read_valid_r && !i_abort[read_r.slot];
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_valid_r) begin
      logic [SET_W-1:0] set;
      set = '0;
      for (int layer = LAYERS - 1; layer >= 0; layer--) begin
        if (!read_r.present[layer]) begin
          set = SET_W'(layer + 1);
        end
      end
      store_index_r <= read_first + INDEX_W'(read_r.index);
      store_comb_r <= '0;
      store_comb_r.slot <= read_r.slot;
      store_comb_r.road <= read_road;
      store_comb_r.index <= read_r.index;
      store_comb_r.set <= set;
      store_comb_r.left_out <= read_r.left_out;
      store_comb_r.present <= read_r.present;
    end
  end

  always_comb begin
    store_comb = store_comb_r;
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (store_comb_r.present[layer]) begin
        store_comb.stub[layer]  = read_stub[layer].index;
        store_comb.coord[layer] = read_stub[layer].coord;
      end
    end
  end

  // ==========================================================================
  // WINDOW
  // ==========================================================================
  logic store;
  logic [SLOTS-1:0] window_busy;

  assign store = store_valid_r && !i_abort[store_comb_r.slot];

  eam_comb_window #(
      .LANES(LANES)
  ) u_window (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_write(store),
      .i_write_index(store_index_r),
      .i_write_comb(store_comb),
      .i_abort(i_abort),
      .i_group(i_group),
      .i_read_row(i_read_row),
      .o_row_valid(o_row_valid),
      .o_row_slot(o_row_slot),
      .i_row_take(i_row_take),
      .o_take_comb(o_take_comb),
      .o_busy(window_busy)
  );

  // ==========================================================================
  // STATUS
  // ==========================================================================
  // Pending counts the combinations of held roads not yet read from storage, kept per slot so
  // that an abort clears its slot's count at once. The counts take the abort from a register,
  // like the free, so an aborted road is counted for one cycle more. Busy takes the state of
  // this cycle and the push, a superset of the next state, so it falls a cycle after the last
  // road or combination of the slot has gone.
  logic ready_r;
  logic [SLOTS-1:0][PENDING_W-1:0] slot_pending_r;
  logic [SLOTS-1:0][PENDING_W-1:0] slot_pending_nxt;
  logic [PENDING_W-1:0] pending_kept;  // the counts after the read and the abort
  logic [PENDING_W-1:0] pending_push;
  logic [PENDING_W-1:0] pending_r;
  logic [SLOTS-1:0] busy_r;

  // The push comes late from the deal's choice, so it is added to the total last
  always_comb begin
    pending_kept = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [PENDING_W-1:0] kept;
      kept = slot_pending_r[slot];
      if (read_valid_r && read_r.slot == SLOT_W'(slot)) begin
        kept -= PENDING_W'(1);
      end
      if (pending_abort_r[slot]) begin
        kept = '0;
      end
      slot_pending_nxt[slot] = kept;
      if (i_push && i_road.slot == SLOT_W'(slot) && !pending_abort_r[slot]) begin
        slot_pending_nxt[slot] = kept + PENDING_W'(i_road.combs);
      end
      pending_kept += kept;
    end
    pending_push = i_push && !pending_abort_r[i_road.slot] ? PENDING_W'(i_road.combs) : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
      slot_pending_r <= '0;
      pending_r <= '0;
      busy_r <= '0;
      pending_abort_r <= '0;
    end else begin
      logic [SLOTS-1:0] busy;
      ready_r <= tail_r + PTR_W'(i_push) - free_nxt != PTR_W'(LANE_BUFFERS);
      pending_abort_r <= i_abort;
      slot_pending_r <= slot_pending_nxt;
      pending_r <= pending_kept + pending_push;
      busy = window_busy;
      for (int buffer = 0; buffer < LANE_BUFFERS; buffer++) begin
        if (held[buffer]) begin
          busy[road_r[buffer].slot] = 1'b1;
        end
      end
      if (i_push) begin
        busy[i_road.slot] = 1'b1;
      end
      if (read_valid_r) begin
        busy[read_r.slot] = 1'b1;
      end
      if (store_valid_r) begin
        busy[store_comb_r.slot] = 1'b1;
      end
      busy_r <= busy;
    end
  end

  assign o_ready   = ready_r;
  assign o_pending = pending_r;
  assign o_busy    = busy_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  logic [LANE_BUFFERS-1:0][LAYERS-1:0][FETCH_CAP-1:0] written_r;  // positions filled
  logic [SLOTS-1:0] abort_r;
  logic [SLOTS-1:0] abort_before_r;  // two cycles back, as the pending sum sees it
  logic [PENDING_W:0] pending_model;  // the sum over held buffers that the counts replace
  logic [SLOTS-1:0][PENDING_W:0] slot_pending_model;
  logic [SLOTS-1:0] held_slots;
  logic [LAYERS-1:0][RADIX_W-1:0] push_radix;
  logic [LANE_BUFFERS-1:0][LAYERS-1:0][POS_W:0] fetch_count;
  logic [LANE_BUFFERS-1:0][FETCH_CAP-1:0] read_done_r;  // combinations read, by index
  logic [LANE_BUFFERS-1:0][FETCH_CAP-1:0] enumerated_r;
  logic [LANE_BUFFERS-1:0][FETCH_CAP-1:0] all_combs;
  logic [SPOT_W-1:0] spot_count;
  logic [LANE_CANDIDATES-1:0] spot_inside;
  logic [LAYERS-1:0] read_written;
  logic [GROUP_W-1:0] read_ahead;
  logic [LANE_CANDIDATES-1:0][GROUP_W-1:0] spot_group;
  logic [LANE_CANDIDATES-1:0][LANE_CANDIDATE_W:0] spot_wait_r;  // cycles ready and not issued

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
      abort_r <= '0;
      abort_before_r <= '0;
      read_done_r <= '0;
      enumerated_r <= '0;
      spot_wait_r <= '0;
    end else begin
      abort_r <= i_abort;
      abort_before_r <= abort_r;
      for (int buffer = 0; buffer < LANE_BUFFERS; buffer++) begin
        for (int layer = 0; layer < LAYERS; layer++) begin
          if (i_push && tail_buffer == LANE_BUFFER_W'(buffer)) begin
            written_r[buffer][layer] <= '0;
          end else if (write[layer] && write_buffer[layer] == LANE_BUFFER_W'(buffer)) begin
            written_r[buffer][layer][write_pos[layer]] <= 1'b1;
          end
        end
        if (i_push && tail_buffer == LANE_BUFFER_W'(buffer)) begin
          read_done_r[buffer]  <= '0;
          enumerated_r[buffer] <= '0;
        end else begin
          if (read_valid_r && read_r.buffer == LANE_BUFFER_W'(buffer)) begin
            read_done_r[buffer][read_r.index] <= 1'b1;
          end
          if (enumerate && act_buffer_r == LANE_BUFFER_W'(buffer)) begin
            enumerated_r[buffer][act_index_r] <= 1'b1;
          end
        end
      end
      for (int spot = 0; spot < LANE_CANDIDATES; spot++) begin
        if (spot_ready[spot] && !(issue && issue_spot == LANE_CANDIDATE_W'(spot))) begin
          spot_wait_r[spot] <= spot_wait_r[spot] + 1'b1;
        end else begin
          spot_wait_r[spot] <= '0;
        end
      end
    end
  end

  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      logic [SUM_W-1:0] sum;
      sum = '0;
      for (int list = 0; list < SS_PER_ROW; list++) begin
        sum += SUM_W'(i_road.layer[layer].row[list].count);
      end
      push_radix[layer] = sum > SUM_W'(FETCH_CAP) ? RADIX_W'(FETCH_CAP) : RADIX_W'(sum);
    end
  end

  // A layer fetches min(radix, combs) stubs, the most any granted combination reaches
  always_comb begin
    for (int buffer = 0; buffer < LANE_BUFFERS; buffer++) begin
      all_combs[buffer] = (FETCH_CAP'(1) << road_r[buffer].combs) - 1'b1;
      if (road_r[buffer].combs == GRANT_W'(FETCH_CAP)) begin
        all_combs[buffer] = '1;
      end
      for (int layer = 0; layer < LAYERS; layer++) begin
        if (row_radix(road_r[buffer].row[layer]) < RADIX_W'(road_r[buffer].combs)) begin
          fetch_count[buffer][layer] = (POS_W + 1)'(row_radix(road_r[buffer].row[layer]));
        end else begin
          fetch_count[buffer][layer] = (POS_W + 1)'(road_r[buffer].combs);
        end
      end
    end
  end

  always_comb begin
    pending_model = '0;
    slot_pending_model = '0;
    held_slots = '0;
    for (int buffer = 0; buffer < LANE_BUFFERS; buffer++) begin
      if (held[buffer]) begin
        held_slots[road_r[buffer].slot] = 1'b1;
        if (!abort_before_r[road_r[buffer].slot]) begin
          pending_model += (PENDING_W + 1)'(remaining_r[buffer]);
          slot_pending_model[road_r[buffer].slot] += (PENDING_W + 1)'(remaining_r[buffer]);
        end
      end
    end
    spot_count = spot_tail_r - spot_head_r;
    for (int spot = 0; spot < LANE_CANDIDATES; spot++) begin
      logic [LANE_CANDIDATE_W-1:0] offset;
      offset = LANE_CANDIDATE_W'(spot) - spot_head_r[LANE_CANDIDATE_W-1:0];
      spot_inside[spot] = SPOT_W'(offset) < spot_count;
      spot_group[spot] = GROUP_W'((road_r[spot_r[spot].buffer].first
          + INDEX_W'(spot_r[spot].index)) >> LANE_BITS);
    end
    for (int layer = 0; layer < LAYERS; layer++) begin
      read_written[layer] = !read_r.present[layer]
          || written_r[read_r.buffer][layer][read_r.position[layer]];
    end
    read_ahead = GROUP_W'((read_first + INDEX_W'(read_r.index)) >> LANE_BITS) - i_group;
  end

  // The merge keeps the lane's copy of the group only while busy is asserted
  a_enumerate_busy :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) act_valid_r |-> o_busy[act_slot_r])
  else $error("road of slot %0d enumerated with its busy bit clear", act_slot_r);

  a_push_ready :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_push |-> o_ready)
  else $error("road pushed into a full lane");

  a_push_road :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_push |-> i_road.combs != '0 && i_road.combs <= GRANT_W'(FETCH_CAP))
  else $error("road pushed with %0d combinations", i_road.combs);

  a_buffers_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) tail_r - free_r <= PTR_W'(LANE_BUFFERS) && enum_r - free_r <= tail_r - free_r)
  else $error("road buffers overrun");

  a_act_enumerated :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) act_valid_r |-> act_buffer_r == enum_r[LANE_BUFFER_W-1:0] && enum_r != tail_r)
  else $error("enumerated road outside its buffer");

  // Storage: every issued combination has its stubs in the buffer, in a held buffer
  a_read_stubs :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) read_valid_r |-> read_written == '1 && held[read_r.buffer])
  else $error("combination read before its stubs are in the buffer");

  // Every combination of a road is read once, and all of them before its buffer is freed
  a_read_once :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) read_valid_r |-> !read_done_r[read_r.buffer][read_r.index] &&
      enumerated_r[read_r.buffer][read_r.index])
  else $error("combination %0d of buffer %0d read twice", read_r.index, read_r.buffer);

  a_free_all_read :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) free_nxt != free_r && !i_abort[road_r[free_buffer].slot] |-> read_done_r[free_buffer] ==
      all_combs[free_buffer] && !(read_valid_r && read_r.buffer == free_buffer))
  else $error("buffer freed with combinations not read");

  a_remaining :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) held[free_buffer] && tail_r != free_r |-> 32'(remaining_r[free_buffer]) ==
      32'(road_r[free_buffer].combs) - $countones(
      read_done_r[free_buffer]
  ))
  else $error("remaining count of the oldest buffer off");

  a_issue_not_aborted :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) issue |-> !i_abort[spot_r[issue_spot].slot])
  else $error("combination issued for an aborted event");

  a_store_in_window :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) read_valid_r && !i_abort[read_r.slot] |-> read_ahead < GROUP_W'(WINDOW_DEPTH))
  else $error("combination read for a group outside the window");

  a_busy_covers :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) ((held_slots | window_busy | (read_valid_r ? SLOTS'(1) << read_r.slot : '0) |
       (store_valid_r ? SLOTS'(1) << store_comb_r.slot : '0)) & ~o_busy) == '0)
  else $error("busy misses a road or combination of the lane");

  a_pending :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) (PENDING_W + 1)'(o_pending) == pending_model)
  else $error("pending count %0d, held roads have %0d", o_pending, pending_model);

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_assert_slot
    a_slot_pending :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) (PENDING_W + 1)'(slot_pending_r[slot]) == slot_pending_model[slot])
    else
      $error(
          "slot %0d pending count %0d, its held roads have %0d",
          slot,
          slot_pending_r[slot],
          slot_pending_model[slot]
      );
  end

  a_odometer_in_range :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) act_valid_r |-> act_block_r <= BLOCK_W'(LAYERS))
  else $error("road asked for more combinations than it has");

  // Candidates lie between head and tail, belong to held roads and lie inside the window
  a_spot_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) spot_count <= SPOT_W'(LANE_CANDIDATES) && (spot_valid_r & ~spot_inside) == '0)
  else $error("candidate outside the head and tail");

  // Deadlock freedom. The merge waits for the lowest unsent combination of group i_group. If
  // the enumerator's next combination is of that group, every candidate is older and of the
  // same group, so the candidates cannot be full. A ready candidate of that group issues
  // within the number of candidates ahead of it.
  a_full_not_current :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) act_valid_r && !act_aborted && !candidate_room |-> act_ahead != '0)
  else $error("candidates full with the current group still to enumerate");

  for (genvar spot = 0; spot < LANE_CANDIDATES; spot++) begin : g_assert_spot
    a_spot_held :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) spot_valid_r[spot] |-> held[spot_r[spot].buffer] &&
        spot_r[spot].slot == road_r[spot_r[spot].buffer].slot)
    else $error("candidate %0d of a buffer not held", spot);

    a_spot_window :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) spot_valid_r[spot] &&
        !spot_kill[spot] |-> spot_group[spot] - i_group < GROUP_W'(WINDOW_DEPTH))
    else $error("candidate %0d outside the window", spot);

    a_spot_issues :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) spot_wait_r[spot] <= (LANE_CANDIDATE_W + 1)'(LANE_CANDIDATES))
    else $error("ready candidate %0d passed over for %0d cycles", spot, spot_wait_r[spot]);
  end

  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_assert_layer
    a_digit_in_range :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) act_valid_r |-> RADIX_W'(act_digit_r[layer]) < act_radix_r[layer])
    else $error("layer %0d position past its radix", layer);

    a_write_held :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) write[layer] |-> held[write_buffer[layer]] &&
        !written_r[write_buffer[layer]][layer][write_pos[layer]] &&
        (POS_W + 1)'(write_pos[layer]) < fetch_count[write_buffer[layer]][layer])
    else $error("layer %0d writes a position that expects no stub", layer);

    // The walker's view of the written positions against a bit per position
    a_probe_written :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) act_valid_r && !act_aborted && comb_present[layer] |-> probe_written[layer] ==
        written_r[act_buffer_r][layer][act_digit_r[layer]])
    else
      $error(
          "layer %0d position %0d of buffer %0d seen as written %0b",
          layer,
          act_digit_r[layer],
          act_buffer_r,
          probe_written[layer]
      );

    a_free_filled :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) free_nxt != free_r && !i_abort[road_r[free_buffer].slot] |-> ($countones(
        written_r[free_buffer][layer]
    ) == int'(fetch_count[free_buffer][layer])))
    else $error("layer %0d buffer freed before its stubs are in", layer);

    a_walk_ahead :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) walk_pointer[layer] - free_r <= tail_r - free_r)
    else $error("layer %0d walker behind the oldest buffer", layer);

    // The lane keeps the rows only and takes the radix and presence from their counts
    a_push_radix :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) i_push |-> i_road.layer[layer].present == (push_radix[layer] != '0) &&
        (!i_road.layer[layer].present || i_road.layer[layer].radix == push_radix[layer]))
    else
      $error(
          "layer %0d pushed with radix %0d for lists of %0d stubs",
          layer,
          i_road.layer[layer].radix,
          push_radix[layer]
      );
  end
`endif

endmodule
