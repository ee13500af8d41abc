Layout
======

The block is laid out on ASAP7 with the stock OpenROAD-flow-scripts flow, from one config
(``pnr/config.mk``) and the synthesis constraints (``syn/constraints.sdc``): one clock at
2,777 ps, with separate minimum (50 ps) and maximum (900 ps) delays on every input and output.
Each layout is synthesized at its own size, then placed, routed and timed at the slow (WC, SS
0.63 V 100 C) and the fast (BC, FF 0.77 V 25 C) corner. The RAM macros read their single typical
Liberty corner at both. ``make pnr`` runs every layout, and ``make equiv`` proves each routed
netlist equal to its RTL at the same parameters.

What is laid out
----------------

The large build is far past what one layout run takes (one bank alone has 438,393 cells after
routing), so we lay out every unit on its own. A unit is laid out at its large-build size where
the flow completes on it, which holds for every unit but the road encoder and the data
organizer, whose layer lane is laid out in its place.

=====================  =====================  =====================================================================
Layout                 Top                    Parameters
=====================  =====================  =====================================================================
``eam_evt_mgr``        ``eam_evt_mgr``        large-build size
``eam_cfg``            ``eam_cfg``            large-build size (16 banks of 1,024 patterns, 4 lanes)
``eam_am_bank_p64``    ``eam_am_bank``        64 patterns in place of 1,024
``eam_am_bank_p256``   ``eam_am_bank``        256 patterns in place of 1,024
``eam_am_bank``        ``eam_am_bank``        large-build size (1,024 patterns, two ``fakeregfile_128x64`` for the counts)
``eam_road_enc_b2``    ``eam_road_enc``       small-build size (2 banks of 1,024 patterns)
``eam_out``            ``eam_out``            large-build size, four ``fakeregfile_128x64``
``eam_link_rx``        ``eam_link_rx``        large-build size
``eam_fit``            ``eam_fit``            large-build size (one of the four fitters)
``eam_fit_const``      ``eam_fit_const``      large-build size (seven constant sets)
``eam_filter``         ``eam_filter``         large-build size (one of the four filters)
``eam_filter_const``   ``eam_filter_const``   large-build size (seven filter sets)
``eam_ssid_map``       ``eam_ssid_map``       large-build size, 24 ``fakeram7_2048x39``
``eam_dup``            ``eam_dup``            large-build size (4 lanes), 16 ``fakeregfile_32x46``
``eam_data_org_lane``  ``eam_data_org_lane``  one layer lane (``LAYER=0``, 4 comb lanes), 84 ``fakeregfile_128x64``
``eam_comb``           ``eam_comb``           large-build size (4 lanes, cap 512, 16,384 patterns), 232 macros
=====================  =====================  =====================================================================

The bank is laid out at its full 1,024 patterns, and at 64 and 256 patterns, which keep its
compare-and-latch path and its majority logic whole and take minutes rather than two hours. The
road encoder at 16 banks has 16,384
flag inputs, more pins than a die of its area holds, so it takes the small build's two banks.
comb is laid out whole since its road storage moved into the lanes (276,262 cells after
synthesis on the first rebuild, where the shared pool of road buffers had 1.8 million). It
holds 232 macros: the two pattern copies (32 ``fakeram7_2048x39``), the road queue (24
``fakeregfile_64x64``), the road buffers (96 ``fakeregfile_128x64``) and the windows (80
``fakeregfile_32x46``). The config keeps M5 off the macros' pin edges for it,
as for the data organizer's lane, because a first layout of a version of the rebuilt comb
with the macro placer alone routed with 75 violations, 9 of them shorts, all at the pin edges
of the road buffers' register files. It also places comb's cells at a density of 0.55 rather
than 0.60, to spread a spot on M6 that had more nets than tracks.

The data organizer at its large-build size (4 lanes, 120,734 cells and 504
``fakeregfile_128x64``) was placed, its clock tree built and its hold repaired to the flow's
buffer limit, but detailed routing did not converge. It had 37,652 violations after the fourth
round, and the router's sample of 18,826 of them was mostly spacing on M4 at the edges of the
macros (``Fixed Spacing`` 14,114, ``Same Net`` 3,112, ``Metal Spacing`` 1,137, ``Short`` 463).
25,359 were left before the seventh round, when the run was stopped. A second attempt at the small
build's two lanes (408 macros) had 29,704 violations before its third round, when the run was
ended. Both runs left the macro placement to the flow's macro placer.

We now lay out one of the unit's six layer lanes instead (``eam_data_org_lane``). Each lane has
its own head-table and stub-store copies (3 head copies of 16 macros, 4 stub copies of 8 and a
broadcast FIFO of 4) and shares only the event state and the broadcast with the others, so the
lane holds the unit's macro-to-logic wiring at a sixth of its size. Its floorplan is set in the
config for this layout alone:

- ``pnr/macro_columns.tcl`` (``MACRO_PLACEMENT_TCL``) stands the 84 macros in 11 columns of at
  most 8, one wrapper's tiles per column or two, all in R0 so that every pin edge faces west
  into a channel of standard cells. The columns share the core's width evenly, which on the die
  of 316 by 309 um gives channels of 20 um and gaps of 4 um between the macros of a column.
  The macro placer then finds no macro left to place.
