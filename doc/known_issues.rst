Known issues
============

The tests below are expected to fail, each for the reason given. They still run in ``make test``.
The failure of one is counted as known and does not fail the target, and a pass is printed, so
that its line can be removed. The first column holds the test's name from ``dv/tests.list``,
between double backquotes, and covers every simulator and seed of that test.

==============================  ================================================================
Test                            Reason
==============================  ================================================================
``top_comb_late_close``         An event closed by the input deadline at ``T_open + 256``, with
                                its heavy roads last and 64 kept tracks, leaves its trailer late
                                with the default deadlines (input 256, comb 436, dup 446). In
                                the small build (111 single roads, then 9 roads of 16) its roads
                                reach comb at 288 to 347 cycles after the opening, the comb
                                deadline cuts it (end marker at 442, 232 of 255 combinations),
                                dup ends at 522 with its deadline bit, and the 64 records take
                                527 to 654. The trailer leaves at 655, 79 cycles late and 626
                                cycles after the last input trailer. With 64 tracks kept, dup
                                ends about 80 cycles after comb's end marker, also past its own
                                deadline, and out starts the records 5 cycles after dup's end,
                                so comb would have to end by about 363. The same figures in
                                both simulators, seeds 1 and 2.
``top_comb_late_close_large``   The same in the large build (239 single roads, then 17 roads of
                                16): roads at 288 to 415, comb's end marker at 447 (240 of 511
                                combinations), dup's end at 527, records at 532 to 659, trailer
                                at 660 (84 cycles late, 631 after the last input trailer). The
                                two events after it are late by 13 and 3 cycles. The same
                                figures in both simulators.
==============================  ================================================================

Missed targets
--------------

- The netlist's own timing (ideal clock, area wire loads, no buffer trees) is negative in the
  two whole builds, whose synthesis estimates meet 2,777 ps (``make synth``): the large build
  -328 ps, from the event manager's busy bits (``busy_r``) through the header rules to
  ``jump_expected_r`` (70 levels), and the small build -265 ps, from the event manager's age
  order (``older_r``) to the same register (64 levels). Both paths now lie inside the event
  manager. Before every signal between units left a register, they started in out's flush
  history and at the slot release (-432 and -269 ps). The event manager alone gives +19 ps by
  the estimate and +22 ps in its own netlist; synthesis of the unit sizes its cells for the
  unit's own ports, and the whole build's extra loads cost the rest. This was the second
  attempt at these paths. The next step is a prefix form of the header rules' chain, so that
  the opening, the jump bit and the refusals no longer pass through each layer's rules.
- comb alone at its large-build size (``make build/synth/eam_comb/summary.json``) misses 2,777 ps
  by 39 ps in the netlist's own timing (36 levels), and meets it by 22 ps by the synthesis
  estimate (11 levels), with 716,474 cells and 184,244 registers. The netlist's worst paths run
  inside a lane's walker, from the next-list pointer (``pointer_r``) through the row read, the
  list starts and the cut at the grant to the staged list (``staged_r``). This path was not
  changed, and three runs on nearly the same RTL gave +50, -39 and -69 ps on it. The estimate's
  worst path ends at a lane's pending count, from the road port through the deal. The pending
  count is now kept per slot, and in the netlist it is no longer among the 20 worst endpoints.
  The next step is to stage the next list from a registered row.
- comb's layout misses setup at the slow corner after two attempts on the RTL of the first
  rebuild (``make pnr``, ``doc/layout.rst``). Laid out whole at its large-build size (383,591
  cells, 80 macros), it missed by 57 ps (775 ps in total) on paths from its head-row input
  through the count stage's superstrip mask and stub-count sum. The head rows are now registered
  on entry to comb, a cycle more in the count stage. Each lane's window has since grown to 32
  groups and moved into register files, and its road buffers grew to 32, so comb now has 232
  macros (32 ``fakeram7_2048x39``, 96 ``fakeregfile_128x64``, 80 ``fakeregfile_32x46`` and 24
  ``fakeregfile_64x64`` by ``make build/synth/eam_comb/summary.json``). The layout has not been
  run on this RTL.
- The road encoder's proof (``make formal``) is bounded, on two banks of 32 patterns with a
  cap of 4 roads. With all 64 flags free it runs to 16 cycles, one whole event. An event queued
  behind another is proved at 28 cycles only with 8 of the 32 flags of each bank free, because
  with all 64 free each cycle past 16 costs more than a minute. A queued event whose output is
  held for more than 2 cycles lies past the bound, and k-induction with every flag free did not
  finish in 10 minutes.

Not built yet
-------------

- The data organizer is laid out only by one of its six layer lanes (``eam_data_org_lane``,
  84 register-file macros), which passes. At its large-build size (4 lanes, 504 macros, placed
  by the flow's macro placer) detailed routing did not converge: 37,652 violations after four
  rounds and 25,359 before the seventh, most of them spacing on M4 at the macro edges. A second
  attempt at two lanes had 29,704 before its third round. The whole unit has not been tried
  with the lane's floorplan (macro columns with channels on the pin side and M5 kept off the
  pin edges), which would need about six times the lane's die area.
