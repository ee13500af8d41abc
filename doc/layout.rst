Layout
======

The block is laid out on ASAP7 with the stock OpenROAD-flow-scripts flow, from one config
(``pnr/config.mk``) and the synthesis constraints (``syn/constraints.sdc``): one clock at
2,777 ps, with separate minimum (50 ps) and maximum (900 ps) delays on every input and output.
Each layout is synthesized at its own size, then placed, routed and timed at the slow (WC, SS
0.63 V 100 C) and the fast (BC, FF 0.77 V 25 C) corner. The RAM macros read their single typical
Liberty corner at both. ``make pnr`` runs every layout, and ``make eqcheck`` proves each routed
netlist equal to its RTL at the same parameters.

What is laid out
----------------

The large build is far past 40,000 cells (one bank alone has 404,000), so we lay out units.
Units under 40,000 cells at their large-build size are laid out at that size. The bank is laid
out at 64 patterns and the road encoder at the size of the small build, because with 16 banks
its 16,384 flag inputs need more pins than a die of its area holds. The other units past 40,000
cells are not laid out yet (see below).

=====================  ================  ========================================
Layout                 Top               Parameters
=====================  ================  ========================================
``eam_evt_mgr``        ``eam_evt_mgr``   large-build size
``eam_cfg``            ``eam_cfg``       large-build size (16 banks of 1,024 patterns, 4 lanes)
``eam_am_bank_p64``    ``eam_am_bank``   64 patterns in place of 1,024
``eam_road_enc_b2``    ``eam_road_enc``  small-build size (2 banks of 1,024 patterns)
``eam_out``            ``eam_out``       large-build size, four ``fakeregfile_128x64``
``eam_link_rx``        ``eam_link_rx``   large-build size
=====================  ================  ========================================

A layout passes when every net is routed, the router reports no DRC violation, no setup or hold
slack is negative at either corner on the extracted layout, and the equivalence checker proves
the routed netlist equal to the RTL.

Results
-------

All figures are from ``make pnr`` with one thread per layout. Cells are the routed standard
cells without taps and fill (synthesis gave fewer, before buffering, hold repair and the clock
tree). Slack is worst and total, in ps, at the slow (WC) and fast (BC) corner.

=================  ======  =========  ========  ========  ========  ========  ===  ========  =====  ===========
Layout             Cells   Die um     WC setup  WC hold   BC setup  BC hold   DRC  Unrouted  Run s  Equivalence
=================  ======  =========  ========  ========  ========  ========  ===  ========  =====  ===========
eam_evt_mgr        32,086  87 x 87    298 / 0   47 / 0    1367 / 0  10 / 0    0    0         241    equal
eam_cfg            28,249  88 x 88    620 / 0   59 / 0    781 / 0   16 / 0    0    0         161    equal
eam_am_bank_p64    26,330  92 x 92    1472 / 0  39 / 0    1658 / 0  9 / 0     0    0         174    equal
eam_road_enc_b2    23,566  86 x 86    1064 / 0  43 / 0    1477 / 0  8 / 0     0    0         182    equal
eam_out            5,335   63 x 63    680 / 0   48 / 0    811 / 0   11 / 0    0    0         132    equal
eam_link_rx        4,615   41 x 41    278 / 0   46 / 0    619 / 0   10 / 0    0    0         83     equal
=================  ======  =========  ========  ========  ========  ========  ===  ========  =====  ===========

Every layout is routed without violations, meets setup and hold at both corners, and its routed
netlist is proved equal to its RTL (``make eqcheck``, the checker exits with 0).

With the clock's full 50 ps of uncertainty on hold as well as setup, ``eam_out`` missed hold at
the fast corner by 5 ps over 219 endpoints, because hold repair stopped at the flow's buffer
limit. The constraints now keep 50 ps for setup and 20 ps for hold, since period jitter does not
count in a check between launch and capture on one edge.

Notes
-----

- Hold is repaired with 10 ps of margin (``HOLD_SLACK_MARGIN``). Without it, flops of the
  configuration counters that feed themselves were left 1.3 ps short at the fast corner.
- After macro placement ``pnr/macro_pins.tcl`` moves each RAM macro sideways by less than one
  M5 pitch, so that no M5 track crosses a signal pin. Without it the router dropped vias onto
  the narrow pins of ``fakeregfile_128x64``, whose landings came too near the macro's own supply
  stripes, and the output unit was left with 682 violations (``make pnr``).
- The slack is read from ``reports/.../6_signoff.rpt``, which ``pnr/signoff.tcl`` writes for each
  corner after the final extraction, because the flow's own reports give the worst over all
  corners.

Not laid out
------------

- The bank at 1,024 patterns (404,000 cells), the road encoder at 16 banks (130,000), the
  stub mapper (143,000) and the data organizer (85,000, with 504 RAM macros at four lanes).
- The fitter (104,000) and its constants (79,000), which have no size to reduce.
- The combiner and the duplicate remover, whose synthesis at large-build size did not finish
  on the shared machine.
- The whole small build, which holds two full banks (800,000 cells).
