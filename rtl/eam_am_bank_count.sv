// Per-pattern usage counts of a bank, updated by a scan of each copy's flags.
module eam_am_bank_count #(
    parameter int PATTERNS = 1024,
    parameter int COUNT_W  = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,

    // Flag buffer
    input logic [PATTERNS-1:0] i_flags,
    input logic i_copy_next,  // the copy follows in the next cycle
    input logic i_copy,  // the flags load at the end of this cycle
    input logic i_copy_freeze,
    input logic i_copy_clear,
    input logic i_copy_enable,  // the bank is in the event's bank mask
    input logic i_flag_full,
    input logic i_release,

    // Usage counts
    input logic i_count_sweep,
    output logic o_sweep_busy,
    output logic o_copy_hold,
    input logic i_count_read,
    input logic [$clog2(PATTERNS)-1:0] i_count_addr,
    output logic o_count_valid,
    output logic [COUNT_W-1:0] o_count_data,
    output logic o_not_scanned
);

  localparam int ROW_COUNTS = 8;  // counts per RAM row
  localparam int LANE_W = $clog2(ROW_COUNTS);
  localparam int ROWS = PATTERNS / ROW_COUNTS;
  localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam int INDEX_W = $clog2(PATTERNS);
  localparam int LAST_ROW = ROWS - 1;

  // Worst case: the request meets the first read of a scan, then waits for its last write
  localparam int READ_BOUND = ROWS + 4;

  typedef logic [ROW_COUNTS-1:0][COUNT_W-1:0] count_row_t;

  typedef enum logic [1:0] {
    SWEEP_IDLE,
    SWEEP_WAIT,
    SWEEP_RUN
  } sweep_state_e;

  // Count after an event: saturating add of its flag, or the flag alone with the clear
  function automatic logic [COUNT_W-1:0] counted(input logic [COUNT_W-1:0] count, input logic flag,
                                                 input logic clear);
    if (clear) return COUNT_W'(flag);
    if (count == '1) return count;
    return count + COUNT_W'(flag);
  endfunction

  // ==========================================================================
  // SCAN AND SWEEP
  // ==========================================================================
  logic [PATTERNS-1:0] scan_flags_r;  // flags of the scan under way
  logic [ROWS-1:0][ROW_COUNTS-1:0] flag_rows;
  logic scan_due_r;  // the flag buffer holds an event that its scan has not taken
  logic scan_due_nxt;
  logic due_clear_r;  // clear for the next scan, also one carried from a skipped event
  logic due_clear_nxt;
  logic scan_take;
  logic skip;
  logic scan_r;  // reads one row of flags and counts
  logic scan_nxt;
  logic scan_clear_r;
  logic due_enable_r;  // the bank is in the mask of the event due
  logic scan_enable_r;
  logic scan_ram;  // the scan under way reads and writes the count RAM
  logic scan_gate_enable;
  logic scan_clk;
  logic [PATTERNS-1:0] scan_flags_nxt;
  logic [ROW_W-1:0] row_r;  // scan read or sweep write
  logic [ROW_W-1:0] row_nxt;
  logic write_r;  // scan write of the row read last
  logic write_nxt;
  logic [ROW_W-1:0] write_row_r;
  logic [ROW_COUNTS-1:0] write_flags_r;
  sweep_state_e sweep_r;
  sweep_state_e sweep_nxt;
  logic sweep_start;
  logic sweep_busy_r;
  logic copy_hold_r;
  logic copy_hold_nxt;
  logic not_scanned_r;
  logic skip_frozen_r;  // second pulse of a skip beside a frozen copy
  logic read_pending_r;
  logic read_issue;

  assign flag_rows = scan_flags_r;

  // A due scan takes the flags in the first cycle in which the scan before it neither reads nor
  // writes. Reads must not move the take, because the take decides which events are skipped and
  // every bank must skip the same ones, so a pending read issues beside the take instead.
  assign scan_take = scan_due_r && !scan_r && !write_r && sweep_r == SWEEP_IDLE;

  // A copy never waits for a scan. When it finds the event before it still due behind a busy scan,
  // that event is skipped in every bank. A take in the copy cycle still reads the old flags, so
  // the take wins and nothing is skipped.
  assign skip = i_copy && scan_due_r && !scan_take;

  assign copy_hold_nxt = i_copy || (i_flag_full && !i_release) || sweep_nxt != SWEEP_IDLE;

  // The sweep waits only for a copy in flight. It drops a due scan and stops the scan under way
  // with its pending row write, because the counts are zero after the sweep anyway.
  assign sweep_start = sweep_r == SWEEP_WAIT && !i_copy_next && !i_copy;

  always_comb begin
    scan_due_nxt = scan_due_r;
    scan_nxt = scan_r;
    write_nxt = scan_r;
    sweep_nxt = sweep_r;
    row_nxt = row_r;
    due_clear_nxt = due_clear_r;

    if (scan_r || sweep_r == SWEEP_RUN) begin
      row_nxt = row_r + ROW_W'(1);
    end
    if (scan_r && row_r == ROW_W'(LAST_ROW)) begin
      scan_nxt = 1'b0;
    end
    if (scan_take) begin
      scan_due_nxt = 1'b0;
      due_clear_nxt = 1'b0;
      scan_nxt = 1'b1;
      row_nxt = '0;
    end
    if (i_copy) begin
      scan_due_nxt = !i_copy_freeze;
    end
    if (i_copy && !i_copy_freeze && i_copy_clear) begin
      due_clear_nxt = 1'b1;
    end

    unique case (sweep_r)
      SWEEP_IDLE: begin
        if (i_count_sweep) begin
          sweep_nxt = SWEEP_WAIT;
        end
      end
      SWEEP_WAIT: begin
        if (sweep_start) begin
          sweep_nxt = SWEEP_RUN;
          row_nxt = '0;
          scan_due_nxt = 1'b0;
          due_clear_nxt = 1'b0;
          scan_nxt = 1'b0;
          write_nxt = 1'b0;
        end
      end
      SWEEP_RUN: begin
        if (row_r == ROW_W'(LAST_ROW)) begin
          sweep_nxt = SWEEP_IDLE;
        end
      end
      default: sweep_nxt = SWEEP_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_due_r    <= 1'b0;
      due_clear_r   <= 1'b0;
      scan_r        <= 1'b0;
      write_r       <= 1'b0;
      sweep_r       <= SWEEP_WAIT;
      sweep_busy_r  <= 1'b1;
      copy_hold_r   <= 1'b1;
      not_scanned_r <= 1'b0;
      skip_frozen_r <= 1'b0;
      row_r         <= '0;
    end else begin
      scan_due_r    <= scan_due_nxt;
      due_clear_r   <= due_clear_nxt;
      scan_r        <= scan_nxt;
      write_r       <= write_nxt;
      sweep_r       <= sweep_nxt;
      sweep_busy_r  <= sweep_nxt != SWEEP_IDLE;
      copy_hold_r   <= copy_hold_nxt;
      not_scanned_r <= (i_copy && i_copy_freeze) || skip || skip_frozen_r;
      skip_frozen_r <= skip && i_copy_freeze;
      row_r         <= row_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_copy && !i_copy_freeze) begin
      due_enable_r <= i_copy_enable;
    end
    if (scan_take) begin
      scan_clear_r  <= due_clear_r;
      scan_enable_r <= due_enable_r;
    end

    write_row_r   <= row_r;
    write_flags_r <= flag_rows[row_r];
  end

  // Every bank takes every scanned event, whatever the mask, so that a bank outside it never
  // scans flags left from an earlier event
  assign scan_gate_enable = scan_take || !i_rst_n;
  assign scan_flags_nxt   = scan_take ? i_flags : scan_flags_r;

  eam_clock_gate u_gate_scan (
      .i_clk   (i_clk),
      .i_enable(scan_gate_enable),
      .i_test  (i_test_mode),
      .o_clk   (scan_clk)
  );

  always_ff @(posedge scan_clk) begin
    scan_flags_r <= scan_flags_nxt;
  end

  // ==========================================================================
  // READBACK
  // ==========================================================================
  logic [ROW_W-1:0] read_row_r;
  logic [LANE_W-1:0] read_lane_r;
  logic read_zero;
  logic read_due_r;
  logic read_flag_r;  // flag of the due scan, added to the count read
  logic read_clear_r;
  logic [COUNT_W-1:0] read_count;
  logic count_valid_r;
  logic [COUNT_W-1:0] count_data_r;
  count_row_t ram_rdata;

  // A read waits for the scan's last write, so that it returns the count after the update. It can
  // issue in the cycle a scan takes its flags, and then adds that scan's flag from the flag buffer,
  // which still holds it, because the trailer of the event can already have left. While a sweep is
  // due or runs, the count after it is zero and no read is needed.
  assign read_issue = read_pending_r && !scan_r && !write_r && !sweep_busy_r;
  assign read_zero  = read_pending_r && sweep_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pending_r <= 1'b0;
      read_due_r     <= 1'b0;
      count_valid_r  <= 1'b0;
    end else begin
      read_pending_r <= i_count_read || (read_pending_r && !read_issue && !read_zero);
      read_due_r     <= read_issue;
      count_valid_r  <= read_due_r || read_zero;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_count_read) begin
      read_row_r  <= i_count_addr[INDEX_W-1:LANE_W];
      read_lane_r <= i_count_addr[LANE_W-1:0];
    end
    if (read_issue) begin
      read_flag_r  <= scan_due_r && i_flags[{read_row_r, read_lane_r}];
      read_clear_r <= scan_due_r && due_clear_r;
    end
    count_data_r <= read_due_r ? read_count : '0;
  end

  assign read_count = counted(ram_rdata[read_lane_r], read_flag_r, read_clear_r);

  // ==========================================================================
  // COUNT RAM
  // ==========================================================================
  logic ram_re;
  logic [ROW_W-1:0] ram_raddr;
  logic ram_we;
  logic [ROW_W-1:0] ram_waddr;
  count_row_t ram_wdata;

  // A scan of an event outside the bank's mask has no flags, so it leaves the RAM alone unless
  // it clears the counts, with the event's own clear or one carried from a skipped event
  assign scan_ram = scan_enable_r || scan_clear_r;
  assign ram_re = (scan_r && scan_ram) || read_issue;
  assign ram_raddr = scan_r ? row_r : read_row_r;
  assign ram_we = (write_r && scan_ram) || sweep_r == SWEEP_RUN;
  assign ram_waddr = write_r ? write_row_r : row_r;

  // The sweep writes zeros
  always_comb begin
    for (int lane = 0; lane < ROW_COUNTS; lane++) begin
      ram_wdata[lane] = write_r ? counted(ram_rdata[lane], write_flags_r[lane], scan_clear_r) : '0;
    end
  end

  eam_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(ROW_COUNTS * COUNT_W)
  ) u_count_ram (
      .i_clk  (i_clk),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata)
  );

  assign o_sweep_busy  = sweep_busy_r;
  assign o_copy_hold   = copy_hold_r;
  assign o_count_valid = count_valid_r;
  assign o_count_data  = count_data_r;
  assign o_not_scanned = not_scanned_r;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  if (ROWS < 2 || ROWS * ROW_COUNTS != PATTERNS || COUNT_W < 1) begin : g_size_check
    $error("eam_am_bank_count: PATTERNS must be a power of two of at least 16");
  end

  // Rows written by the scan under way and by the sweep under way
  logic [ROWS-1:0] scan_written_r;
  logic [ROWS-1:0] swept_r;
  logic [ROWS-1:0] write_bit;
  logic [ROWS-1:0] sweep_bit;

  assign write_bit = ROWS'(1) << write_row_r;
  assign sweep_bit = ROWS'(1) << row_r;

  // The flag buffer holds an event that is frozen, taken by its scan or dropped by a sweep
  logic buffer_done_r;
  logic give_up;

  assign give_up = i_copy && !buffer_done_r && !scan_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buffer_done_r <= 1'b1;
    end else if (i_copy) begin
      buffer_done_r <= i_copy_freeze;
    end else if (scan_take || sweep_start) begin
      buffer_done_r <= 1'b1;
    end
  end

  // Event counts since reset
  int copies_r;  // unfrozen copies
  int takes_r;
  int drops_r;  // due scans dropped by a sweep
  int give_ups_r;  // events overwritten before their take
  int freezes_r;
  int pulses_r;  // not-scanned pulses

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copies_r <= 0;
      takes_r <= 0;
      drops_r <= 0;
      give_ups_r <= 0;
      freezes_r <= 0;
      pulses_r <= 0;
    end else begin
      copies_r <= copies_r + int'(i_copy && !i_copy_freeze);
      takes_r <= takes_r + int'(scan_take);
      drops_r <= drops_r + int'(sweep_start && scan_due_r);
      give_ups_r <= give_ups_r + int'(give_up);
      freezes_r <= freezes_r + int'(i_copy && i_copy_freeze);
      pulses_r <= pulses_r + int'(o_not_scanned);
    end
  end

  // A scan's rows are tracked from the write of its row 0, which also forgets a stopped scan
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_written_r <= '0;
      swept_r <= '0;
    end else begin
      if (write_r && write_row_r == '0) begin
        scan_written_r <= write_bit;
      end else if (write_r) begin
        scan_written_r <= scan_written_r | write_bit;
      end
      if (sweep_start) begin
        swept_r <= '0;
      end else if (sweep_r == SWEEP_RUN) begin
        swept_r <= swept_r | sweep_bit;
      end
    end
  end

  // A scan starts at row 0 and reads one row a cycle to the last, unless a sweep stops it
  a_scan_start :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) scan_take |=> scan_r && row_r == '0);

  a_scan_length :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  ) || sweep_busy_r) scan_take |=> scan_r [* ROWS] ##1 !scan_r);

  a_scan_end :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) scan_r && row_r == ROW_W'(LAST_ROW) |=> !scan_r);

  a_scan_step :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) scan_r && row_r != ROW_W'(LAST_ROW) && !sweep_start |=> scan_r && row_r == $past(
      row_r
  ) + ROW_W'(1));

  a_no_scan_frozen :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_copy && i_copy_freeze |=> !scan_due_r);

  // At most one scan per unfrozen copy, which takes its flags within a scan's time unless the
  // next copy or a sweep comes first
  a_scan_per_copy :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) copies_r - takes_r - drops_r - give_ups_r == int'(scan_due_r));

  a_take_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_copy && !i_copy_freeze |=> ##[0:ROWS+1] (scan_take || sweep_start || i_copy));

  a_due_when_not_done :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) scan_due_r == !buffer_done_r);

  // An event is skipped only behind a scan or sweep, and counted once, beside a frozen copy in
  // the cycle after
  a_skip_when_busy :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) skip |-> scan_r || write_r || sweep_r != SWEEP_IDLE);

  a_skip_counted :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) give_up |=> o_not_scanned);

  a_not_scanned_once :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) pulses_r <= freezes_r + give_ups_r && pulses_r + 2 >= freezes_r + give_ups_r);

  a_not_scanned_settled :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) !$past(
      i_copy, 1
  ) && !$past(
      i_copy, 2
  ) |-> pulses_r == freezes_r + give_ups_r);

  a_copies_apart :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) skip_frozen_r |-> !i_copy);

  // The take depends on the copy, scan and sweep state alone, so every bank takes in the same
  // cycle whatever reads it was sent
  a_take_when_free :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) scan_due_r && !scan_r && !write_r && sweep_r == SWEEP_IDLE |-> scan_take);

  a_take_ram_free :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) scan_take |-> !scan_r && !write_r);

  a_read_beside_take :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) scan_take && read_pending_r |-> read_issue);

  // The scan buffer loads the whole flag buffer at a take and holds it otherwise
  a_scan_flags_load :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) scan_take |=> scan_flags_r == $past(
      i_flags
  ));

  a_scan_flags_held :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) takes_r != 0 && !scan_take |=> $stable(
      scan_flags_r
  ));

  // Every row exactly once per scan
  a_scan_write_once :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) write_r && write_row_r != '0 |-> (scan_written_r & write_bit) == '0)
  else $error("row %0d written twice in one scan", write_row_r);

  a_scan_write_all :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) write_r && write_row_r == ROW_W'(LAST_ROW) |-> (scan_written_r | write_bit) == '1);

  // The flag buffer is overwritten only once road_enc has released it and the scan has taken it
  // or counts it as skipped
  a_release_before_copy :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) !o_copy_hold |-> !i_flag_full && !sweep_busy_r);

  a_copy_after_both :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_copy |-> !i_flag_full && sweep_r != SWEEP_RUN && (buffer_done_r || scan_take || skip));

  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) !(write_r && sweep_r == SWEEP_RUN));

  a_sweep_alone :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) sweep_r == SWEEP_RUN |-> !scan_r && !write_r && !scan_due_r);

  a_sweep_stops_scan :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) sweep_start |=> !scan_r && !write_r && !scan_due_r);

  // Readback
  a_read_alone :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_count_read |-> !read_pending_r && !read_due_r && !count_valid_r);

  a_read_bound :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_count_read |-> ##[1:READ_BOUND] o_count_valid);

  a_read_not_during_write :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) read_issue |-> !ram_we);

  // A read adds a flag only in the take cycle of a due scan
  a_read_ahead_at_take :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) read_issue && scan_due_r |-> scan_take);

  a_read_flag_when_due :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) read_issue && !scan_due_r |=> !read_flag_r && !read_clear_r);

  // The sweep writes every row once, then ends
  a_sweep_all :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) sweep_r == SWEEP_RUN &&
      row_r == ROW_W'(LAST_ROW) |-> (swept_r | sweep_bit) == '1 ##1 !o_sweep_busy);

  a_sweep_length :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) i_rst_n && sweep_start |=> (sweep_r == SWEEP_RUN) [* ROWS] ##1 sweep_r != SWEEP_RUN);

  // Scan buffer gate
  logic scan_edges_r;  // toggled by the gated clock

  always_ff @(posedge scan_clk) begin
    if (!i_rst_n) begin
      scan_edges_r <= 1'b0;
    end else begin
      scan_edges_r <= !scan_edges_r;
    end
  end

  a_scan_gated :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) scan_flags_nxt != scan_flags_r |-> scan_gate_enable);

  a_scan_gate_closed :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) $past(
      i_rst_n
  ) && !$past(
      i_test_mode
  ) && !$past(
      scan_take
  ) |-> $stable(
      scan_edges_r
  ));

  // The toggle is cleared at a reset edge, so a take in a reset cycle is left out
  a_scan_gate_open :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) $past(
      i_rst_n && scan_take
  ) |-> $changed(
      scan_edges_r
  ));

  // A scan of an event outside the mask that does not clear leaves the RAM alone
  a_ram_idle_outside_mask :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) scan_take && !due_enable_r && !due_clear_r |=> (!ram_we || sweep_r == SWEEP_RUN) [* ROWS + 1]);

  // Nor does it read the RAM, which only a readback may do meanwhile
  a_ram_unread_outside_mask :
  assert property (@(posedge i_clk) disable iff (!$sampled(
      i_rst_n
  )) scan_take && !due_enable_r && !due_clear_r |=> (!ram_re || read_issue) [* ROWS + 1]);
`endif

endmodule
