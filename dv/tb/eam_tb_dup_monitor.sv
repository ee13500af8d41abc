// Bound monitor of the ports of duplicate removal, timing every event through the unit.
module eam_tb_dup_monitor
  import eam_pkg::track_beat_t;
#(
    parameter int LANES = 4
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input track_beat_t [LANES-1:0] i_track,
    input logic                    i_comb_ready,
    input track_beat_t             i_out,
    input logic                    i_out_ready
);
  import eam_tb_probe_pkg::*;

  localparam int SLOTS = 8;

  longint cycle = 0;
  bit input_open[SLOTS];  // the slot's end marker has not reached dup yet
  bit output_open[SLOTS];  // dup has not sent the slot's end yet
  dup_pass_t pass[SLOTS];

  function automatic void begin_pass(int slot, longint first_in);
    input_open[slot] = 1;
    output_open[slot] = 1;
    pass[slot].slot = slot;
    pass[slot].first_in = first_in;
    pass[slot].last_in = -1;
    pass[slot].end_out = -1;
    pass[slot].tracks_in = 0;
    pass[slot].tracks_out = 0;
    pass[slot].ready_low = 0;
    dup_timing::handed_at[slot].delete();
  endfunction

  function automatic void end_pass(int slot);
    if (!input_open[slot] && !output_open[slot]) dup_timing::passes.push_back(pass[slot]);
  endfunction

  always @(posedge i_clk) begin
    cycle++;
    if (!i_rst_n) begin
      foreach (input_open[slot]) begin
        input_open[slot]  = 0;
        output_open[slot] = 0;
      end
    end else begin
      // Tracks in
      // A pass ends once both the event's end marker and dup's end have been seen, because dup
      // may close an event at its deadline before the marker arrives.
      for (int lane = 0; lane < LANES; lane++) begin
        if (i_track[lane].valid || i_track[lane].last) begin
          automatic int slot = int'(i_track[lane].track.slot);
          if (!input_open[slot] && !output_open[slot]) begin_pass(slot, cycle);
          if (input_open[slot]) begin
            if (i_track[lane].valid) pass[slot].tracks_in++;
            if (i_track[lane].last) begin
              pass[slot].last_in = cycle;
              input_open[slot]   = 0;
              end_pass(slot);
            end
          end
        end
      end
      foreach (input_open[slot]) begin
        if ((input_open[slot] || output_open[slot]) && !i_comb_ready) pass[slot].ready_low++;
      end

      // Kept tracks out
      // An end with no pass open comes from an event that dup closed before any of its input
      // was seen, so its pass waits for the marker and has no first input cycle.
      if (i_out_ready && (i_out.valid || i_out.last)) begin
        automatic int slot = int'(i_out.track.slot);
        if (!input_open[slot] && !output_open[slot] && i_out.last) begin_pass(slot, -1);
        if (output_open[slot]) begin
          if (i_out.valid) begin
            pass[slot].tracks_out++;
            dup_timing::handed_at[slot].push_back(cycle);
          end
          if (i_out.last) begin
            pass[slot].end_out = cycle;
            dup_timing::end_out_at[slot] = cycle;
            dup_timing::tracks_out_at[slot] = pass[slot].tracks_out;
            output_open[slot] = 0;
            end_pass(slot);
          end
        end
      end
    end
  end

endmodule
