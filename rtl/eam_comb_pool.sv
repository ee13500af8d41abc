// Shared road-buffer pool of the combination builder, reserved in road order.
module eam_comb_pool
  import eam_pkg::*;
  import eam_comb_pkg::*;
#(
    parameter int LANES = 4
) (
    input  logic                                                     i_clk,
    input  logic                                                     i_rst_n,
    // Road queue head
    input  logic         [    DISPATCH-1:0]                          i_head_valid,
    input  road_desc_t   [    DISPATCH-1:0]                          i_head,
    output logic         [  DISPATCH_W-1:0]                          o_pop,
    // Lanes
    input  logic         [       LANES-1:0]                          i_lane_ready,
    output logic         [       LANES-1:0]                          o_lane_push,
    output lane_desc_t   [       LANES-1:0]                          o_lane_desc,
    input  pool_write_t  [       LANES-1:0][  LAYERS-1:0]            i_write,
    // Enumerator
    output logic         [      BUFFER_W:0]                          o_tail,
    output logic         [POOL_BUFFERS-1:0]                          o_ready,
    output buffer_info_t [POOL_BUFFERS-1:0]                          o_info,
    input  logic         [ $clog2(LANES):0]                          i_release,
    input  logic         [       LANES-1:0][BUFFER_W-1:0]            i_table_buffer,
    input  logic         [       LANES-1:0][ GRANT_W-2:0]            i_table_index,
    output comb_entry_t  [       LANES-1:0]                          o_table,
    input  logic         [       LANES-1:0][BUFFER_W-1:0]            i_stub_buffer,
    input  logic         [       LANES-1:0][  LAYERS-1:0][POS_W-1:0] i_stub_pos,
    output pool_stub_t   [       LANES-1:0][  LAYERS-1:0]            o_stub
);

  localparam int PTR_W = BUFFER_W + 1;
  localparam int LOAD_W = 8;
  localparam int ENTRY_W = $clog2(DISPATCH);
  localparam int BLOCK_W = 3;
  localparam int RANK_W = $clog2(LANES > DISPATCH ? LANES + 1 : DISPATCH + 1);

  // ==========================================================================
  // RESERVATION AND LANE CHOICE
  // ==========================================================================
  logic [PTR_W-1:0] tail_r;
  logic [PTR_W-1:0] free_r;
  logic [PTR_W-1:0] space;
  logic [LANES-1:0][LAYERS-1:0][LOAD_W-1:0] base_r;
  logic [LANES-1:0][LAYERS-1:0][POS_W:0] added_r;
  logic [LANES-1:0][LAYERS-1:0][LOAD_W-1:0] load;
  logic [LANES-1:0][LAYERS-1:0][POS_W:0] added;
  logic [LANES-1:0][LANES-1:0] before_r;
  logic [LANES-1:0][RANK_W-1:0] ready_rank;
  logic [RANK_W-1:0] ready_count;
  logic [DISPATCH-1:0][RANK_W-1:0] road_rank;
  logic [DISPATCH-1:0][LANES-1:0] pick;
  logic [DISPATCH-1:0] take;
  logic [DISPATCH-1:0][LAYERS-1:0][POS_W:0] fetch;

  assign space = PTR_W'(POOL_BUFFERS) - (tail_r - free_r);

  always_comb begin
    for (int k = 0; k < DISPATCH; k++) begin
      for (int layer = 0; layer < LAYERS; layer++) begin
        logic [RADIX_W-1:0] radix;
        radix = i_head[k].layer[layer].radix;
        if (!i_head[k].has_road || !i_head[k].layer[layer].present) begin
          fetch[k][layer] = '0;
        end else if (SUM_W'(radix) < SUM_W'(i_head[k].combs)) begin
          fetch[k][layer] = radix[POS_W:0];
        end else begin
          fetch[k][layer] = i_head[k].combs[POS_W:0];
        end
      end
    end
  end

  // Lanes are ranked by the stubs their busiest layer still has to fetch,
  // because one read port per layer limits a lane. The rank order is
  // registered and lags the loads by one cycle, to keep the picks of one cycle
  // free of each other. Every layer of one lane is compared with every layer of
  // the other, to avoid a chain through the maximum of each lane.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int layer = 0; layer < LAYERS; layer++) begin
        load[lane][layer] = base_r[lane][layer] + LOAD_W'(added_r[lane][layer]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int other = 0; other < LANES; other++) begin
          before_r[other][lane] <= other < lane;
        end
      end
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int other = 0; other < LANES; other++) begin
          logic covered;
          covered = 1'b1;
          for (int layer = 0; layer < LAYERS; layer++) begin
            logic below;
            below = 1'b0;
            for (int match = 0; match < LAYERS; match++) begin
              if (other < lane ? load[other][layer] <= load[lane][match]
                  : load[other][layer] < load[lane][match]) begin
                below = 1'b1;
              end
            end
            covered = covered && below;
          end
          before_r[other][lane] <= covered;
        end
      end
    end
  end

  // Rank among the ready lanes
  always_comb begin
    ready_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      ready_count += RANK_W'(i_lane_ready[lane]);
      ready_rank[lane] = '0;
      for (int other = 0; other < LANES; other++) begin
        ready_rank[lane] += RANK_W'(i_lane_ready[other] && before_r[other][lane]);
      end
    end
  end

  // The k-th road of the heads goes to the ready lane of rank k
  always_comb begin
    road_rank = '0;
    for (int k = 1; k < DISPATCH; k++) begin
      road_rank[k] = road_rank[k-1] + RANK_W'(i_head[k-1].has_road);
    end
  end

  always_comb begin
    pick = '0;
    for (int k = 0; k < DISPATCH; k++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (i_lane_ready[lane] && ready_rank[lane] == road_rank[k]) begin
          pick[k][lane] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    logic ahead;
    ahead = 1'b1;
    for (int k = 0; k < DISPATCH; k++) begin
      ahead = ahead && i_head_valid[k] && space > PTR_W'(k)
          && (!i_head[k].has_road || road_rank[k] < ready_count);
      take[k] = ahead;
    end
  end

  always_comb begin
    o_pop = '0;
    for (int k = 0; k < DISPATCH; k++) begin
      o_pop += DISPATCH_W'(take[k]);
    end
  end

  always_comb begin
    o_lane_push = '0;
    o_lane_desc = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int k = 0; k < DISPATCH; k++) begin
        if (take[k] && i_head[k].has_road && pick[k][lane]) begin
          o_lane_push[lane] = 1'b1;
          o_lane_desc[lane].buffer = BUFFER_W'(tail_r + PTR_W'(k));
          o_lane_desc[lane].slot = i_head[k].slot;
          o_lane_desc[lane].combs = i_head[k].combs;
          for (int layer = 0; layer < LAYERS; layer++) begin
            o_lane_desc[lane].row[layer] = i_head[k].layer[layer].row;
          end
        end
      end
    end
  end

  // At most one road goes to a lane per cycle
  always_comb begin
    added = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int k = 0; k < DISPATCH; k++) begin
        if (take[k] && i_head[k].has_road && pick[k][lane]) begin
          added[lane] |= fetch[k];
        end
      end
    end
  end

  // The stubs of the roads just handed out are added a cycle later, to keep
  // the adder out of the path from the queue head. The ranks see their sum.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r  <= '0;
      free_r  <= '0;
      base_r  <= '0;
      added_r <= '0;
    end else begin
      tail_r  <= tail_r + PTR_W'(o_pop);
      free_r  <= free_r + PTR_W'(i_release);
      added_r <= added;
      for (int lane = 0; lane < LANES; lane++) begin
        for (int layer = 0; layer < LAYERS; layer++) begin
          base_r[lane][layer] <= load[lane][layer] - LOAD_W'(i_write[lane][layer].valid);
        end
      end
    end
  end

  assign o_tail = tail_r;

  // ==========================================================================
  // BUFFER STATE
  // ==========================================================================
  buffer_info_t [POOL_BUFFERS-1:0] info_r;
  logic [POOL_BUFFERS-1:0][LAYERS-1:0][POS_W:0] remaining_r;
  logic [POOL_BUFFERS-1:0][GRANT_W-1:0] generated_r;
  logic [POOL_BUFFERS-1:0][LAYERS-1:0][RADIX_W-1:0] radix_r;
  logic [POOL_BUFFERS-1:0][LAYERS-1:0][POS_W-1:0] digit_r;
  logic [POOL_BUFFERS-1:0][BLOCK_W-1:0] block_r;
  comb_entry_t [POOL_BUFFERS-1:0][FETCH_CAP-1:0] table_r;
  pool_stub_t [POOL_BUFFERS-1:0][LAYERS-1:0][FETCH_CAP-1:0] stub_r;
  logic [POOL_BUFFERS-1:0] reserve;
  logic [POOL_BUFFERS-1:0][ENTRY_W-1:0] reserve_entry;

  always_comb begin
    reserve = '0;
    reserve_entry = '0;
    for (int k = 0; k < DISPATCH; k++) begin
      if (take[k]) begin
        reserve[BUFFER_W'(tail_r+PTR_W'(k))] = 1'b1;
        reserve_entry[BUFFER_W'(tail_r+PTR_W'(k))] = ENTRY_W'(k);
      end
    end
  end

  // Control state of every buffer, reset so that an idle buffer reads as done
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      info_r <= '0;
      remaining_r <= '0;
      generated_r <= '0;
    end else begin
      for (int buffer = 0; buffer < POOL_BUFFERS; buffer++) begin
        if (reserve[buffer]) begin
          road_desc_t head;
          head = i_head[reserve_entry[buffer]];
          info_r[buffer].has_road <= head.has_road;
          info_r[buffer].last <= head.last;
          info_r[buffer].slot <= head.slot;
          info_r[buffer].road <= head.road;
          info_r[buffer].combs <= head.combs;
          info_r[buffer].road_comb_cap <= head.road_comb_cap;
          info_r[buffer].comb_cap <= head.comb_cap;
          for (int layer = 0; layer < LAYERS; layer++) begin
            info_r[buffer].present[layer] <= head.layer[layer].present;
          end
          remaining_r[buffer] <= fetch[reserve_entry[buffer]];
          generated_r[buffer] <= '0;
        end else begin
          for (int layer = 0; layer < LAYERS; layer++) begin
            logic written;
            written = 1'b0;
            for (int lane = 0; lane < LANES; lane++) begin
              if (i_write[lane][layer].valid
                  && i_write[lane][layer].buffer == BUFFER_W'(buffer)) begin
                written = 1'b1;
              end
            end
            if (written) begin
              remaining_r[buffer][layer] <= remaining_r[buffer][layer] - 1'b1;
            end
          end
          if (generated_r[buffer] != info_r[buffer].combs) begin
            generated_r[buffer] <= generated_r[buffer] + 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // COMBINATION TABLES
  // ==========================================================================
  // Every buffer writes one table entry per cycle with an odometer whose
  // highest layer turns fastest. A missing or left-out layer has radix one.
  always_ff @(posedge i_clk) begin
    for (int buffer = 0; buffer < POOL_BUFFERS; buffer++) begin
      if (reserve[buffer]) begin
        layer_desc_t [LAYERS-1:0] layers;
        layers = i_head[reserve_entry[buffer]].layer;
        for (int layer = 0; layer < LAYERS; layer++) begin
          radix_r[buffer][layer] <= layers[layer].present ? layers[layer].radix : RADIX_W'(1);
        end
        digit_r[buffer] <= '0;
        block_r[buffer] <= '0;
      end else if (generated_r[buffer] != info_r[buffer].combs) begin
        logic carry;
        logic [LAYERS-1:0][POS_W-1:0] digit;
        table_r[buffer][generated_r[buffer][GRANT_W-2:0]].left_out <= block_r[buffer] != '0;
        table_r[buffer][generated_r[buffer][GRANT_W-2:0]].left_layer <= block_r[buffer] - 1'b1;
        table_r[buffer][generated_r[buffer][GRANT_W-2:0]].pos <= digit_r[buffer];
        carry = 1'b1;
        digit = digit_r[buffer];
        for (int layer = LAYERS - 1; layer >= 0; layer--) begin
          logic skip;
          skip = block_r[buffer] == BLOCK_W'(layer + 1);
          if (carry && !skip) begin
            if (RADIX_W'(digit[layer]) + 1'b1 >= radix_r[buffer][layer]) begin
              digit[layer] = '0;
            end else begin
              digit[layer] = digit[layer] + 1'b1;
              carry = 1'b0;
            end
          end
        end
        digit_r[buffer] <= digit;
        if (carry) begin
          block_r[buffer] <= block_r[buffer] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // STUBS
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int layer = 0; layer < LAYERS; layer++) begin
        if (i_write[lane][layer].valid) begin
          stub_r[i_write[lane][layer].buffer][layer][i_write[lane][layer].pos] <=
              i_write[lane][layer].stub;
        end
      end
    end
  end

  // ==========================================================================
  // ENUMERATOR READS
  // ==========================================================================
  always_comb begin
    for (int buffer = 0; buffer < POOL_BUFFERS; buffer++) begin
      o_ready[buffer] = generated_r[buffer] == info_r[buffer].combs && remaining_r[buffer] == '0;
    end
  end

  assign o_info = info_r;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_table[lane] = table_r[i_table_buffer[lane]][i_table_index[lane]];
      for (int layer = 0; layer < LAYERS; layer++) begin
        o_stub[lane][layer] = stub_r[i_stub_buffer[lane]][layer][i_stub_pos[lane][layer]];
      end
    end
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_pool_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_r - free_r <= PTR_W'(POOL_BUFFERS))
  else $error("road-buffer pool overrun");

  a_release_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) PTR_W'(i_release) <= tail_r - free_r)
  else $error("released more buffers than reserved");

  for (genvar k = 1; k < DISPATCH; k++) begin : g_assert_take
    a_take_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) take[k] |-> take[k-1])
    else $error("road %0d taken before the one ahead of it", k);
  end

  for (genvar k = 0; k < DISPATCH; k++) begin : g_assert_pick
    a_pick_one_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pick[k]))
    else $error("road %0d picks more than one lane", k);

    a_pick_road_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        take[k] && i_head[k].has_road |-> pick[k] != '0)
    else $error("road %0d taken with no lane", k);
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_assert_lane
    a_rank_self :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !before_r[lane][lane])
    else $error("lane %0d ranked before itself", lane);

    for (genvar other = lane + 1; other < LANES; other++) begin : g_other
      a_rank_order :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          before_r[lane][other] != before_r[other][lane])
      else $error("lanes %0d and %0d not in one rank order", lane, other);
    end

    a_lane_push_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_lane_push[lane] |-> i_lane_ready[lane])
    else $error("push to lane %0d while full", lane);

    for (genvar layer = 0; layer < LAYERS; layer++) begin : g_layer
      a_write_reserved :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_write[lane][layer].valid
          |-> remaining_r[i_write[lane][layer].buffer][layer] != '0
          && {1'b0, i_write[lane][layer].buffer - free_r[BUFFER_W-1:0]}
          < tail_r - free_r)
      else $error("stub written to a buffer that expects none");
    end
  end
`endif

endmodule
