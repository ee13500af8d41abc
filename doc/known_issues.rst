Known issues
============

The tests below are expected to fail, each for the reason given. They still run in ``make test``.
The failure of one is counted as known and does not fail the target, and a pass is printed, so
that its line can be removed. The first column holds the test's name from ``dv/tests.list``,
between double backquotes, and covers every simulator and seed of that test.

No test is expected to fail at present.

Missed targets
--------------

- The whole large build misses the clock at the slow corner by 633 ps (``make synth``, run
  ``eam_top_large``, with the bank's timing model standing in for the 16 banks). The worst
  path is the lane choice of comb's road pool, which the later changes to dup, the event
  manager and the RAM wrappers did not touch, from ``load_r`` through the busiest-layer
  compare, the four chained lane picks and the load update back to ``load_r`` (95 levels).
  Synthesis reports the clock out of reach on that path and then aims lower on every other
  path, so the cross-unit slack is not known until the pool's lane choice is pipelined. comb
  alone at its large-build size met the clock by the synthesis estimate (+105 ps).
- The netlist's own timing (ideal clock, area wire loads) is negative where the synthesis
  estimate meets the clock: comb -1,009 ps from the table-write port to the address pins of
  the 32 pattern macros, road_enc -123 ps on its count tree (``block_sums_r`` to
  ``group_sums_r``), fit -54 ps, and the small build -689 ps in the event manager
  (``make synth``). The estimate, which places the cells and buffers wide nets, decides.
- The road encoder's proof (``make formal``) is bounded at 18 cycles on two banks of 32
  patterns with all 64 flags free and a cap of 4 roads. The bound holds one whole event with
  every flag set and its output held, but not an event queued behind another, which only the
  cover task reaches. k-induction with every flag free did not finish in 10 minutes.
- The physics run on the RTL (``make physics``) has 100 events and 304 covered tracks, a sample
  limited by the simulator's speed. The 3,000-event figures come from the NumPy model.
- The full readback of the large build (``top_readback_full_large``) runs for more than two
  hours in the simulator, so it runs only with ``make test TAGS=long`` and has not run yet.
  The small build's full readback runs in ``make test``.
- The CI checks take about an hour on this machine (``make test`` 22 minutes, ``make mutants``
  18, ``make coverage`` 14, ``make formal`` 7) against the half hour aimed at. The mutant run
  spends most of it in the two eqy proofs, and coverage repeats every Verilator test.

Not built yet
-------------

- Layouts of the units past 40,000 cells that have no reduced size (ssid_map, data_org, fit,
  fit_const), of comb and dup, and of the small build as a whole (about 800,000 cells).
- The bank at its full 1,024 patterns (404,000 cells) and the road encoder at 16 banks
  (4,435 pins) are laid out only at reduced sizes.

Weaknesses found by reasoning or in review
------------------------------------------

- comb's pool of 64 road buffers is large (about 232 kbit of flops). With 32 buffers the
  review cases of heavy and light roads took 150 to 167 cycles per event.
- The link receiver's token queue (16 entries) has no proved bound. An assertion guards it.
- The event manager was split into five modules. The split is covered by the unit and
  top-level tests and the slot-ownership proof, but a proof that the new RTL equals the old
  did not finish. Its estimate slack is 29 ps at 2,777 ps, and the layer-abort path through
  every layer's trailer state is the first to shorten if it shrinks.
- dup's least slack is on the keep decision, from the fill bank's valid bits through the
  duplicate test against the entries left, the lane chain and the spread of the last lane's
  decision to all 72 valid bits. It has +47 ps by the synthesis estimate (33 levels) and
  +402 ps in the netlist's own timing (39 levels) at 2,777 ps. Most of the estimate's loss
  is in the high fanout of the valid bits and of the lane decisions.
- The top-level road encoder checker cannot check matched-layer masks, because the banks'
  masks are not visible at the encoder. The unit test and the proof check them.
- The road-stall test forces the ready between the encoder and comb. In the simulator the
  force does not reach comb's own port, so there the valid is forced low too and the hold is
  checked at the unit-port monitors.
- The one-port RAM wrapper reads the old word when a read meets a write of the same word, as
  the readback rule of the specification needs, and relies on the kit's one-port macros to do
  the same. The register-file wrapper no longer relies on its macros for this.
- The held-write valid of the register-file wrapper has no reset, because the wrapper has no
  reset port. Every user holds its write enable low in reset.
- No mutant row falls in fit, ssid_map, am_bank or out: the draws did not land there, and
  both rows drawn in out did not build.
- A mutant that fails an assertion every cycle can write a log of about 2 GB before the
  runner's 120 s cut. Such a run counts as killed by its first logged failure, not by the cut.
