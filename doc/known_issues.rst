Known issues
============

The tests below are expected to fail, each for the reason given. They still run in ``make test``.
The failure of one is counted as known and does not fail the target, and a pass is printed, so
that its line can be removed. The first column holds the test's name from ``dv/tests.list``,
between double backquotes, and covers every simulator and seed of that test.

No test is expected to fail at present.

Missed targets
--------------

- The road encoder's proof (``make formal``) is bounded at 18 cycles on two banks of 32
  patterns with all 64 flags free and a cap of 4 roads. It holds one whole event but not an
  event queued behind another, and it never reaches the 256-road cap. The event manager's
  proof is unbounded.
- Two surviving mutants (``make mutants``) are argued equivalent in the table but not proved.
- The synthesis slack (``make synth``) is the tool's layout estimate. The netlist's own
  timing with ideal clock and area wire loads shows -804 ps on a data organizer path of
  large fan-out, which placement is expected to buffer. Nothing has been placed yet.

Not built yet
-------------

- A run of the toy tracker's bank, maps and constants through the RTL. ``make physics``
  measures the physics figures on a NumPy model of the block's rules, not on the RTL.
- Layout (``make pnr``), equivalence of the netlists, and the gate-level run from unknown
  state.

Weaknesses found by reasoning or in review
------------------------------------------

- dup resolves up to four tracks per cycle, but a group in which every new track replaces a
  kept one near the 64-track cap falls to one track per cycle. The cap tests meet every
  deadline, and no test builds the worst case.
- comb's pool of 64 road buffers is large (about 232 kbit of flops). With 32 buffers the
  review cases of heavy and light roads took 150 to 167 cycles per event.
- The link receiver's token queue (16 entries) has no proved bound. An assertion guards it.
- The RAM wrappers assume that the kit's register-file macros return the old word on a read
  of the address written in the same cycle. The kit does not state it and nothing checks it.
- The road encoder reports an event to the event manager when the last road address leaves,
  a few cycles before the last road beat leaves its output queue.
- The event manager computes its ID compares a cycle early and forwards the previous
  cycle's writes. Its unit test does not catch two planted faults in that forwarding (the last
  ID after a corrupted join, and the expected ID carried into a jump in the same cycle); both
  paths were checked by reading only.
- The event manager's file holds about 1,245 lines, past the house limit of about 600 lines
  of logic. The header rules should move into a module of their own.
- The event manager's unit test fails its own coverage check (an event counter never seen)
  at seed 31, with the old and the new header logic alike. The manifest runs seeds 1 and 2.
- Properties that the formal harnesses add beyond the units' own assertions (event manager:
  busy until release, release frees, open entered, enter busy; road encoder: report slot,
  beat slot, road set, roads ascending, last complete) have not run in simulation yet.