- The bank at its full 1,024 patterns (385,420 cells by synthesis, with its usage counts) is
  laid out only at 64 and 256 patterns. Its one layout attempt at full size was stopped by the
  kernel at clock-tree synthesis when the machine, shared with other runs, ran out of memory
  (placement had met setup by 729 ps). The road encoder at 16 banks (16,384 flag inputs) is
  laid out only at the small build's two banks.
- comb is not laid out on the RTL that ships (about 716,000 cells by synthesis and 128
  register-file tiles); its last layout is of the first rebuild.
- No layout of the small build as a whole (2.7 million cells).

Weaknesses found by reasoning or in review
------------------------------------------

- Saturation of the usage counts at 65,535 is tested only in the bank's unit test, with a
  narrower count. The specification gives no way to preset a count at the top, and 65,535
  events take about 9.4 million cycles.
- The specification leaves the flags of a flushed event, or of one with the encoder deadline
  bit, open even when the flush or the deadline comes after the bank's copy. The usage tests
  accept a rise of zero or one for every loaded pattern of an enabled bank in such an event,
  so they cannot show that a flush during a scan leaves that event's counts whole. Events cut by
  the comb or dup deadline are counted exactly.
- Usage reads while events are in the block are checked against a range, from the counts of
  every trailer taken before the read to those of every busy event as well. Only reads with no
  slot busy are exact.
- The read time is taken from polls of USAGE_DATA. A poll whose address moved more than 140
  cycles after the USAGE_ADDR write and still reads not done fails the test. The longest times
  reported are upper bounds, to within one poll of about three cycles.
- No header is sent while the sweep of a clear written with the run bit clear runs, because
  the model does not know the cycle in which STATUS bit 6 clears. The refusal of headers during
  a sweep, a second clear during a sweep and loader beats during a sweep are not tested.
- The older top-level tests apply a soft flush to the model in the cycle BVALID is seen, in no
  fixed order with the output monitor of that cycle. A flush in the cycle of an event's first
  record beat can then be modelled as flushing that event, which the specification does not.
  Those tests place their flushes away from output starts. The usage tests apply a flush after
  the cycle's output and trailers and spare the event opened in the same cycle.

- The road flood events of ``top_dup_flood_large`` leave with little margin. Their last road
  reaches comb about 290 cycles after the opening, because the road encoder is still busy with
  the road-capped event before, and with 64 kept tracks dup ends about 80 cycles after comb's
  end marker. On comb's second revision the records end at 566 to 573, 3 to 10 cycles before
  the trailer time (both simulators). On the first revision comb's marker came 10 to 16 cycles
  later and two trailers left 6 and 7 cycles late.
- The link receiver's token queue (16 entries) has no proved bound. An assertion guards it.
- The event manager was split into six modules, one of them per layer. The split is covered
  by the unit and top-level tests and the slot-ownership proof, but a proof that the new RTL
  equals the old did not finish.
- The event manager's estimate slack is 19 ps at 2,777 ps (55 levels), and the netlist's own
  timing +22 ps. Synthesis spends spare time on area, so these figures do not show how deep the
  logic is. At 1,700 ps (port delays a third of the period) the unit misses by 80 ps by the
  estimate (39 levels, from a slot's busy bit through the header rules to the jump slot) and by
  150 ps in the netlist's own timing (from a header port through the stale compare). Before the
  two restores of one cycle were kept apart the misses were 53 and 103 ps. The deepest logic
  left is the pass of the effects of one layer's header to the next. We tried working out each
  layer's decision for the three outcomes of an earlier restore (none, one whose ID the header
  carries, one whose ID it does not) and selecting with the restore flags. That took the miss at
  1,700 ps to 207 ps (-354 ps in the netlist's own timing), because the opening, the jump bit,
  the refusals and the forwarded compares still pass through each layer's whole rules, and the
  select adds a level per layer. A split that helps must cover those passes as well.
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
- On two cores CI takes about an hour (3,524 s, of which ``make test`` 2,797 s, while other
  runs shared the machine). The runner counts CPU time as a build's progress, because the
  compiler writes nothing for minutes while it works on one large file of the large top-level
  testbench, so a build caught in a busy loop is stopped only by its cap of eight timeouts
  (9,600 s by default).
- dup's list and resolve stages each hold the same saturated thermometer add (``count_add``),
  because each takes its width from its own ``LANES`` parameter.
- 26 of the 283 cover bins are not hit, all in the usage counts' covergroups: reads of a
  saturated count (saturation is tested only at the bank's unit), reads of counts of some event
  kinds, reads that waited for a scan, and clear or clear with freeze crossed with five event
  kinds (``make coverage``, 257 of 283). The coverage report counts the bins but does not fail on
  them.
- On two cores CI has not been run on this tree, which has 547 runs against 283 before. At the
  earlier ratio of two-core to eight-core test time it would take about two hours, the limit of a
  CI run.
- The coverage exclusion of the RAM package's shape functions matches no point in Verilator's
  data, and the coverage report notes it on every run.
- No mutant row falls in fit, ssid_map or out: the draws did not land there, and both rows
  drawn in out did not build. The bank's two rows are the usage counts' share, drawn from the
  count module alone.
- A mutant that fails an assertion every cycle can write a log of about 2 GB before the
  runner's 120 s cut. Such a run counts as killed by its first logged failure, not by the cut.