- ``PLACE_DENSITY`` is 0.40, because the cells fill only about a tenth of the channels and a
  lower density keeps them from crowding the pin edges.
- ``pnr/macro_pin_keepout.tcl`` (``PRE_GLOBAL_ROUTE_TCL``) puts an M5 obstruction over each
  macro's pin edge, one M5 pitch wider on either side, so that every pin is reached on M4 and
  the route climbs to M5 away from the macro. The flow deletes obstructions before it writes
  the final DEF.

The first attempt, with the columns alone, left 2,065 violations after four rounds. 1,901 of
them lay within 0.5 um of a pin edge, mostly V4 cut spacing and end-of-line spacing on M4 and
M5. The router dropped vias onto the M5 tracks beside each pin, whose wires still overlap the
pin's edge after ``pnr/macro_pins.tcl`` has moved their centre lines off it, and on the inner
side these vias came too near the macro's own M4 supply stripes. With the keep-out added, the second attempt routed clean.

A layout passes when every net is routed, the router reports no DRC violation, no setup or hold
slack is negative at either corner on the extracted layout, and the equivalence checker proves
the routed netlist equal to the RTL.

Results
-------

Figures are from ``make pnr`` and ``make equiv``, or from their targets for one layout
(``make build/pnr/<layout>/layout.json build/pnr/<layout>/equivalence.done``) where a layout was
made again on its own. Cells are the routed standard cells without taps and fill (synthesis gave
fewer, before buffering, hold repair and the clock tree). Slack is worst and total, in ps, at the
slow (WC) and fast (BC) corner. Run times are of the flow alone, on two to four threads, while
other runs shared the machine, whose load rose above 100 at times.

The layouts below were made on the RTL that ships, evt_mgr and out again after the trailer's
wait for its input to settle and the event manager's shorter header rules (both on their first
attempt, flows of 78 and 117 s). Each was made by its own target
(``make build/pnr/<layout>/layout.json build/pnr/<layout>/equivalence.done``), with PNR_THREADS=2,
two at a time, while other runs loaded the machine to between 15 and 100. All of them, comb's
below included, were made with 50 ps of clock uncertainty for setup and for hold. The layouts
of evt_mgr, cfg, road_enc_b2, link_rx, out, ssid_map and comb were made from the RTL with this
round's repairs of those units, and the others from sources that differ from the shipped ones
only in assertions, which synthesis does not read. ssid_map was laid out again once its write
registers took the loader's write in a reset cycle (flow 177 s).

Each layout of this round passed on its first attempt but the data organizer's lane and comb (below).
The bank's first flow at 1,024 patterns was stopped during clock-tree synthesis, when the
machine ran short of memory, and the run in the table was started again from its synthesis.
The equivalence checks took 2 to 71 s, but 106 s for the bank and 349 s for dup. The largest
flows peaked at 6.4 GB (the bank) and 4.7 GB (dup), and the others at 3.3 GB or less.

=================  =======  ======  =========  ==========  ========  ========  ========  ===  ========  =====  ===========
Layout             Cells    Macros  Die um     WC setup    WC hold   BC setup  BC hold   DRC  Unrouted  Run s  Equivalence
=================  =======  ======  =========  ==========  ========  ========  ========  ===  ========  =====  ===========
eam_evt_mgr        34,790   0       87 x 87    477 / 0     74 / 0    1193 / 0  8 / 0     0    0         78     equal
eam_cfg            34,797   0       90 x 90    441 / 0     77 / 0    701 / 0   9 / 0     0    0         343    equal
eam_road_enc_b2    28,758   0       87 x 87    1130 / 0    76 / 0    1504 / 0  9 / 0     0    0         212    equal
eam_link_rx        2,792    0       31 x 31    883 / 0     48 / 0    906 / 0   9 / 0     0    0         41     equal
eam_data_org_lane  51,594   84      316 x 309  524 / 0     63 / 0    1252 / 0  10 / 0    0    0         179    equal
eam_ssid_map       218,600  24      416 x 416  158 / 0     48 / 0    1033 / 0  8 / 0     0    0         177    equal
eam_fit            228,229  0       346 x 346  206 / 0     66 / 0    1059 / 0  6 / 0     0    0         612    equal
eam_fit_const      162,340  0       281 x 281  272 / 0     69 / 0    1148 / 0  4 / 0     0    0         238    equal
eam_filter         63,033   0       188 x 188  585 / 0     61 / 0    1257 / 0  4 / 0     0    0         378    equal
eam_filter_const   54,954   0       167 x 167  826 / 0     73 / 0    1350 / 0  6 / 0     0    0         265    equal
eam_am_bank_p64    39,754   0       100 x 100  1254 / 0    71 / 0    1561 / 0  9 / 0     0    0         221    equal
eam_am_bank_p256   152,496  0       192 x 192  1012 / 0    61 / 0    1472 / 0  6 / 0     0    0         598    equal
eam_am_bank        531,579  2       354 x 354  510 / 0     61 / 0    1234 / 0  7 / 0     0    0         1444   equal
eam_out            7,596    4       64 x 64    425 / 0     76 / 0    691 / 0   8 / 0     0    0         117    equal
eam_dup            365,356  16      295 x 295  685 / 0     28 / 0    1336 / 0  1 / 0     0    0         2166   equal
=================  =======  ======  =========  ==========  ========  ========  ========  ===  ========  =====  ===========

