// Shared state of the unit-port monitors, comb's timing and the road stream stall inside the top.
package eam_tb_probe_pkg;

  // ==========================================================================
  // DUPLICATE REMOVAL TIMING
  // ==========================================================================
  // One event through duplicate removal, as seen at its ports
  typedef struct {
    int     slot;
    longint first_in;    // first fitted track or end marker of any lane
    longint last_in;     // last end marker of any lane
    longint end_out;     // end marker taken at the output
    int     tracks_in;
    int     tracks_out;
    int     ready_low;   // cycles with the ready to comb low while the event was in the unit
  } dup_pass_t;

  class dup_timing;
    static dup_pass_t passes[$];
    static longint end_out_at[8] = '{default: -1};  // last end taken at dup's output, per slot
    static int tracks_out_at[8] = '{default: 0};  // kept tracks handed on in that pass
    static longint handed_at[8][$];  // cycle each kept track of the slot's pass was taken

    // Takes the oldest pass of the slot, returns 0 when there is none
    static function bit take(int slot, output dup_pass_t pass);
      foreach (passes[i]) begin
        if (passes[i].slot == slot) begin
          pass = passes[i];
          passes.delete(i);
          return 1;
        end
      end
      return 0;
    endfunction
  endclass

  // ==========================================================================
  // COMB TIMING
  // ==========================================================================
  // One event on one side of comb: the roads it took or the combinations it sent
  typedef struct {
    int     slot;
    longint first;  // first road beat taken, or first combination or end marker sent
    longint last;   // beat that ends the event's roads, or the end marker
    int     items;
  } comb_pass_t;

  class comb_timing;
    static comb_pass_t roads[$];
    static comb_pass_t combs[$];

    static function void clear();
      roads.delete();
      combs.delete();
    endfunction

    // Takes the oldest pass of the slot on the road side or the combination side, returns 0
    // when there is none
    static function bit take(bit comb_side, int slot, output comb_pass_t pass);
      if (comb_side) begin
        foreach (combs[i]) begin
          if (combs[i].slot == slot) begin
            pass = combs[i];
            combs.delete(i);
            return 1;
          end
        end
      end else begin
        foreach (roads[i]) begin
          if (roads[i].slot == slot) begin
            pass = roads[i];
            roads.delete(i);
            return 1;
          end
        end
      end
      return 0;
    endfunction
  endclass

  // ==========================================================================
  // ROAD STREAM STALL
  // ==========================================================================
  typedef enum int {
    STALL_NONE,     // roads logged, stream not held
    STALL_AT_LAST,  // from the beat that carries the event's end
    STALL_AT_ROAD   // from the beat that carries road number from_road of the event
  } stall_mode_e;

  class road_stall;
    static bit armed = 0;
    static bit holding = 0;
    static bit recording = 0;  // the side monitors log the slot's roads
    static int slot;
    static stall_mode_e mode;
    static int from_road;
    static longint last_held;  // last cycle of the hold
    static longint started;
    static longint ended;
    static int roads_before;  // roads of the event taken before the hold

    // Roads as each side of the stream saw them move
    static int sent[$];  // encoder output, road IDs of the armed slot
    static int taken[$];  // comb input
    static bit sent_last;
    static bit taken_last;
    static int sent_last_count;
    static int taken_last_count;
    static longint sent_last_cycle;
    static int enc_ready_high;  // cycles in the hold with the encoder seeing its ready high
    static int comb_took;  // cycles in the hold with comb seeing a beat move
    static int enc_valid_low;  // cycles in the hold with the encoder not presenting a beat

    // Whether a force on the net reaches the driving unit's own port, as seen at reset
    static bit force_reaches_comb;
    static logic comb_ready_now;

    static function void arm(int slot_index, stall_mode_e how, int road_number, longint hold_until);
      armed = how != STALL_NONE;
      holding = 0;
      recording = 1;
      slot = slot_index;
      mode = how;
      from_road = road_number;
      last_held = hold_until;
      started = -1;
      ended = -1;
      roads_before = 0;
      sent.delete();
      taken.delete();
      sent_last = 0;
      taken_last = 0;
      sent_last_count = 0;
      taken_last_count = 0;
      sent_last_cycle = -1;
      enc_ready_high = 0;
      comb_took = 0;
      enc_valid_low = 0;
    endfunction
  endclass

endpackage
