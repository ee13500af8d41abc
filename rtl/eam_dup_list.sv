// Double-buffered keep list of duplicate removal, with append order and drain.
module eam_dup_list
  import eam_pkg::*;
  import eam_dup_pkg::*;
#(
    parameter int LANES   = 4,
    parameter int ENTRIES = TRACK_CAP + 2 * LANES
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic        [  LANES-1:0]              i_write,
    input  cand_t       [  LANES-1:0]              i_cand,
    input  logic        [  LANES-1:0]              i_keep,
    input  logic        [ENTRIES-1:0]              i_removed,
    input  logic                                   i_close,
    input  logic        [ SLOT_W-1:0]              i_close_slot,
    input  logic        [  SLOTS-1:0]              i_skip,
    input  logic                                   i_discard_valid,
    input  logic        [ SLOT_W-1:0]              i_discard_slot,
    output cand_t       [ENTRIES-1:0]              o_fill_entry,
    output logic        [ENTRIES-1:0]              o_fill_valid,
    output logic        [  LANES-1:0][ENTRIES-1:0] o_free,
    output logic                                   o_drain_busy,
    output track_beat_t                            o_track,
    input  logic                                   i_track_ready
);

  localparam int BANKS = 2;

  // ==========================================================================
  // BANKS
  // ==========================================================================
  // Entries are flops: every entry is compared with four tracks per cycle and
  // up to four entries are written per cycle.
  cand_t [BANKS-1:0][ENTRIES-1:0] entry_r;
  logic [ENTRIES-1:0] fill_valid_r;  // valid bits of the bank that fill_r selects
  logic [ENTRIES-1:0] fill_valid_nxt;
  logic [ENTRIES-1:0] drain_valid_r;
  logic [ENTRIES-1:0] drain_valid_nxt;
  logic [BANKS-1:0][ENTRIES-1:0][ENTRIES-1:0] older_r;  // [b][i][j]: j was appended before i
  logic fill_r;  // bank that the current event fills
  logic drain_busy_r;
  logic [SLOT_W-1:0] drain_slot_r;

  assign o_fill_valid = fill_valid_r;
  assign o_drain_busy = drain_busy_r;

  assign o_fill_entry = entry_r[fill_r];

  // ==========================================================================
  // PREALLOCATION
  // ==========================================================================
  // Next cycle's entries avoid this cycle's, because those may be kept now.
  // Lane n takes the free entry that has n free entries below it. A parallel
  // prefix of counts saturated at LANES finds the entries of all lanes at once.
  logic [LANES-1:0][ENTRIES-1:0] free_r;
  logic [LANES-1:0][ENTRIES-1:0] free_nxt;
  logic [ENTRIES-1:0] free_mask;
  logic [ENTRIES-1:0][LANES-1:0] free_count;  // [k][n]: more than n free entries up to k
  logic [ENTRIES-1:0] written;
  logic [ENTRIES-1:0] appended;

  // Thermometer sum saturated at LANES
  function automatic logic [LANES-1:0] count_add(input logic [LANES-1:0] low,
                                                 input logic [LANES-1:0] high);
    logic [LANES-1:0] sum = low | high;
    for (int n = 1; n < LANES; n++) begin
      for (int m = 0; m < n; m++) begin
        sum[n] = sum[n] | (low[m] & high[n-1-m]);
      end
    end
    return sum;
  endfunction

  // Each step runs from the top entry down, so that an entry adds the count
  // below it before that count is updated in the same step.
  function automatic logic [ENTRIES-1:0][LANES-1:0] prefix_count(input logic [ENTRIES-1:0] mask);
    logic [ENTRIES-1:0][LANES-1:0] count;
    for (int k = 0; k < ENTRIES; k++) begin
      count[k] = LANES'(mask[k]);
    end
    for (int span = 1; span < ENTRIES; span = span * 2) begin
      for (int k = ENTRIES - 1; k >= span; k--) begin
        count[k] = count_add(count[k-span], count[k]);
      end
    end
    return count;
  endfunction

  always_comb begin
    free_mask = ~fill_valid_r;
    for (int n = 0; n < LANES; n++) begin
      free_mask = free_mask & ~free_r[n];
    end
  end

  assign free_count = prefix_count(free_mask);

  always_comb begin
    for (int n = 0; n < LANES; n++) begin
      free_nxt[n][0] = free_count[0][n];
      for (int k = 1; k < ENTRIES; k++) begin
        free_nxt[n][k] = free_count[k][n] && !free_count[k-1][n];
      end
    end
  end

  assign o_free = free_r;

  always_comb begin
    written  = '0;
    appended = '0;
    for (int n = 0; n < LANES; n++) begin
      if (i_write[n]) begin
        written = written | free_r[n];
      end
      if (i_keep[n]) begin
        appended = appended | free_r[n];
      end
    end
  end

  // ==========================================================================
  // UPDATE
  // ==========================================================================
  logic [ENTRIES-1:0] drain_head;
  logic drain_take;
  logic drain_end;
  logic drain_discard;

  // The valid bits are held by role rather than by bank and swap at the close,
  // so that the cap decision starts at a register and not at the bank select.
  assign fill_valid_nxt  = (fill_valid_r & ~i_removed) | appended;
  assign drain_valid_nxt = drain_discard ? '0 : drain_valid_r & ~(drain_take ? drain_head : '0);

  // out discards the rest of an event that it cut at its due cycle
  assign drain_discard   = i_discard_valid && drain_busy_r && i_discard_slot == drain_slot_r;

  // A close keeps and removes nothing, so the drain role takes the fill bits as
  // registered. The keep decision then drives only the fill bits, which halves
  // its fanout on dup's critical path.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_valid_r <= '0;
      drain_valid_r <= '0;
      free_r <= '0;
      fill_r <= 1'b0;
      drain_busy_r <= 1'b0;
      drain_slot_r <= '0;
    end else begin
      fill_valid_r <= i_close ? drain_valid_nxt : fill_valid_nxt;
      drain_valid_r <= i_close ? fill_valid_r : drain_valid_nxt;
      free_r <= free_nxt;
      if (i_close) begin
        fill_r <= !fill_r;
        drain_busy_r <= 1'b1;
        drain_slot_r <= i_close_slot;
      end else if (drain_end) begin
        drain_busy_r <= 1'b0;
      end
    end
  end

  // Every track of the group is written to its preallocated entry whether it
  // is kept or not, so that no write enable waits for the decision. An entry
  // that was not kept stays invalid. A written entry becomes younger than
  // every entry in the list and every track written before it in this cycle.
  logic [LANES-1:0][ENTRIES-1:0] written_before;  // entries written for earlier lanes
  cand_t [ENTRIES-1:0] write_cand;
  logic [ENTRIES-1:0][ENTRIES-1:0] write_older;

  always_comb begin
    written_before = '0;
    for (int n = 1; n < LANES; n++) begin
      written_before[n] = written_before[n-1] | (i_write[n-1] ? free_r[n-1] : '0);
    end
    for (int k = 0; k < ENTRIES; k++) begin
      write_cand[k]  = '0;
      write_older[k] = fill_valid_r;
      for (int n = 0; n < LANES; n++) begin
        if (i_write[n] && free_r[n][k]) begin
          write_cand[k]  = write_cand[k] | i_cand[n];
          write_older[k] = write_older[k] | written_before[n];
        end
      end
    end
  end

  // Each row is written by its own enable, because writes through the bank
  // index made synthesis spend most of its run on this array.
  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int k = 0; k < ENTRIES; k++) begin
        if (1'(bank) == fill_r && written[k]) begin
          entry_r[bank][k] <= write_cand[k];
          older_r[bank][k] <= write_older[k];
        end else if (1'(bank) == fill_r) begin
          older_r[bank][k] <= older_r[bank][k] & ~written;
        end
      end
    end
  end

  // ==========================================================================
  // DRAIN
  // ==========================================================================
  track_beat_t out_r;
  cand_t head_entry;
  logic out_free;

  assign out_free = !(out_r.valid || out_r.last) || i_track_ready;

  always_comb begin
    head_entry = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      drain_head[i] = drain_valid_r[i] && (older_r[!fill_r][i] & drain_valid_r) == '0;
      if (drain_head[i]) begin
        head_entry = head_entry | entry_r[!fill_r][i];
      end
    end
  end

  // The end of an event closed at its deadline waits for the event's marker,
  // so that its slot is released only once comb and the fitters are done with it
  assign drain_take = drain_busy_r && out_free && drain_valid_r != '0;
  assign drain_end  = drain_busy_r && out_free && drain_valid_r == '0 && !i_skip[drain_slot_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r.valid <= 1'b0;
      out_r.last  <= 1'b0;
    end else if (out_free) begin
      out_r.valid <= drain_take;
      out_r.last  <= drain_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (drain_take || drain_end) begin
      out_r.track.slot <= drain_slot_r;
      out_r.track.road <= head_entry.road;
      out_r.track.index <= head_entry.index;
      out_r.track.set <= head_entry.set;
      out_r.track.left_out <= head_entry.left_out;
      out_r.track.present <= head_entry.stubs.present;
      out_r.track.stub <= head_entry.stubs.stub;
      out_r.track.param <= head_entry.param;
      out_r.track.chi2 <= head_entry.chi2;
      out_r.track.five_param <= head_entry.five_param;
      out_r.track.param4 <= head_entry.param4;
      out_r.track.pass <= 1'b1;
    end
  end

  assign o_track = out_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  a_list_cap :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) 32'($countones(
      fill_valid_r
  )) <= TRACK_CAP)
  else $error("keep list holds more than %0d tracks", TRACK_CAP);

  a_free_entries :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (written & fill_valid_r) == '0)
  else $error("track written over a kept entry");

  a_keep_written :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) (i_keep & ~i_write) == '0)
  else $error("track kept without its entry written");

  a_removed_kept :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) (i_removed & ~fill_valid_r) == '0)
  else $error("removal of an entry that is not kept");

  a_close_quiet :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_close |-> i_keep == '0 && i_removed == '0)
  else $error("event closed in a cycle that keeps or removes tracks");

  a_close_drained :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_close |-> !drain_busy_r)
  else $error("event closed while the other bank drains");

  for (genvar n = 0; n < LANES; n++) begin : g_free_check
    a_free_one_hot :
    assert property (@(posedge i_clk) disable iff (!$sampled(
        i_rst_n
    )) i_write[n] |-> $onehot(
        free_r[n]
    ))
    else $error("no free entry preallocated for position %0d", n);
  end

  a_drain_one_head :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) drain_busy_r && drain_valid_r != '0 |-> $onehot(
      drain_head
  ))
  else $error("age order of the drained list is broken");

  a_out_held :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) (o_track.valid || o_track.last) && !i_track_ready |=> $stable(
      o_track
  ))
  else $error("kept track changed while not taken");
`endif

endmodule