These pass: all nets routed, no DRC violation, no negative slack at either corner, and the
routed netlist proved equal to its RTL. The bank's three layouts carry the usage counts (two
register-file tiles of the count RAM at 1,024 patterns, flops at the smaller sizes).

The bank at its full 1,024 patterns is laid out with its clock gates (383,308 cells by
synthesis). Its least setup slack (+510 ps at the slow corner) runs from the reset input to a
bus copy's valid register (``bcast_valid_r``), and its least hold slack (+7 ps at the fast
corner) from a match latch to its mask register within one pattern group. Without the gates,
in an earlier round, the bank had 434,877 cells after routing and +771 ps of setup slack at the
slow corner. The config keeps M5 off
the pin edges of the bank's two macros, as for comb and the data organizer's lane, because an
earlier layout without that keep-out routed with three violations left on M4 at a pin of one of
the count RAM's register files (an end-of-line rule, a spacing and a short to the supply).

The stub mapper passes with the usual hold margin, after two layouts of the RTL before it had
missed:

- The first met setup (+88 ps) and missed hold at the fast corner by 7 ps on two endpoints. The
  second, with 30 ps of hold margin, met hold and missed setup at the slow corner by 14 ps.
- A run of that RTL with the wider margin, stopped after global routing, named the path. It ran
  from the loader's ports (``i_table_write``, ``i_table_read``) through a lane's choice of who
  uses the map port to the enables of the map macros, with +6 ps of setup slack after the clock
  tree and +14 ps after global routing. Inputs arrive 50 ps after the clock edge, while at the
  slow corner the clock tree reaches the macros about 400 ps and the flops about 650 ps after
  it, so hold repair puts about 1 ns of buffers (at the slow corner) on every input path. On
  these paths the buffers sat in series with the port decision.
- The unit now registers the loader's writes and readback requests where they enter it. Only a
  stub lookup reaches the macros from an input port, so the token latency is unchanged, while
  a loader write and a readback take one cycle more. The layout has 44,372 fewer cells, most of
  them hold buffers. Its least setup slack (+269 ps) is on the reset input to a lane's first
  token register, and its least hold slack (+11 ps) between two of a lane's stage registers.
  Laid out with the ``ends`` bit in every stage and 50 ps of hold uncertainty, it has 225,930
  cells. Its least setup slack (+133 ps) is on the reset input to a lane's first token register
  (``token1_r``), which the hold buffers on the input paths lengthen, and its least hold slack
  (+7 ps) on a flop of a lane's lookup table that feeds itself.

dup's least hold slack (+0.9 ps at the fast corner) lies between two registers of
its FIFO's staging (``group_data_r`` to ``bypass_data_r``).

The data organizer's lane needed a second attempt. The first, from the usual config, routed
without DRC violations and was proved equal to its RTL, but it missed hold at the fast corner
by 6 ps (13 ps in total) from a head table's staged address register (``group_addr_r``)
through one inverter to the write address of its ``fakeregfile_128x64`` tile, whose hold time
is 50 ps. Hold repair had left every path 10 ps past zero after global routing, and routing
took at least 16 ps of that on this path, as at comb's macros. The config now repairs the
lane's hold 30 ps past zero, as comb's, and the second attempt passes (+10 ps at the fast
corner). The first attempt had 50,552 cells, +496 ps of WC setup slack and a flow of 635 s
under a load of about 100.

comb was laid out on the RTL before its road and table ports were registered, with its hold of
the road port for a waiting pattern readback and its one-cycle mark, at 50 ps of hold uncertainty (``eam_comb, hold 50``, by ``make
build/pnr/eam_comb/layout.json build/pnr/eam_comb/equivalence.done`` on three threads, flow
3,673 s, equivalence proved). It routed without DRC violations and met hold at both corners, but
missed setup at the slow corner by 172 ps (-1,243 ps in total) on paths from the road input
(``i_road``) through about 30 hold buffers to a pattern copy's staged write data
(``group_wdata_r``). After the clock tree (616 to 752 ps at the slow corner) 81,782 endpoints
fell short of the hold margin, and the flow's repair stopped at its cap with -426 ps left. The
hook's second repair closed them with 168,759 buffers in all. A second attempt with hold
repaired 10 ps past zero was ended by the kernel in global routing, when the machine ran out of
memory, and has no result. The rows below it are of earlier RTL at 20 ps of hold uncertainty.

comb's road beat, table writes and readback requests are now registered on entry, so the hold
buffers of those input paths end at a register. The first layout of that RTL, with the config
above, stopped in global routing after 41 minutes on congestion of up to 155% at the right edge
of the die, from (626, 362) to (671, 380) um. 302 of the 528 ``i_head_row`` pins stood there
with their input register and 8,115 hold buffers beside a register file of the road queue. Up
to then it met setup at the slow corner after the clock tree (+1.2 ps, from ``head_meta_r`` to
``sum_r``). The config now keeps comb's pins 8 tracks apart, so that each group of pins spreads
along its edge.

