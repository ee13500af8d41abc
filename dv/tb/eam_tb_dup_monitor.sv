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
  bit active[SLOTS];
  dup_pass_t pass[SLOTS];

  always @(posedge i_clk) begin
    cycle++;
    if (!i_rst_n) begin
      foreach (active[slot]) active[slot] = 0;
    end else begin
      // Tracks in
      for (int lane = 0; lane < LANES; lane++) begin
        if (i_track[lane].valid || i_track[lane].last) begin
          automatic int slot = int'(i_track[lane].track.slot);
          if (!active[slot]) begin
            active[slot] = 1;
            pass[slot].slot = slot;
            pass[slot].first_in = cycle;
            pass[slot].last_in = -1;
            pass[slot].end_out = -1;
            pass[slot].tracks_in = 0;
            pass[slot].tracks_out = 0;
            pass[slot].ready_low = 0;
          end
          if (i_track[lane].valid) pass[slot].tracks_in++;
          if (i_track[lane].last) pass[slot].last_in = cycle;
        end
      end
      foreach (active[slot]) if (active[slot] && !i_comb_ready) pass[slot].ready_low++;

      // Kept tracks out
      if (i_out_ready && (i_out.valid || i_out.last)) begin
        automatic int slot = int'(i_out.track.slot);
        if (active[slot]) begin
          if (i_out.valid) pass[slot].tracks_out++;
          if (i_out.last) begin
            pass[slot].end_out = cycle;
            dup_timing::passes.push_back(pass[slot]);
            active[slot] = 0;
          end
        end
      end
    end
  end

endmodule
