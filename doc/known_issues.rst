Known issues
============

Tests listed here are expected to fail, each for the reason given. They still run in ``make test``.
The failure of one is counted as known and does not fail the target, and a pass is printed, so
that its line can be removed. The first column holds the test's name from ``dv/tests.list``,
between double backquotes, and covers every simulator and seed of that test.

=====================================  ================================================================
Test                                   Reason
=====================================  ================================================================
``top_late_close_pair``                Two late-closed events 100 cycles apart, each with 64 kept
                                       tracks, need 258 output beats. With the encoder and comb
                                       reserves the first is cut by the encoder after one road and
                                       the second keeps 48 tracks, which leave 2 and 1 cycles late
                                       with the late bit (small build, simulator seeds 1 and 2,
                                       Verilator seed 1, which passes with seed 2). The whole
                                       event after them is on time. The test expects all on time.
                                       The specification promises the fixed output time only at one
                                       event per 144 cycles, so this expectation goes past it. The
                                       flushed event and the events after the flush are as required.
``top_late_close_pair_large``          As ``top_late_close_pair``, in the large build. It passes in the
                                       simulator and fails in Verilator (seed 1), where the second
                                       late event keeps 50 tracks and leaves 5 cycles late with the
                                       late bit.
``top_fast_frames_no_trailer``         Layer 0 alone sends 24 frames of a header and 71 stubs back to
                                       back, with no count or CRC beat. From the tenth opened event
                                       on, every trailer also carries the encoder, comb and dup
                                       deadline bits, and from the twelfth on it leaves late (457
                                       cycles at the last with seed 1), in the simulator with seeds 1
                                       and 2. Headers open events every 72 cycles, twice the rated
                                       event rate, and the specification promises trailers on time
                                       only at one event per 144 cycles. Each bank's usage scan
                                       takes 128 cycles per event, so the match of such a stream
                                       falls 56 cycles further behind with each event, which fits
                                       the tenth event's deadline bits (not confirmed). The token
                                       queue's assertion did not fire. The test expects no deadline
                                       bits and goes past the specification.
``top_fast_frames_no_trailer_large``   As ``top_fast_frames_no_trailer``, in the large build
                                       (simulator, seed 1), with the same mismatches.
=====================================  ================================================================

Missed targets
--------------

- The netlist's own timing (ideal clock, area wire loads, no buffer trees) is negative in the
  two whole builds, whose synthesis estimates meet 2,777 ps (``make synth``, +10 ps large and
  +17 ps small). In the large build it missed by 592 ps inside the event manager's header
  rules, from the jump slot (``jump_slot_r``) to a layer's last ID (50 levels), and the 20 worst
  endpoints all lay there. That run predates the one-hot slots of the header rules (see the
  header-rule notes below), and the whole builds have not been synthesized since. In the small
  build it misses by 910 ps inside comb, from the merge's group register to a lane's window
  valid bits (20 levels), over two nets of fanout 31 and 34 that take about 800 ps each without
  buffer trees. The event manager alone now meets the clock in both timings. The road
  encoder's copy of the mask address for each group of four banks took that address, which
  missed by 362 ps, out of the worst endpoints. No attempt was made at comb's path. The next
  steps are buffered copies of comb's merge group for each lane, a new run of the large build,
  and a header rule chain that passes one fact per layer rather than the layer's whole
  decision.
- comb's layout of the RTL that ships did not route (``make build/pnr/eam_comb/layout.json``,
  ``doc/layout.rst``): 187 violations were left after detailed routing, most of them shorts and
  end-of-line faults on M6 in one spot with more nets than tracks. Its passing layout (+126 ps
  WC setup, +7 ps BC hold, proved equal) is of the RTL one change before, which also took the
  merge's deadline bit from the abort at the end's decision, a term that added nothing under
  the event manager's abort. Two layouts of comb were made in this round. The next step is a
  third from the same config, with a lower placement density to spread the congested spot.