The second layout of that RTL (``eam_comb, inputs on entry``, by ``make
build/pnr/eam_comb/layout.json build/pnr/eam_comb/equivalence.done`` on three threads, flow
1,584 s) routed without DRC violations, met setup at both corners (+56 ps WC) and hold at the
slow corner, and was proved equal to its RTL. It misses hold at the fast corner on two
endpoints, by 5.2 ps and 0.02 ps (-5.17 ps in total), both a pattern copy's write data pin
(``wd_in``) fed from its staged write data register through one inverter and about 51 ps of
wire. There the macro's clock arrives 24 ps after the register's, and with the 50 ps hold time
of the macro and the 50 ps of uncertainty routing took the whole 30 ps of margin that hold
repair left on that path. The paths from ``i_road`` that failed setup in the layout before are
gone from the worst paths. The RTL that ships is this RTL with assertion changes only, which
synthesis does not read. This is the second attempt at this RTL, and no third was made. The
miss is listed in ``doc/known_issues.rst``.

comb was laid out whole with its abort registered, before that on the RTL without its abort
register, and twice on its first rebuild (lanes that issued a road's combinations in order,
before the windows, the deal by size and the registered head rows). The first rebuild's second
attempt routed without DRC violations and was proved equal (its check took 826 s), but missed
setup at the slow corner. The layout without the abort register (``eam_comb, earlier``) routed
without DRC violations too and was proved equal (about 850 s), but missed setup at the slow
corner and hold at both corners. comb now registers the abort on entry, and the config holds
its clock tree to 5% skew (``CTS_ARGS``). The layout with the registered abort (``make
build/pnr/eam_comb/layout.json build/pnr/eam_comb/equivalence.done``, PNR_THREADS=2) routed
without DRC violations, meets setup and hold at both corners and was proved equal (382 s).

That passing layout (``eam_comb, registered abort``) is three changes behind the RTL that ships. The merge then set its deadline
bit from the abort both at the end's decision and at the marker. Under the event manager's
abort, which stays high until comb reports, the first term added nothing (a planted fault that
cleared it survived), so comb now takes the bit from the abort at the marker alone and asserts
that the abort holds until then. That layout also predates the snapshot's five-parameter cut,
which comb does not read, and the merge's copies of its group for each lane. A layout after the
change of the deadline bit, from the same config on four threads (``eam_comb, deadline bit``),
did not route: 187 violations were left after detailed routing, 68 of them shorts on M6, in a
spot near (60, 560) um with more nets than tracks, and extraction then found 122 nets touching
others. Its flow took 2,374 s.

comb was then laid out with its cells spread further (``eam_comb, reset from input``), by
``make build/pnr/eam_comb/layout.json build/pnr/eam_comb/equivalence.done`` on three threads. At a placement density of 0.55 in place of 0.60 it routed without DRC
violations and was proved equal to its RTL (256 s), but it missed setup at the slow corner by
42 ps and hold at the fast corner by 6 ps:

