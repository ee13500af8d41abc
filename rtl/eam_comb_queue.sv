// Queue of granted roads between the grant stage and the deal.
module eam_comb_queue
  import eam_pkg::*;
  import eam_comb_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic       [ROADS_PER_CYCLE-1:0] i_push,
    input  road_desc_t [ROADS_PER_CYCLE-1:0] i_push_desc,
    output logic       [        QUEUE_W-1:0] o_free,
    output logic       [       DISPATCH-1:0] o_head_valid,
    output road_desc_t [       DISPATCH-1:0] o_head,
    input  logic       [     DISPATCH_W-1:0] i_pop,
    input  logic                             i_skip,
    input  logic       [         SLOT_W-1:0] i_skip_slot
);

  localparam int BANKS = DISPATCH;
  localparam int BANK_W = $clog2(BANKS);
  localparam int BANK_DEPTH = QUEUE_DEPTH / BANKS;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int PTR_W = BANK_ADDR_W + BANK_W;
  localparam int SKID_DEPTH = 16;
  localparam int SKID_W = $clog2(SKID_DEPTH);
  localparam int HEAD_W = $clog2(DISPATCH);

  // Where a slot's end entry stands
  typedef enum logic [1:0] {
    END_NONE,    // not written yet, or already taken by the deal
    END_STORED,  // in the RAM banks
    END_READ     // read out, in the skid or the heads
  } end_place_e;

  // ==========================================================================
  // RAM BANKS
  // ==========================================================================
  // Consecutive entries rotate over the banks, so the pushes or the reads of
  // one cycle always meet different banks
  logic [QUEUE_W-1:0] write_r;
  logic [QUEUE_W-1:0] read_r;
  logic [QUEUE_W-1:0] pop_r;
  logic [QUEUE_W-1:0] stored;
  logic [1:0] push_count;
  logic [DISPATCH_W-1:0] read_count;
  logic [BANKS-1:0] bank_we;
  logic [BANKS-1:0][BANK_ADDR_W-1:0] bank_waddr;
  road_desc_t [BANKS-1:0] bank_wdata;
  logic [BANKS-1:0] bank_re;
  logic [BANKS-1:0][BANK_ADDR_W-1:0] bank_raddr;
  road_desc_t [BANKS-1:0] bank_rdata;

  assign push_count = 2'(i_push[0]) + 2'(i_push[1]);
  assign stored = write_r - read_r;

  // ==========================================================================
  // SKIP OF AN ABORTED EVENT
  // ==========================================================================
  // The deal asks for a skip when its first head is a road of an aborted slot. Entries of one
  // event lie together in front of its end entry, so the read side jumps to that entry if it is
  // still stored, or to the write side if it has not been written. Only the entries left in
  // the skid and the heads go through the deal.
  end_place_e [SLOTS-1:0] end_place_r;
  end_place_e [SLOTS-1:0] end_place_nxt;
  logic [SLOTS-1:0][QUEUE_W-1:0] end_at_r;
  logic skip_r;
  logic [SLOT_W-1:0] skip_slot_r;
  logic [QUEUE_W-1:0] skip_to;
  logic jump;

  always_comb begin
    skip_to = read_r;
    if (end_place_r[skip_slot_r] == END_STORED) begin
      skip_to = end_at_r[skip_slot_r];
    end else if (end_place_r[skip_slot_r] == END_NONE) begin
      skip_to = write_r;
    end
  end

  assign jump = skip_r && skip_to != read_r;

  always_comb begin
    end_place_nxt = end_place_r;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (end_place_r[slot] == END_STORED && end_at_r[slot] - read_r < QUEUE_W'(read_count)) begin
        end_place_nxt[slot] = END_READ;
      end
    end
    for (int k = 0; k < DISPATCH; k++) begin
      if (DISPATCH_W'(k) < i_pop && o_head[k].last) begin
        end_place_nxt[o_head[k].slot] = END_NONE;
      end
    end
    for (int k = 0; k < ROADS_PER_CYCLE; k++) begin
      if (i_push[k] && i_push_desc[k].last) begin
        end_place_nxt[i_push_desc[k].slot] = END_STORED;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_place_r <= {SLOTS{END_NONE}};
      skip_r <= 1'b0;
      skip_slot_r <= '0;
    end else begin
      end_place_r <= end_place_nxt;
      skip_r <= i_skip;
      skip_slot_r <= i_skip_slot;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < ROADS_PER_CYCLE; k++) begin
      if (i_push[k] && i_push_desc[k].last) begin
        end_at_r[i_push_desc[k].slot] <= write_r + QUEUE_W'(k);
      end
    end
  end

  always_comb begin
    bank_we = '0;
    bank_waddr = '0;
    bank_wdata = '0;
    bank_re = '0;
    bank_raddr = '0;
    for (int k = 0; k < ROADS_PER_CYCLE; k++) begin
      logic [PTR_W-1:0] write_ptr;
      write_ptr = write_r[PTR_W-1:0] + PTR_W'(k);
      if (i_push[k]) begin
        bank_we[write_ptr[BANK_W-1:0]] = 1'b1;
        bank_waddr[write_ptr[BANK_W-1:0]] = write_ptr[PTR_W-1:BANK_W];
        bank_wdata[write_ptr[BANK_W-1:0]] = i_push_desc[k];
      end
    end
    for (int k = 0; k < DISPATCH; k++) begin
      logic [PTR_W-1:0] read_ptr;
      read_ptr = read_r[PTR_W-1:0] + PTR_W'(k);
      if (DISPATCH_W'(k) < read_count) begin
        bank_re[read_ptr[BANK_W-1:0]] = 1'b1;
        bank_raddr[read_ptr[BANK_W-1:0]] = read_ptr[PTR_W-1:BANK_W];
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    eam_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(ROAD_DESC_W)
    ) u_bank (
        .i_clk(i_clk),
        .i_re(bank_re[bank]),
        .i_raddr(bank_raddr[bank]),
        .o_rdata(bank_rdata[bank]),
        .i_we(bank_we[bank]),
        .i_waddr(bank_waddr[bank]),
        .i_wdata(bank_wdata[bank])
    );
  end

  // ==========================================================================
  // OUTPUT SKID
  // ==========================================================================
  road_desc_t [SKID_DEPTH-1:0] skid_r;
  logic [SKID_W-1:0] skid_head_r;
  logic [SKID_W:0] skid_count_r;
  logic [DISPATCH_W-1:0] fetched_r;
  logic [BANK_W-1:0] fetched_bank_r;
  logic [SKID_W:0] skid_room;
  logic [DISPATCH_W-1:0] moved;

  assign skid_room = (SKID_W + 1)'(SKID_DEPTH) - skid_count_r - (SKID_W + 1)'(fetched_r);

  // No read in the cycle of a jump
  always_comb begin
    read_count = '0;
    for (int k = 1; k <= DISPATCH; k++) begin
      if (stored >= QUEUE_W'(k) && skid_room >= (SKID_W + 1)'(k) && !jump) begin
        read_count = DISPATCH_W'(k);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r <= '0;
      read_r <= '0;
      pop_r <= '0;
      skid_head_r <= '0;
      skid_count_r <= '0;
      fetched_r <= '0;
      fetched_bank_r <= '0;
    end else begin
      write_r <= write_r + QUEUE_W'(push_count);
      if (jump) begin
        read_r <= skip_to;
        pop_r  <= pop_r + QUEUE_W'(i_pop) + (skip_to - read_r);
      end else begin
        read_r <= read_r + QUEUE_W'(read_count);
        pop_r  <= pop_r + QUEUE_W'(i_pop);
      end
      skid_head_r <= skid_head_r + SKID_W'(moved);
      skid_count_r <= skid_count_r + (SKID_W + 1)'(fetched_r) - (SKID_W + 1)'(moved);
      fetched_r <= read_count;
      fetched_bank_r <= read_r[BANK_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < DISPATCH; k++) begin
      if (DISPATCH_W'(k) < fetched_r) begin
        skid_r[skid_head_r+SKID_W'(skid_count_r)+SKID_W'(k)] <=
            bank_rdata[fetched_bank_r+BANK_W'(k)];
      end
    end
  end

  // ==========================================================================
  // HEAD WINDOW
  // ==========================================================================
  // The heads sit in registers, so the deal starts at flops rather than behind the skid's read
  // mux. The entries that can follow the heads after a pop are lined up from registers, and
  // the pop, which comes late, only picks among them.
  road_desc_t [DISPATCH-1:0] window_r;
  logic [DISPATCH_W-1:0] window_count_r;
  logic [DISPATCH_W-1:0] window_count_nxt;
  logic [DISPATCH_W-1:0] skid_ready;
  road_desc_t [DISPATCH-1:0] skid_head;
  road_desc_t [2*DISPATCH-1:0] candidate;

  assign skid_ready = skid_count_r > (SKID_W + 1)'(DISPATCH) ? DISPATCH_W'(DISPATCH)
      : DISPATCH_W'(skid_count_r);

  always_comb begin
    for (int k = 0; k < DISPATCH; k++) begin
      skid_head[k] = skid_r[skid_head_r+SKID_W'(k)];
    end
    for (int k = 0; k < 2 * DISPATCH; k++) begin
      candidate[k] = window_r[k%DISPATCH];
      if (DISPATCH_W'(k) >= window_count_r || k >= DISPATCH) begin
        candidate[k] = skid_head[HEAD_W'(DISPATCH_W'(k)-window_count_r)];
      end
    end
  end

  always_comb begin
    logic [DISPATCH_W:0] total;
    total = (DISPATCH_W + 1)'(window_count_r) + (DISPATCH_W + 1)'(skid_ready)
        - (DISPATCH_W + 1)'(i_pop);
    window_count_nxt = total > (DISPATCH_W + 1)'(DISPATCH) ? DISPATCH_W'(DISPATCH)
        : DISPATCH_W'(total);
    moved = window_count_nxt - (window_count_r - i_pop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_count_r <= '0;
    end else begin
      window_count_r <= window_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < DISPATCH; k++) begin
      window_r[k] <= candidate[DISPATCH_W'(k)+i_pop];
    end
  end

  always_comb begin
    for (int k = 0; k < DISPATCH; k++) begin
      o_head_valid[k] = window_count_r > DISPATCH_W'(k);
      o_head[k] = window_r[k];
    end
  end

  assign o_free = QUEUE_W'(QUEUE_DEPTH) - (write_r - pop_r);

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) QUEUE_W'(push_count) <= o_free)
  else $error("road queue overflow");

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_pop == '0 || o_head_valid[BANK_W'(i_pop-1'b1)])
  else $error("road queue popped past its head");

  a_push_order :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_push[1] |-> i_push[0])
  else $error("second push without the first");

  a_window_pop :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_pop <= window_count_r)
  else $error("more heads popped than the window holds");

  a_moved_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) (SKID_W + 1)'(moved) <= skid_count_r)
  else $error("window took more entries than the skid holds");

  a_skid_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) skid_count_r + (SKID_W + 1)'(fetched_r) <= (SKID_W + 1)'(SKID_DEPTH))
  else $error("skid buffer overflow");

  // Slot and end flag of every stored entry, written beside the banks
  logic [QUEUE_DEPTH-1:0][SLOT_W-1:0] shadow_slot_r;
  logic [QUEUE_DEPTH-1:0] shadow_last_r;
  logic skipped_other;
  logic skipped_end;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < ROADS_PER_CYCLE; k++) begin
      if (i_push[k]) begin
        shadow_slot_r[PTR_W'(write_r+QUEUE_W'(k))] <= i_push_desc[k].slot;
        shadow_last_r[PTR_W'(write_r+QUEUE_W'(k))] <= i_push_desc[k].last;
      end
    end
  end

  always_comb begin
    skipped_other = 1'b0;
    skipped_end   = 1'b0;
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      if (QUEUE_W'(k) < skip_to - read_r) begin
        skipped_other |= shadow_slot_r[PTR_W'(read_r+QUEUE_W'(k))] != skip_slot_r;
        skipped_end |= shadow_last_r[PTR_W'(read_r+QUEUE_W'(k))];
      end
    end
  end

  a_skip_own_slot :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) jump |-> !skipped_other)
  else $error("skip of slot %0d passed an entry of another slot", skip_slot_r);

  a_skip_keeps_end :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) jump |-> !skipped_end)
  else $error("skip of slot %0d passed an event end", skip_slot_r);

  a_skip_within :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) jump |-> skip_to - read_r <= stored)
  else $error("skip past the write side");

  // The end a skip stops at is the slot's own
  a_skip_to_end :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) jump && end_place_r[skip_slot_r] == END_STORED |-> shadow_last_r[PTR_W'(skip_to)] &&
      shadow_slot_r[PTR_W'(skip_to)] == skip_slot_r)
  else $error("skip of slot %0d stopped off its end entry", skip_slot_r);

  // One end per slot in the queue
  for (genvar k = 0; k < ROADS_PER_CYCLE; k++) begin : g_assert_end
    a_one_end_stored :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) i_push[k] && i_push_desc[k].last |-> end_place_r[i_push_desc[k].slot] == END_NONE)
    else $error("second end of slot %0d written while one is queued", i_push_desc[k].slot);
  end
`endif

endmodule