- comb alone at its large-build size (``make build/synth/eam_comb/summary.json``) has 354,397
  cells, against about 300,000 that the microarchitecture sets for comb, and 232 macros. Its
  synthesis meets 2,777 ps by the estimate (+13 ps) and in the netlist's own timing (+10 ps).
- comb takes its abort from a register, so its end marker after a deadline can come a cycle
  later than the times of the late-close budget in ``doc/architecture.rst`` (comb deadline to
  comb's end marker, 6 to 11 cycles). ``top_comb_late_close``, ``top_late_close_stream``,
  ``top_late_close_gaps``, ``top_late_close_heavy_next`` and ``top_deadline_cut`` pass on this
  RTL in both builds in the simulator, and the figures of those times in the README were not
  measured again.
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
- The road encoder at 16 banks (16,384 flag inputs) is laid out only at the small build's two
  banks.
- No layout of the small build as a whole (2.7 million cells).

Weaknesses found by reasoning or in review
------------------------------------------

- Saturation of the usage counts at 65,535 is tested only in the bank's unit test, with
  three-bit counts (``am_bank_count_saturate``). The specification gives no way to preset a
  count at the top, and 65,535 events take about 9.4 million cycles. The read covergroup of the
  top-level testbench therefore ignores the saturated value (an ``ignore_bins`` with this
  reason), and the report lists it as excluded.
- The read covergroup crosses the value read with idle and busy reads only. A read issued
  right after reset, or while STATUS bit 6 is set, returns zero by the specification, so the
  bins of such a read with a count of one or more were removed. ``top_count_reset`` and
  ``top_count_wildcard`` check that these reads return zero.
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
- The model knows STATUS bit 6 of a sweep only within bounds. The bit is set at least until
  128 cycles after the later of the clear and the last busy cycle of a slot, and clear from the
  bound of 140 cycles on. The sweep tests send no header and write no clear in the cycles
  between, and a stimulus that does fails, so those cycles are not tested. The last read that
  shows the bit set returns its data 129 to 133 cycles after a clear written with the block
  idle, and the next read, 2 cycles later, shows it clear (``top_sweep_headers``,
  ``top_sweep_clear_twice``, ``top_sweep_loader``). After a clear written with events busy the
  bit is last read set 132 to 136 cycles after the last trailer (``top_sweep_busy``). These
  figures are from the simulator on both builds and from Verilator on the small build. The
  large build's sweep tests have not been run in Verilator.
- The specification gives the bound of 140 cycles only for a clear written with no slot busy
  for 140 cycles and no read in flight. For a clear written with events busy or right after a
  usage read, the tests let the bound run from the first cycle in which both conditions hold,
  taking a read to be in flight for its whole bound of 140 cycles.
- A read written right before a clear is in flight at the clear only with events busy, where the
  sweep waits for the trailers anyway. A read of an idle block is done within about two cycles,
  so the wait of a sweep for a read in flight is not seen at the ports.
- Loader beats during a sweep are tested with pattern writes only. The reset sweep's length of
  at most 130 cycles has no mark at the ports. The tests check that counts read zero after it,
  that events opened in it count normally and that bit 6 stays clear.
- The older top-level tests apply a soft flush to the model in the cycle BVALID is seen, in no
  fixed order with the output monitor of that cycle. A flush in the cycle of an event's first
  record beat can then be modelled as flushing that event, which the specification does not.
  Those tests place their flushes away from output starts. The usage tests apply a flush after
  the cycle's output and trailers and spare the event opened in the same cycle.

- comb's lanes free an aborted event's held roads one per cycle, up to their 32 road buffers,
  and the marker waits for them. The queue now skips the event's stored roads, but that did not
  shorten any time we measured. With the roads of 16 first and 64 kept tracks in the small
  build, comb's end marker came 36 cycles after its deadline (440), and dup's close at its own
  deadline keeps the trailer on time (records at 442 to 569). In ``top_late_close_stream`` it
  came about 38 cycles after the reserve cut.
- An event closed by the input deadline gives way to the event opened after it. With the next
  event 144 cycles behind, the encoder reserve ends its roads 288 cycles after its opening, so
  it issues about 25 roads at most, and in ``top_late_close_pair`` the first late event issues
  one. Its trailer still leaves on time with the encoder deadline bit.
- The usage tests check reads while events are busy against the model's range, which for a
  busy event counts the patterns whose road flags the model sets. The specification
  allows a rise of zero or one on every loaded pattern for such an event. Since late-closed
  events now usually carry that bit, these reads are checked more tightly than the
  specification asks. No test has failed on it.
- The bound of the link receiver's token queue (16 entries) is proved only while the layer
  enters a slot at most once in 130 cycles (``make formal``, ``formal/eam_link_rx.sby``,
  k-induction of depth 2). The queue then holds at most three tokens. An event pushes at most
  its START, 128 kept stubs and its END, and only an END pushed beside a START or a stub raises
  the queue. Entries closer together are outside the proof, and legal input can bring them. A
  late layer that joins several open events in a row adds one token for each. Frames sent
  without their count and CRC beats, each header entering a new slot, add one token per frame
  with no cycle to drain when a frame is shorter than 130 beats. At the default output latency
  the eight slots free up fast enough for frames of a header and 72 stubs (twice the rated
  event rate) to go on, and the queue would overflow after about 16 of them. This was found by
  reasoning. ``top_fast_frames_no_trailer`` sends 24 such frames on one layer and the assertion
  in ``eam_link_rx_fifo`` did not fire there, because a header meets a busy slot and is refused
  every eight or nine frames, which drains the queue. Frames short enough to grow it past 16
  between two refusals have not been run. The assertion still guards the bound in simulation.
- The event manager was split into six modules, one of them per layer. The split is covered
  by the unit and top-level tests and the slot-ownership proof, but a proof that the new RTL
  equals the old did not finish.
- The header rules of the event manager decide every layer as if no event had opened in the
  cycle, and only a restore, the last writer of the expected ID, the last refusal, the end of
  the provisional jump slot and the slots closed pass from layer to layer. The first layer that
  would open is found by a priority, and the layers after it are decided again with the new
  event in place. On these rules the event manager alone has +0.5 ps by the estimate (52
  levels, from a slot's busy bit to the compare's jump hit) and +21 ps in the netlist's own
  timing (54 levels, from the flush to the same register), against +13 and +36 ps before
  (``make build/synth/eam_evt_mgr/summary.json``). Synthesis spends spare time on area, so these
  figures do not show how deep the logic is. The layout gained more, from 228 to 465 ps of WC
  setup slack (``doc/layout.rst``). The deepest logic left is the pass of those facts through
  the six layers, each as one select, and the compare's forwarding of the jump hit, which waits
  for the writer of the expected ID at the opening. An earlier attempt worked out each layer's
  decision for the three outcomes of an earlier restore and selected with the restore flags.
  It made the paths longer, because the opening, the jump bit, the refusals and the forwarded
  compares still passed through each layer's whole rules. A first form of the chain failed
  lint.
- The header rules now also hold the next slot, the jump slot and each layer's slot one-hot
  (``next_hot_r``, ``jump_hot_r``, ``layer_hot_r``), and they take the release and the flush
  from one register per slot (``closing_r``), which is loaded a cycle ahead from the same
  inputs as the release and flush registers. The decoders and the flush's fan-out of about a
  hundred loads left the start of the chain, and the block's ports behave as before. With the
  snapshot's filter-enable bit, the RTL before this change gave +5 ps by the estimate and
  +23 ps in the netlist's own timing (from the next slot through the header rules to a layer's
  last ID, 43 levels), and -27 ps had been measured in its own timing one snapshot field
  earlier. The RTL that ships gives +4 ps by the estimate (50 levels, from a slot's busy bit to
  a slot's due level in the release logic) and +45 ps in the netlist's own timing (49 levels,
  from the jump slot's one-hot register through the opening to the same register)
  (``make build/synth/eam_evt_mgr/summary.json``). The deepest logic is still the pass through
  the six layers, and the worst paths now end in the opening's writes of the slot table and
  the release logic, over a net of fanout 60. A second copy of the one-hot slots for the
  compare and the layer logic gave the same netlist, because synthesis merged the two copies.
  The layout has 473 ps of WC setup slack, against 511 ps before (``doc/layout.rst``).
- dup's least slack is on the keep decision, from the fill bank's valid bits through the
  duplicate test against the entries left and the lane chain to the kept count. It has +28 ps
  by the synthesis estimate (47 levels) and +473 ps in the netlist's own timing at 2,777 ps.
  Most of the estimate's loss is in the high fanout of the valid bits and of the lane
  decisions. The estimate was +52 ps before each entry grew by the track's kind and
  parameter 4 (19 bits, which the rules do not read), and +5 ps with the wider entries until
  the drain role of the keep list stopped waiting for the decision at a close.
- Each fitter keeps a copy of the coordinates for each of its 12 rows, about 1,700 flops,
  so that no coordinate bit drives the multipliers of all rows. fit at its large-build size
  grew from 15,218 to 17,519 um2. The copies stay apart in synthesis only because each is
  cleared where its row's coefficient is zero.
- Each road encoder lane keeps a copy of the mask address for every group of four banks, 80
  flops at 16 banks, so that no register drives the address inputs of all 16 banks. The
  copies stay apart in synthesis only because each is zero unless the lane's road lies in its
  own group. The synthesized encoder at 16 banks keeps all 80 beside the two index registers
  (``make build/synth/eam_road_enc/summary.json``), and so does the whole large build, where
  the banks are timing models. In the whole small build, with two banks and one copy per lane,
  synthesis drops the copies and drives both banks from the lane's index register, because a
  copy differs from it only where no bank's mask is used. A flat synthesis of the large build
  could join its copies the same way.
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
  row of 16) drive all tiles of the row from one register. The project uses no keep
  attribute.
- On two cores CI takes about an hour (3,524 s, of which ``make test`` 2,797 s, while other
  runs shared the machine). The runner counts CPU time as a build's progress, because the
  compiler writes nothing for minutes while it works on one large file of the large top-level
  testbench, so a build caught in a busy loop is stopped only by its cap of eight timeouts
  (9,600 s by default).
- dup's list and resolve stages each hold the same saturated thermometer add (``count_add``),
  because each takes its width from its own ``LANES`` parameter.
- ``make coverage`` in the last CI run read every Verilator run of ``make test`` on the RTL
  that ships: 99.8% of lines (839 of 841), 98.9% of branches (1,143 of 1,156) and all 304 bins
  of the top-level testbench, one more ignored.
- On two cores CI has not been run on this tree, which has 609 runs in CI against 283 in the
  tree that passed on two cores in 3,524 s. It would likely take well over an hour there.
- CI on 8 cores took 1,401 s on a clean clone (README, CI time) while a layout shared the
  machine, and is bound by the work of ``make test``. Moving the second seed of the small
  build's top-level tests to the long tag would take off about 15% of that work, but we have not
  shown that every cover point of the testbench stays hit without those seeds. After seeds 3 and
  4 of the small build's random, error, mix and count-settings tests moved to the long tag,
  ``make coverage`` on a clean clone missed one bin (header rule 4 on layer 5), which only seed 4
  of ``top_errors`` hit, so that seed runs in CI again, and the next run hit every bin.
- The coverage exclusion of the RAM package's shape functions matches no point in Verilator's
  data, and the coverage report notes it on every run.
- No mutant row falls in fit, ssid_map or out: the draws did not land there, and both rows
  drawn in out did not build. The bank's two rows are the usage counts' share, drawn from the
  count module alone.
- A mutant that fails an assertion every cycle can write a log of about 2 GB before the
  runner's 120 s cut. Such a run counts as killed by its first logged failure, not by the cut.
- The filtered physics runs (``make physics``) drop one layer in every event, so on the RTL the
  fine filter never sees a left-out combination or a seed layer that the combination does not
  use. The model's six-layer run has left-out combinations and is not run on the RTL. At 40
  noise stubs per layer every combination that the filter vetoes is also above the chi-square
  cut, so the physics runs cannot show that a veto removes a track.
