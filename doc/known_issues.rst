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
  alone at its large-build size meets the clock by the synthesis estimate (+93 ps), on the
  same lane choice.
- The netlist's own timing (ideal clock, area wire loads) is negative where the synthesis
  estimate meets the clock: comb -439 ps on its pool's lane choice (``load_r``, 76 levels),
  and the small build -689 ps in the event manager (``make synth``). The estimate, which
  places the cells and buffers wide nets, decides.
- The road encoder's proof (``make formal``) is bounded, on two banks of 32 patterns with a
  cap of 4 roads. With all 64 flags free it runs to 16 cycles, one whole event. An event queued
  behind another is proved at 28 cycles only with 8 of the 32 flags of each bank free, because
  with all 64 free each cycle past 16 costs more than a minute. A queued event whose output is
  held for more than 2 cycles lies past the bound, and k-induction with every flag free did not
  finish in 10 minutes.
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
- The event manager was split into six modules, one of them per layer. The split is covered
  by the unit and top-level tests and the slot-ownership proof, but a proof that the new RTL
  equals the old did not finish.
- The event manager's estimate slack is 9 ps at 2,777 ps, and the netlist's own timing +12 ps.
  Synthesis spends spare time on area, so these figures do not show how deep the logic is: the
  unit met 2,000 ps by the estimate before and after its header paths were shortened, and it
  misses 1,700 ps by 52 ps, where the older RTL missed by 241 ps. The deepest logic left is the
  pass of a restore from layer to layer, which every later layer reads at the top of its rules.
  With that pass removed on a copy, the area needed at 2,000 ps fell from 3,210 to 2,964 um2.
  Working out each layer's rules for both outcomes of an earlier restore would take it off the
  path.
- dup's least slack is on the keep decision, from the fill bank's valid bits through the
  duplicate test against the entries left, the lane chain and the spread of the last lane's
  decision to all 72 valid bits. It has +47 ps by the synthesis estimate (33 levels) and
  +402 ps in the netlist's own timing (39 levels) at 2,777 ps. Most of the estimate's loss
  is in the high fanout of the valid bits and of the lane decisions.
- Each fitter keeps a copy of the coordinates for each of its 12 rows, about 1,700 flops,
  so that no coordinate bit drives the multipliers of all rows. fit at its large-build size
  grew from 15,218 to 17,519 um2. The copies stay apart in synthesis only because each is
  cleared where its row's coefficient is zero.
- The road encoder's least slack by the synthesis estimate, +133 ps, is on the outputs of its
  count tree, where the estimate of the tree alone asks for each group sum about 250 ps after
  the clock. A register and an inverter take about 117 ps. The paths of the whole encoder have
  +518 ps or more.
- The top-level road encoder checker cannot check matched-layer masks, because the banks'
  masks are not visible at the encoder. The unit test and the proof check them.
- The road-stall test forces the ready between the encoder and comb. In the simulator the
  force does not reach comb's own port, so there the valid is forced low too and the hold is
  checked at the unit-port monitors.
- The one-port RAM wrapper reads the old word when a read meets a write of the same word, as
  the readback rule of the specification needs, and relies on the kit's one-port macros to do
  the same. The register-file wrapper no longer relies on its macros for this.
- The held-write valids of the register-file wrapper and the request-stage enables of the
  one-port wrapper have no reset, because the wrappers have no reset port. Every user holds its
  enables low in reset.
- Read addresses reach the register-file macros straight from the user's logic, because a
  register there would cost a cycle of read latency. Each of data_org's head-table copies
  takes its read address on 16 macros, and each stub-store copy on 8.
- The tiles of one row share one address register, because copies per column would be equal
  and synthesis would join them. comb's queue banks (one row of 6 macros) and dup's FIFO (one
  row of 15) drive all tiles of the row from one register. The project uses no keep
  attribute.
- No mutant row falls in fit, ssid_map, am_bank or out: the draws did not land there, and
  both rows drawn in out did not build.
- A mutant that fails an assertion every cycle can write a log of about 2 GB before the
  runner's 120 s cut. Such a run counts as killed by its first logged failure, not by the cut.