- The setup miss (-76 ps in total) runs from the reset input (``i_rst_n``, with the
  constraints' 900 ps input delay) through five hold buffers and the reset's buffer tree across
  the die to the count stage's ``read_empty_r``.
- The hold miss (-15 ps in total) runs from a road buffer's address register
  (``group_addr_r``) to the write clock of its ``fakeregfile_128x64`` tile, whose hold time is
  50 ps at the fast corner.
- The tree reached its 77,899 sinks at 586 to 705 ps at the slow corner (118 ps of skew). After
  the tree 5,835 endpoints missed hold, and hold repair closed them with 45,978 buffers, and
  6,512 more after global routing.
- The flow took 1,134 s on a lightly loaded machine (clock-tree synthesis 477 s) and peaked at
  6.3 GB in detailed routing. The router reported 36 faults among cells, supplies and
  blockages that it does not count, the first a short on M5, and the DRC report lists none.

A first attempt at a density of 0.50 was stopped during hold repair after global routing, about
40 minutes into its flow. Its tree reached the sinks at 717 to 841 ps at the slow corner, about
100 ps later than at 0.60, and 8,840 endpoints missed hold after it. Hold repair stopped at
-703 ps after 44,528 buffers, because the rows beside the macros, where the fixes on the
inputs' paths want their cells, were full, and after global routing 6,674 endpoints still
missed hold, by up to 784 ps.

A third attempt took comb's reset from a register on entry, so that no path ran from the reset
input through the reset's buffer tree within one cycle. From the same config at 0.55 on four
threads it routed without DRC violations, met setup and hold at both corners (+55 ps WC setup,
+1 ps BC hold) and was proved equal to its RTL (``eam_comb, registered reset``, flow 1,515 s).
That RTL was not kept. comb left reset a cycle after the rest of the block with its outputs
untouched, so after a one-cycle reset its outputs of the cycle before the reset lived on into
the block's first cycle after it. The top-level test ``top_sweep_reset_large`` failed the event
manager's and the banks' assertions on that RTL. ``top_sweep_reset`` fails the same way on the
RTL with the reset taken from the input once a block added ahead of the testbench's stimulus
shifts its random draws and puts a one-cycle reset in a usage scan (``doc/known_issues.rst``),
so that failure need not have come from comb.

comb now resets its registers from ``rst_n_r`` and holds its outputs low from the first cycle of
reset through the second cycle after it (``doc/architecture.rst``). In its synthesized netlist
the reset input drives five cells. Two layouts were made of this RTL from the same config on four threads:

- The first (``eam_comb, hold margin 10``, by ``make build/pnr/eam_comb/layout.json
  build/pnr/eam_comb/equivalence.done``) routed without DRC violations and met setup at both
  corners, with +231 ps at the slow corner on a path from the road input (``i_road``) to a
  pattern copy's staged write enable. It missed hold at the fast corner by 2 ps on one endpoint,
  from a pattern copy's staged address register (``group_addr_r``) through one inverter to the
  address pin of a ``fakeram7_2048x39`` tile, whose hold time is 50 ps. Hold repair had left
  every path 10 ps past zero, and routing took 12 ps of that on this one, as it had taken 16 ps
  on a road buffer's address in the layout with the reset from the input.
- Its tree reached the 77,901 sinks at 589 to 699 ps at the slow corner (110 ps of skew). After
  the tree 4,919 endpoints missed hold, and hold repair closed them with 44,637 buffers, and
  2,144 endpoints with 20,504 more after global routing. The flow took 3,319 s while the machine
  was loaded to 40 to 70 (clock-tree synthesis 805 s) and peaked at 6.9 GB in detailed routing.
  Its equivalence check was ended by the kernel after 593 s, when the machine ran out of memory,
  and gave no answer.
- The config now repairs comb's hold 30 ps past zero (``HOLD_SLACK_MARGIN``). The second layout
  (``eam_comb``, by ``make build/try2/pnr/eam_comb/layout.json
  build/try2/pnr/eam_comb/equivalence.done OUT=build/try2``, the same targets in a second build
  folder) passes. It routed without DRC violations and was proved equal to its RTL (327 s).
  Its least setup slack at the slow corner (+121 ps) lies on a path from the road valid
  (``i_road_valid``) to a pattern copy's staged write data, and its least hold slack at the fast
  corner (+11 ps) on that staged write data into its RAM macro.
- The tree was the same as in the first. After it 36,320 endpoints fell short of the wider
  margin, and hold repair closed them with 77,660 buffers, and 3,670 endpoints with 27,773 more
  after global routing, so the layout has 39,503 cells more than the first.
- Its first two runs of clock-tree synthesis were ended by the kernel when the machine ran out
  of memory, and the flow was resumed there from the first run's placement with the same config.
  The run time (1,516 s) is the sum of the flow's own step times, with clock-tree synthesis at
  424 s, and the flow peaked at 7.1 GB in detailed routing.

==========================  =======  ======  =========  ==========  ===========  ========  ==========  ===  ========  =====  ===========
Layout                      Cells    Macros  Die um     WC setup    WC hold      BC setup  BC hold     DRC  Unrouted  Run s  Equivalence
==========================  =======  ======  =========  ==========  ===========  ========  ==========  ===  ========  =====  ===========
eam_comb, inputs on entry   638,053  232     671 x 671  56 / 0      55 / 0       513 / 0   -5 / -5     0    0         1584   equal
eam_comb, hold 50           631,832  232     671 x 671  -172 / -1243 62 / 0       420 / 0   1 / 0       0    0         3673   equal
eam_comb                    516,579  232     671 x 671  121 / 0     61 / 0       553 / 0   11 / 0      0    0         1516   equal
eam_comb, hold margin 10    477,076  232     671 x 671  231 / 0     37 / 0       604 / 0   -2 / -2     0    0         3319   no answer
eam_comb, reset from input  466,623  232     671 x 671  -42 / -76   21 / 0       535 / 0   -6 / -15    0    0         1134   equal
eam_comb, registered reset  462,423  232     671 x 671  55 / 0      25 / 0       1065 / 0  1 / 0       0    0         1515   equal
eam_comb, registered abort  500,980  232     671 x 671  126 / 0     35 / 0       573 / 0   7 / 0       0    0         3984   equal
eam_comb, deadline bit      -        232     671 x 671  -           -            -         -           187  -         2374   -
eam_comb, earlier           547,106  232     671 x 671  -49 / -187  -11 / -174   557 / 0   -9 / -33    0    0         1433   equal
eam_comb, first rebuild     383,591  80      601 x 601  -57 / -775  31 / 0       504 / 0   1 / 0       0    0         2971   equal
==========================  =======  ======  =========  ==========  ===========  ========  ==========  ===  ========  =====  ===========

- Without the register, setup missed by 49 ps on paths from the abort input (``i_abort``, with
  the constraints' 900 ps input delay) through each lane's decode of its slot's abort to the
  lane's read register. With the abort registered the least setup slack at the slow corner
  (+126 ps) lies on the path from the fitters' ready (``i_comb_ready``) to the end queue's
  count (``u_ends.stored_r``).
- Without the skew limit, hold missed by 11 ps at the slow corner and 9 ps at the fast one,
  from the windows' register-file outputs to the merge's beat registers. The tree had kept
  within its default limit of 10% of the period and reached the macros' clock pins well before
  the flops they feed (434 against 705 ps on the worst path). After the tree 19,073 endpoints
  missed hold, and hold repair stopped at its buffer limit after 95,599 buffers.
- With the limit at 5% (139 ps) the tree reaches its 77,839 sinks at 619 to 720 ps at the slow
  corner (101 ps of skew). After the tree 7,433 endpoints missed hold, and hold repair closed
  them with 63,685 buffers, and 26,670 more after global routing. The least hold slack (+7 ps
  at the fast corner) lies on a pattern copy's staged write data into its RAM macro. Macro
  columns with a branch of the tree of their own were not needed and were not tried.
- Clock-tree synthesis took 2,212 s of the 3,984 s, with a peak of 7.4 GB while the machine ran
  short of memory. The first run of this layout was stopped by the kernel during clock-tree
  synthesis when the machine ran out of memory. The flow was then resumed at clock-tree
  synthesis from that run's placement, with the same config, and the run time is the sum of the
  flow's own step times.
- The first rebuild missed by 57 ps (775 ps in total over its failing endpoints), on paths from
  its head-row input (``i_head_row``) through the count stage's mask of the pattern's
  superstrips and the sum of their stub counts into ``sum_r``. The head rows have since been
  registered on entry to comb.

The synthesis of each layout is part of ``make pnr`` and is not listed.

Clock gates
-----------

The bank clocks its pattern groups, bus copies, match latches, flags and scan buffer through
clock gates. Each is an instance of the kit's integrated clock gate (``ICGx1_ASAP7_75t_R``) in
``eam_clock_gate``, four for each group of 64 patterns and one for the scan buffer, so the bank
has 5 gates at 64 patterns, 17 at 256 and 65 at 1,024. Synthesis keeps these instances as
written and adds no gates of its own. The platform's config bars the gate cells from use, and
``pnr/config.mk`` frees them again (``DONT_USE_CELLS`` keeps the rest of the platform's list), so
that the router can size them. The clock tree builds a branch behind each gate and balances it
against the registers on the free-running clock. Neither the tree nor timing repair copied a
gate in these layouts. Each routed netlist holds as many gates as its synthesis, which
``pnr/report.py`` checks, and the equivalence checker pairs each gate cell with its instance in
the RTL, so a copy would leave the check without a proof.

The flow times a clock-gating setup and hold check at the enable and the test input of every
gate. ``pnr/signoff.tcl`` writes the least slack of these checks at each corner into
``6_signoff.rpt``, with the insertion delay at the slow corner of the registers behind a gate
and of those on the free-running clock, and ``layout.json`` carries them (``clock_gates``).
Synthesis times the setup check alone, in ``gates.rpt`` beside each unit's reports.

The figures below are from the layouts of the table above, in ps. Insertion delay is the range
of clock arrival at the registers' clock pins at the slow corner after routing, with the
number of registers. Hold repair gives the endpoints that missed hold and the buffers added,
after the clock tree (by the flow's repair, then by ``pnr/hold_repair.tcl``) and again after
global routing.

=================  =====  ==============  ==============  ====================  ======================  ========================  ==================
Layout             Gates  Gates WC        Gates BC        Free clock            Behind gates            Hold after tree           Hold after routing
                          setup / hold    setup / hold
=================  =====  ==============  ==============  ====================  ======================  ========================  ==================
eam_am_bank_p64    5      1290 / 105      1592 / 41       192 to 204 (1,407)    192 to 212 (5,628)      6,943 / 6,128 + 3,845     11 / 386
eam_am_bank_p256   17     1135 / 123      1527 / 39       268 to 286 (4,489)    274 to 296 (22,512)     26,374 / 24,330 + 8,826   283 / 1,514
eam_am_bank        65     696 / 242       1327 / 84       471 to 492 (558)      468 to 499 (90,048)     87,780 / 86,623 + 16,611  1,263 / 7,341
=================  =====  ==============  ==============  ====================  ======================  ========================  ==================

We laid the bank out at 256 patterns with its gates as soon as the first complete RTL of the
gates was in, before the rest of the closure (``make
build/pnr/eam_am_bank_p256/layout.json build/pnr/eam_am_bank_p256/equivalence.done
PNR_THREADS=4``, in a build folder of its own, on a copy of the RTL equal to that of the commit
that added the gates). It passed, and a later layout of the same RTL, with the same constraints,
gave the same netlist and slacks. What it showed:

- Skew. The branches behind the gates are balanced with the free-running clock to within the
  tree's own spread. At the slow corner the registers behind gates are clocked 275 to 297 ps
  after the clock input and the free-running ones 268 to 285 ps, so a free register launches
  at most 29 ps before a gated one captures. After the tree, before routing, the tree gave 298
  to 313 ps (15 ps of skew).
- Hold repair. After the tree 954 endpoints missed hold, the worst by 287 ps on the
  registered end of event from its input, and repair added 4,322 buffers. After global routing
  185 endpoints missed by up to 10 ps, one of them the test input of a latch gate, and 1,576
  more buffers closed them. The bank without gates had 123,180 cells after routing against
  124,019 with them.
- Cloning. Synthesis gave 17 gates and the routed netlist holds 17, sized up to
  ``ICGx8DC_ASAP7_75t_R`` (14) and ``ICGx6p67DC_ASAP7_75t_R`` (3). The clock tree and repair
  were left at the config's settings, since neither copied a gate.
- Equivalence. The routed netlist was proved equal to its RTL in 142 s, each gate cell paired
  with its instance in the reference.

The least setup slack at the slow corner (+884 ps, against +1,107 ps without gates) runs from
the reset input to the register of the loader's write group (``write_group_r``). Before that
RTL was in, a copy of the bank with gates on its pattern groups, latches and flags alone was
laid out by the same target to try the config. It passed in 480 s of flow and was proved
equal, with 12 gates before and after the layout.

Notes
-----

- The clock keeps 50 ps of uncertainty for setup and for hold. After the clock tree the routed
  skew is part of the arrival times, so on hold the uncertainty is the margin for extraction,
  variation and the RAM macros, whose hold checks at both corners come from their single
  typical corner.
- Hold is repaired with 10 ps of margin (``HOLD_SLACK_MARGIN``). Without it, flops of the
  configuration counters that feed themselves were left 1.3 ps short at the fast corner. comb's
  hold and the data organizer lane's are repaired with 30 ps, because routing took 12 ps and
  more of the margin at their macros' address pins.
- After the clock tree the flow's hold repair stops once it has added buffers for a fifth of
  the instances. ``pnr/hold_repair.tcl`` (``POST_CTS_TCL``) then repairs hold again, with a cap
  of half the instances, wherever the worst hold slack is still under the repair margin. This
  closes ``eam_out``, where the flow's repair found 1,043 endpoints short by up to 152 ps and
  stopped at its cap of 1,031 buffers (1,027 added). The hook added 1,667 more and left +10 ps,
  and the routed layout has +9 ps at the fast corner. Every layout of this round but link_rx
  and dup reached the flow's cap and was closed by the hook.
- After macro placement ``pnr/macro_pins.tcl`` moves each RAM macro sideways by less than one
  M5 pitch, so that no M5 track crosses a signal pin. Without it the router dropped vias onto
  the narrow pins of ``fakeregfile_128x64``, whose landings came too near the macro's own supply
  stripes, and the output unit was left with 682 violations (``make pnr``).
- The fitter and its constants share the seven constant sets as about 21,000 ports, three times
  the pin sites of a die sized by their cells. The flow stopped at pin placement (21,421 pins
  for 6,768 sites on ``eam_fit_const``), so the config sizes their die at 15% utilization and
  puts a pin on every track of the edge. In the block the two sit side by side and these nets
  never reach a pin. The filter and its constant store share the seven filter sets as 7,609
  ports in the same way and are laid out by the same rule.
- The stub mapper's 24 map macros spread it over a die of 480 um at the usual 45%
  utilization. Its clock tree was so deep there (about 380 ps at the fast corner) that hold
  repair ran out of buffers on paths from its inputs and left one endpoint 5 ps short at the
  fast corner. The config lays it out at 60% utilization, on a die of 416 um.
- The slack is read from ``reports/.../6_signoff.rpt``, which ``pnr/signoff.tcl`` writes for each
  corner after the final extraction, because the flow's own reports give the worst over all
  corners.

Synthesis
---------

``make synth`` synthesizes every unit at its large-build size as its own top, the whole small
build, and the whole large build with the bank's timing model for its 16 instances, all at
2,777 ps at the slow corner. The estimate places the cells roughly, adds the clock tree and
buffers wide nets, and decides. The netlist's own timing takes the clock as ideal and wire loads
from the area, and is listed beside it. Figures are in ps.

================  =========  =========  ========  ======  =============  ======
Run               Cells      Registers  Estimate  Levels  Netlist's own  Wall s
================  =========  =========  ========  ======  =============  ======
eam_am_bank       383,308    90,604     +211      8       +917           86
eam_top_small     1,851,963  392,471    +21       4       -100           450
eam_top_large     1,800,143  325,051    +74       53      -183           493
eam_road_enc      134,810    24,378     +133      1       +430           11
eam_comb          353,905    77,642     +31       7       +71            39
eam_cfg           24,259     5,136      +49       8       +590           2
eam_evt_mgr       23,638     3,385      +15       38      +42            17
eam_data_org      118,778    25,144     +793      21      +628           15
eam_ssid_map      143,247    34,449     +316      2       +951           6
eam_fit           122,849    13,934     +174      45      +115           62
eam_filter        35,686     5,983      +285      44      +191           11
eam_fit_const     79,204     21,248     +626      16      +627           11
eam_filter_const  26,840     7,700      +1027     9       +981           7
eam_dup           272,747    43,979     +17       30      +447           153
eam_link_rx       2,169      397        +368      2       +490           0
eam_out           3,535      862        +414      2       +641           2
================  =========  =========  ========  ======  =============  ======

The units were each taken by their own target (``make build/synth/<unit>/summary.json``) and the
whole builds by theirs (SYNTH_THREADS=2 or 3). The rows of comb, cfg, evt_mgr, data_org, link_rx,
out, road_enc, ssid_map and both whole builds were made again on the RTL that ships
(SYNTH_THREADS=1 for the units, data_org's at the default of 2, and 2 and 3 for the whole builds,
while other runs shared the machine). The bank and the data organizer were synthesized again by
their targets once the bank gated its clocks and the broadcast carried the bank enables. The
bank's least slack by the estimate runs from the reset input to a match latch behind a gate
(``g_group[5].latch_r``). The bank's 65 gate cells are kept as written, and the least slack at
their enable and test inputs is +1,263 ps (``gates.rpt``).

Levels are those of the estimate's worst path. The whole large build's least slack by the
estimate is +74 ps, from dup's fill valid bits to its resolve stage's count (53 levels), and the
whole small build's +21 ps, from the reset input to a stub ready (4 levels). Synthesis trades
spare time for area, so a unit's estimate near zero (evt_mgr +15 ps, comb +31 ps, dup +17 ps)
says that the unit met the clock, not how deep its logic is. out was synthesized again with
the trailer's wait for its event's input to settle (13 more registers).

The netlist's own timing misses in both whole builds, where the area wire loads of a die of
several square millimetres make every long net slow without the buffer trees that the estimate
adds. The large build misses by 183 ps inside dup, from its fill valid bits to its resolve
stage's count (51 levels), and the small build by 100 ps inside a fitter, from a coordinate copy
(``z_r``) to a stage-2 product (47 levels). The event manager's paths are not among the 20 worst
endpoints of either build, which end at -9 ps in the large build and at -52 ps in the small
build. The event manager alone has +42 ps in its own timing (46 levels) and +15 ps by the
estimate.

The event manager's header rules led both whole builds before, with -329 ps (large) and
-432 ps (small) on the RTL before the shorter chain and -368 and -135 ps in the release before.
The chain had 43 to 49 levels in every run, and its own timing in the small build moved by more
than 400 ps with RTL changes that left it as it was, because its first nets and some later ones
have 18 to 134 loads. The header rules now hand fewer facts from layer to layer, pick the
opening and restores at once, and share the jump slot's loads with a copy (``doc/architecture.rst``).
Earlier runs missed by 244 ps (inside dup) and 592 ps in the large build and by 427 ps and
910 ps (inside comb) in the small build.

fit and fit_const were synthesized again after the five-parameter sets were added. The fitter's
least slack in both timings lies in the products of stage 2, as before. While the kind selected
the cut ahead of its compare with the open value, the estimate's least slack was on the path
from the combination input to ``cut_open_r`` (+154 ps, 16 levels), so both cuts are now compared
first and the kind selects the result. The constant store's least slack is on the readback, from
the read address to ``rdata_r``.

The filter's least slack lies in the half products of stage 2 in both timings, as the
fitter's, from a seed coordinate copy (``seed_a_r``) to a half product (44 levels by the
estimate). Its constant store's lies on a loader write into the coefficient flops by the
estimate and on the readback in the netlist's own timing. With the filter's register and veto
counter, cfg's estimate is +79 ps in the last run (+189 ps before them), on the path from the
reset input through its buffer tree to the write ready of the AXI port (3 levels), which the constraints'
input and output delays leave 977 ps of the cycle.

comb is +31 ps by the estimate (from a lane's road input to its pending count per slot,
``slot_pending_r``, 7 levels) and +71 ps in the netlist's own timing (inside its count stage, from
``pair_r`` to ``others_r``, 37 levels), with its abort, its reset, its road port and its table
ports registered on entry. Its run took 70 s. It
has 353,905 cells and 232 macros (32 ``fakeram7_2048x39``, 96
``fakeregfile_128x64``, 80 ``fakeregfile_32x46`` and 24 ``fakeregfile_64x64``), against 771,860
cells and 128 macros with its windows in flops and its pending counts summed over the road
buffers, and 276,262 cells on the first rebuild. Three changes took it there. The windows moved
into register files (389,056 cells), the lanes keep their pending counts per slot and drop the
bit per written stub position, and each walker reads the buffer at its pointer into registers
before the list search. Before the last, the netlist's own timing missed by 39 to 110 ps in a
walker, from its pointer through the 32-way row read and the list cut to the staged list.

comb's merge keeps a copy of its group for each lane and a copy of the group's window row for
the window RAMs of each lane, 60 flops in all, where one group register drove the windows of
every lane before. A lane's group copy is zero and its row copy holds while the lane is idle,
which keeps them apart, and comb's netlist holds all 60 beside ``group_r``. Two forms were tried
first:

- Copies kept apart by their reset values alone left 13 of the 40 group copies, because the
  flops of one bit with equal reset values were joined.
- Group copies kept apart by the idle lanes, with the RAMs' read addresses on them as well,
  missed by 252 ps in comb's own timing, from a lane's copy through its shown row and the
  merge's decision back to the group (24 levels). The copy's inverter drove 26 loads of
  115 fF in all, which took 765 ps without a buffer tree.

Before the road encoder took a copy of the mask address for each group
of four banks, one inverter drove the address input of all 16 banks' timing models (1,616 ps on
that net without the buffer tree that the estimate adds), and that path missed by 362 ps. Each
copy now drives four banks through its own inverter. These are listed in
``doc/known_issues.rst``.
