Interface specification
=======================

Etsch-AM takes six layer streams of stubs, finds the roads of its pattern
banks that the stubs match, fits the stub combinations of each road and sends
the surviving tracks with one trailer per event. This document specifies what
is seen at the ports and registers. It is complete enough to write the
reference model and the top-level tests from it. Formats and numbers that the
RTL shares are also defined in ``rtl/eam_pkg.sv``, and the register header for
software is ``sw/eam_regs.h``.

Everything runs on one clock (``i_clk``, 360 MHz in the target technology)
with one synchronous active-low reset (``i_rst_n``). Times are given in cycles
of this clock.

Builds
------

.. list-table::
   :header-rows: 1

   * - parameter
     - large build
     - small build
     - meaning
   * - ``BANKS``
     - 16
     - 2
     - pattern banks
   * - ``PATTERNS_PER_BANK``
     - 1,024
     - 1,024
     - patterns per bank (a power of two; smaller values serve proofs and layout)
   * - ``LANES``
     - 4
     - 2
     - combination lanes and fitters
   * - ``COMB_CAP``
     - 512
     - 256
     - combinations per event

Both builds have the same ports, formats and latency. Road IDs run from 0 to
``BANKS * PATTERNS_PER_BANK - 1``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - description
   * - ``i_clk``
     - in
     - 1
     - clock
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_test_mode``
     - in
     - 1
     - opens every clock gate of the banks (scan test), held low in operation
   * - ``i_stub_tvalid``, ``o_stub_tready``
     - in, out
     - 6
     - layer streams, one bit per layer
   * - ``i_stub_tdata``
     - in
     - 6 x 32
     - layer beats
   * - ``i_stub_tuser``
     - in
     - 6 x 2
     - beat type
   * - ``i_stub_tlast``
     - in
     - 6
     - last beat of an event (the CRC beat)
   * - ``o_trk_tvalid``, ``i_trk_tready``
     - out, in
     - 1
     - track stream
   * - ``o_trk_tdata``
     - out
     - 64
     - record and trailer beats
   * - ``o_trk_tuser``
     - out
     - 2
     - beat type
   * - ``o_trk_tlast``
     - out
     - 1
     - trailer beat
   * - ``i_ld_tvalid``, ``o_ld_tready``
     - in, out
     - 1
     - loader stream
   * - ``i_ld_tdata``
     - in
     - 128
     - loader beat
   * - ``i_ld_tlast``
     - in
     - 1
     - ignored
   * - ``i_axil_*``, ``o_axil_*``
     - 
     - 12-bit address, 32-bit data
     - AXI4-Lite slave (AW, W, B, AR, R channels; PROT ignored)

All streams follow AXI4-Stream rules: a beat moves in a cycle where TVALID and
TREADY are both high, and a source that raised TVALID holds it and its data
until the beat moves.

The stub streams never see backpressure. ``o_stub_tready`` is low only during
reset.

Layer stream
------------

An event on a layer is a header beat, any number of stub beats, a count beat
and a CRC beat. TUSER gives the type of every beat and TLAST marks the CRC
beat.

.. list-table::
   :header-rows: 1

   * - TUSER
     - beat
     - TDATA
   * - 0
     - header
     - [15:0] event ID, [31:16] ignored
   * - 1
     - stub
     - [31:20] module ID, [19:10] phi strip, [9:5] z strip, [4:0] bend (signed)
   * - 2
     - count
     - [15:0] number of stub beats sent in the event, [31:16] ignored
   * - 3
     - CRC
     - [31:0] CRC-32 of the header, stub and count beats

The CRC is CRC-32 of IEEE 802.3 in its usual reflected form (initial value
0xFFFFFFFF, final XOR 0xFFFFFFFF, the same as ``zlib.crc32``). Each beat enters
as four bytes, least significant byte first. It covers the header that
started the event, the stub beats before the count and the count beat.
Duplicate headers and dropped framing errors are not part of it.

Framing
~~~~~~~

Outside an event, a header beat starts one. Inside an event, stub beats may
follow, then the count beat, then the CRC beat with TLAST, which ends the event
on the layer. The following beats are framing errors. Each is dropped and
counted in one class, and the framing state does not change.

* A stub, count or CRC beat outside an event is counted as outside an event.
  After the layer was closed by an abort (input deadline or soft flush) such
  beats up to the next header are counted as late beats instead.
* Inside an event, a stub after the count, a CRC beat that does not follow a
  count beat, a second count beat, TLAST on a beat other than CRC, or a CRC
  beat without TLAST is a bad beat. The layer is invalid for the event.

A header beat is never a framing error. A header inside an event is handled by
the header rules below.

These rules hold for every sequence of beats, at any rate. Whatever a link
sends (headers on every beat, frames without count and CRC beats, a late layer
that joins several events in a row), the kept stubs of each accepted event
reach the event whole, in order, and in no other event.

The first 128 stubs of an event on a layer are kept. Later stubs are dropped,
the event's status gets the overlong bit, and the layer's overlong counter
counts the event once. The layer stays valid. The count check compares the
count beat with every stub beat received, kept or not. A wrong count and a
wrong CRC are counted in their own classes, and either makes the layer invalid
for the event.

Events and slots
----------------

The block tracks up to eight events at once, one per slot. An event opens
with its first accepted header on any layer, and that cycle is its opening
(``T_open``). Every time in the event's life is measured from ``T_open``.
Records leave in opening order, and every accepted event yields exactly one
trailer.

Each layer remembers its last ID, which is the agreed ID of the last event it
entered (never the ID of a corrupted header). The block keeps the expected ID
of the next new event, the agreed ID and cycle of the last opening, and the
last refused ID. IDs compare modulo 2\ :sup:`16`, and "up to eight behind"
means that ``(last - id) mod 65536`` lies in 0 to 8.

An event awaits a layer while its input is open, the layer is live in the
event's snapshot, and the layer has neither joined nor been closed on it.

Header rules
~~~~~~~~~~~~

A header is handled by the first of these rules that applies. Headers of
several layers in one cycle are handled in layer order, 0 first.

0. **Dead layer.** The layer is set in the dead-layer register. A layer inside
   an event first leaves it without a trailer (missing trailer, invalid), as
   in rule 1. The header is dropped (dead header) and the layer drops beats
   until its next header.
1. **Inside an event.** If the header carries the event's agreed ID, or the ID
   by which the layer entered, it is a duplicate. It is dropped (duplicate
   header) and the layer stays in the event. Any other ID makes the layer
   leave the event without a trailer (missing trailer, invalid) and the header
   goes on to the next rules.
2. **Join.** An open event awaiting the layer has this agreed ID. The layer
   joins it, and older events that still await the layer are closed on it
   (skipped, invalid).
3. **Restore.** The newest open event was opened by a jump, no second layer
   has joined it, it awaits this layer, and the header carries the ID that was
   expected before the jump. The event takes this ID as its agreed ID and loses
   its jump flag, its opening layer is invalid with an ID mismatch, the
   expected ID becomes this ID plus one, and the layer joins.
4. **Stale.** The ID equals the layer's last ID, or it equals or is up to
   eight behind the last opened ID while that opening is less than 144 cycles
   old. The header is dropped (stale header) and the layer drops beats until
   its next header.
5. **Next.** The ID equals the expected ID. If an event awaits the layer and
   the last opening is less than 100 cycles old, rule 6 applies instead.
   Otherwise the events that await the layer are closed on it (skipped) and a
   new event opens.
6. **Corrupted.** An event awaits the layer. The layer joins the oldest such
   event with an ID mismatch and is invalid for it.
7. **Jump.** A new event opens with the ID-jump status bit, and the expected
   ID becomes this ID plus one.

Beats dropped until the next header after a dead, stale or refused header are
counted in no class.

After reset no layer has a last ID and there is no last opening. The first
header that reaches rule 5 after reset is taken as carrying the expected ID,
so the first event opens without the ID-jump bit.

A restore also makes the restored ID the last opened ID and the opening
layer's last ID. It counts an ID mismatch on the opening layer, and the ID
jump counted at the opening stays counted.

The window of rule 4 lets a layer that resends its event, or a late layer
after a flush, be dropped without losing later events. A real jump backwards
that comes later than 144 cycles after the last opening opens a new event. The
guard of rule 5 keeps a header that was corrupted into the next ID from
opening the next event early.

Opening and refusal
~~~~~~~~~~~~~~~~~~~

An opening takes the next slot in round-robin order. The header is refused
instead when that slot is still busy or the run bit is clear. A slot is busy
from its opening up to and including the cycle in which its trailer is taken,
so a header can open an event in it from the next cycle on. A refused header
is counted (refused header on the layer, refused events), the layer drops
beats until its next header, the expected ID becomes the ID plus one, and the
ID becomes the last refused ID. A later header with the last refused ID is
refused too, where it would open an event, while no open event has that ID. A
refused rule-5 header still closes the events that await the layer (skipped).

At the opening the event takes a snapshot of the threshold registers
(majority, dead layers, bank enable, the two chi-square cuts, duplicate
threshold, output latency, the four deadlines, the usage settings and the
filter enable) as they were at the start of the opening cycle. A register write in the same cycle applies from the next
opening on. Every stage uses the snapshot of the event that it works on.

Input close and validity
~~~~~~~~~~~~~~~~~~~~~~~~

A layer leaves an event by its trailer, by a later header, or by an abort. At
``T_open`` plus the input deadline, every layer still in the event is closed
(missing trailer, invalid, input-deadline status bit), and every live layer
that never joined is skipped (invalid). An input deadline of 0 acts as 1. The
event's input closes when every live layer has left or been skipped, or else
with a soft flush or with its trailer (see Output timing).

A layer is valid for an event when it joined, left by a trailer with a right
count and CRC and no bad beat, and the broadcast of its stubs did not overflow.
Each layer queues up to 504 stored stubs for the banks, across the events
waiting to be matched. A stub stored while 504 are queued is not broadcast,
nor are the layer's later stubs of that event, and the layer is invalid for
the event (FIFO overflow status bit, broadcast overflow counted once per event
and layer). Such a stub stays stored, so its stub number is used.
The trailer's invalid-layer mask holds the live layers that are not valid.
Dead layers are neither valid nor in the mask. Invalid layers are treated like
dead layers for the event from the match on.

Data rules
----------

Superstrips
~~~~~~~~~~~

Each layer has a module map of 4,096 entries, indexed by the module ID.

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 47
     - ``in_sector``
     - module belongs to the sector
   * - 46:37
     - ``phi_low``
     - lowest strip of the sector window on the module
   * - 36:27
     - ``phi_high``
     - highest strip of the window
   * - 26:17
     - ``ss_base``
     - superstrip of the window's first strip
   * - 16:14
     - ``phi_shift``
     - phi superstrip width is 2\ :sup:`phi_shift` strips
   * - 13:11
     - ``z_shift``
     - z superstrip width is 2\ :sup:`z_shift` strips (0 to 5; 6 and 7 act as 5)
   * - 10:5
     - ``phi_pos``
     - module phi position in the sector
   * - 4:0
     - ``z_pos``
     - module z position in the sector

With ``zbits = 5 - z_shift``, the superstrip of a stub is::

   ss = ss_base + ((((strip - phi_low) >> phi_shift) << zbits) | (zstrip >> z_shift))

computed without overflow. A stub is discarded (sector class) when
``in_sector`` is clear, the strip lies outside ``phi_low`` to ``phi_high``,
or ``ss`` exceeds 1,023. Its fit coordinates are ``phi = {phi_pos, strip}``
(16 bits) and ``z = {z_pos, zstrip}`` (10 bits).

Each layer has a hot-strip mask of 1,024 bits. A stub whose superstrip is set
in the mask is dropped (hot class). A stub whose 32-bit word equals a stub
already accepted on the layer in the same event is dropped (duplicate class).
The checks run in this order, and a dropped stub does not count as accepted.

Stub store and lists
~~~~~~~~~~~~~~~~~~~~

The stubs kept on a layer are numbered 0 to 127 in the order they are stored.
At most eight stubs are stored per superstrip and event. Later ones are
dropped (superstrip-cap class, superstrip-cap status bit), are not broadcast,
and cannot be used by a road. Within a superstrip, stubs are used newest
first.

Matching
~~~~~~~~

A pattern has six 12-bit layer words and a loaded bit. A layer word holds a
superstrip in bits 9 to 0 and a don't-care code in bits 11 and 10.

.. list-table::
   :header-rows: 1

   * - code
     - a stub superstrip ``s`` matches when
     - superstrips used by comb
   * - 0
     - ``s == ss``
     - ``ss``
   * - 1
     - ``s[9:1] == ss[9:1]``
     - ``ss & ~1`` and ``ss | 1``, ascending
   * - 2
     - ``s[9:2] == ss[9:2]``
     - the four superstrips of ``ss[9:2]``, ascending
   * - 3
     - always (wildcard)
     - none

A layer of a pattern is matched when a stub stored on that layer in the event
matches its word, or the word is a wildcard. The enabled layers of an event
are its live, valid layers. A pattern's road flag is set when the pattern is
loaded, its bank is enabled in the snapshot, and the number of matched enabled
layers is at least the majority threshold. With a threshold of 0 every loaded
pattern of an enabled bank is a road. A pattern of six wildcards is a road of
every event whose enabled layers reach the threshold, including an empty
event, and yields no combinations.

The road ID is ``bank * PATTERNS_PER_BANK + index``. Roads are reported in
ascending road ID, each with its matched-layer mask (all six layers, enabled
or not). The mask bits of a layer that is invalid for the event are not
specified. At most 256 roads are reported per event. If more flags are set, the
first 256 are reported and the road-cap status bit is set.

Combinations
~~~~~~~~~~~~

For each reported road, layer L is missing when it is dead in the snapshot,
invalid for the event, a wildcard in the pattern, or has no stored stub in the
superstrips the pattern uses. The usable stubs of a present layer are the
stubs of those superstrips in ascending superstrip order, and newest first
within a superstrip. At most 32 are counted and the first 16 can be used.

* A road with two or more missing layers yields no combinations and is counted
  as unfittable.
* The full combinations take one usable stub of every present layer, in
  odometer order with the highest present layer changing fastest. Their
  constant set is 0 when no layer is missing and 1 + L when layer L is missing.
* When no layer is missing and the majority threshold is below 6, the full
  combinations are followed by those that leave out one layer: for L = 0 to 5
  in turn, the combinations of the other five layers in odometer order, with
  set 1 + L and the left-out mark.
* A road yields the first 16 combinations of this sequence. If it has more,
  the per-road cap status bit is set.
* Roads are granted combinations in road order up to ``COMB_CAP`` per event.
  A road gets the first of its combinations that still fit. If any are cut,
  the event-cap status bit is set.

The combination index is the position within the road (0 to 15). A stub of a
combination is identified by its layer and stub number.

Fit
~~~

The fit has twelve coordinates: ``x[2L]`` is the phi coordinate of layer L and
``x[2L+1]`` its z coordinate, both unsigned, and zero for a layer that the
combination does not use. The constant set ``s`` has twelve rows of twelve
coefficients ``c[s][r][j]`` (signed, 18 bits, 12 fraction bits) and an offset
``o[s][r]`` (signed, 36 bits, on the scale of the products)::

   acc[r]   = o[s][r] + sum over j of c[s][r][j] * x[j]     (exact)
   v[r]     = sat18((acc[r] + 2048) >> 12)                  (arithmetic shift)
   param[k] = v[k]          for k = 0 to 3
   chi2     = min(262143, sum over k = 0 to 7 of v[4 + k]^2)
   pass     = chi2 <= chi-square cut of the snapshot, and not vetoed

``sat18`` saturates to the signed range -131,072 to 131,071. The parameters
are signed, the chi-square unsigned.

Every set has a kind bit, loaded with its constants (see Loader). A set of
kind 1 is a five-parameter set, whose rows are read as five parameters and
seven chi-square components, for tracks that miss the beam line::

   param[k] = v[k]          for k = 0 to 4
   chi2     = min(262143, sum over k = 0 to 6 of v[5 + k]^2)
   pass     = chi2 <= five-parameter chi-square cut of the snapshot, and not vetoed

Nothing else changes with the kind. A set with a missing layer has two
coordinates less, so software loads its rows 10 and 11 as zero whatever its
kind.
A track of a five-parameter set is a five-parameter track. Events may mix both
kinds, because the kind follows the set of each combination.

Fine filter
~~~~~~~~~~~

The fine filter checks every stub of a combination at full resolution against
a line through two seed stubs of the same combination, and vetoes the
combination when a stub lies outside its window. A vetoed combination does not
pass, whatever its chi-square, so it is never a track for duplicate removal
and never a record.

Each constant set ``s`` has two seed layers ``a`` and ``b``, an enable bit, and
for every coordinate ``e = 2L + c`` (layer L, coordinate c, 0 for phi and 1 for
z, as in the fit) a coefficient pair ``alpha[s][e]`` and ``beta[s][e]`` (signed,
18 bits, 12 fraction bits), an offset ``gamma[s][e]`` (signed, 36 bits, on the
scale of the products) and a window ``w[s][e]`` (unsigned, 18 bits)::

   acc[e] = alpha[s][e] * x[2a + c] + beta[s][e] * x[2b + c] + gamma[s][e]   (exact)
   p[e]   = (acc[e] + 2048) >> 12                                            (arithmetic shift)
   r[e]   = sat18(x[e] - p[e])
   ok[e]  = |r[e]| <= w[s][e]

``x`` holds the combination's coordinates as in the fit, so a layer that the
combination does not use (missing, or left out) has zero coordinates. A seed
layer that the combination does not use, or a seed field of 6 or 7, therefore
enters the prediction as zero. The shift rounds halves towards plus infinity,
as in the fit, and ``|r|`` of the saturated value -131,072 is 131,072.

The combination is filtered when the filter enable bit of its event's snapshot
and the enable bit of its set are both set. A filtered combination is vetoed
when ``ok[e]`` is false for a coordinate of a layer that the combination uses.
Layers that it does not use are not checked, and seed layers are checked like
the others. An unfiltered combination is never vetoed. With the filter enable
bit clear the track stream is the same as without the filter.

Vetoed combinations are counted in event counter 22. A track with the
left-out mark counts a full combination of its road as passed only if that
combination was not vetoed either.

Duplicate removal
~~~~~~~~~~~~~~~~~

Only passing tracks are considered, in combination order. A track with the
left-out mark is considered only if no full combination of the same road
passed. Two tracks share a stub when both use the same stub number on the same
layer. With ``t`` the duplicate threshold of the snapshot (0 disables the
removal):

* A new track is dropped if it shares at least ``t`` stubs with a kept track
  whose chi-square is lower or equal.
* Otherwise every kept track that shares at least ``t`` stubs with it is
  removed, and the new track is appended at the end of the kept list.
* If 64 tracks remain kept, the new track is dropped instead and the
  track-cap status bit is set.

The rules compare chi-squares whatever the kinds of the two tracks, so a
five-parameter track and a four-parameter track that share stubs keep the one
with the lower chi-square. Software that mixes kinds sets the two cuts to a
common scale.

The kept tracks leave in the order of the kept list.

Track stream
------------

Each kept track is one record of two beats. The event ends with one trailer
beat with TLAST. Bit 63 of a record's first beat is set in a five-parameter
record and clear in a four-parameter record.

.. list-table::
   :header-rows: 1

   * - TUSER
     - beat
     - TDATA
   * - 0
     - record, first beat
     - [17:0] parameter 0, [35:18] parameter 1, [53:36] parameter 2, [63:54] zero
   * - 1
     - record, second beat
     - [17:0] parameter 3, [35:18] chi-square, [49:36] road ID, [53:50] combination index, [56:54] constant set, [63:57] zero
   * - 2
     - trailer
     - [15:0] event ID, [22:16] tracks, [31:23] roads, [41:32] combinations, [47:42] invalid layers, [63:48] status

A five-parameter record keeps TUSER 0 and 1 and holds its fields as follows.
It carries the combination index and one bit of the constant set, which is set
when the set is not 0 (a layer missing or left out). The whole set follows
from the road, the index and the event's stubs.

.. list-table::
   :header-rows: 1

   * - TUSER
     - beat
     - TDATA
   * - 0
     - five-parameter record, first beat
     - [17:0] parameter 0, [35:18] parameter 1, [53:36] parameter 2, [57:54] road ID bits 13 to 10, [61:58] combination index, [62] constant set not 0, [63] one
   * - 1
     - five-parameter record, second beat
     - [17:0] parameter 3, [35:18] chi-square, [53:36] parameter 4, [63:54] road ID bits 9 to 0

The trailer counts are the records of the event, the roads reported, and the
combinations granted. The event ID is the agreed ID.

.. list-table::
   :header-rows: 1

   * - status bit
     - name
     - set when
   * - 0
     - flushed
     - a soft flush ended the event before its output started
   * - 1
     - late
     - the trailer was first presented after its due cycle
   * - 2
     - ID jump
     - the event was opened by rule 7 and not restored
   * - 3
     - ID mismatch
     - a layer joined by rule 6, or the opening layer lost to rule 3
   * - 4
     - input deadline
     - the input deadline closed or skipped a layer
   * - 5
     - overlong
     - a layer sent more than 128 stubs, however it left the event (trailer, later header, input deadline or flush)
   * - 6
     - superstrip cap
     - a ninth stub of a superstrip was dropped
   * - 7
     - road cap
     - more than 256 road flags were set
   * - 8
     - road combination cap
     - a road had more than 16 combinations
   * - 9
     - combination cap
     - the event's combinations exceeded ``COMB_CAP``
   * - 10
     - track cap
     - a track was dropped because 64 were kept
   * - 11
     - encoder deadline
     - match or road output was cut at its deadline
   * - 12
     - comb deadline
     - combinations were cut at their deadline
   * - 13
     - dup or out deadline
     - duplicate removal was cut at its deadline, or records were dropped at the trailer's due cycle
   * - 14
     - FIFO overflow
     - a layer's broadcast overflowed (the layer is invalid)
   * - 15
     - link error
     - a layer left by a trailer with a CRC, count or bad-beat error, or left by a header without its trailer (a layer closed by the input deadline sets bit 4 instead, whatever CRC, count or bad-beat errors it had)

Truncation happens only past a cap or at a deadline, and always sets its
status bit.

Output timing
~~~~~~~~~~~~~

The trailer of an event is due at ``T_open`` plus the output latency of its
snapshot (576 by default). Call that cycle ``D``. The records of an event are
sent after the previous trailer has been taken, in the order of the kept list.
A record is started (its first beat first presented) only in a cycle up to
``D - 2``, so that it can end by ``D - 1``. The records that are not started by
then are dropped, the trailer's track count gives the records sent, and the
event's status gets bit 13. A record that has started is always completed.
The trailer is presented in cycle ``D`` once the records sent have left, or
later when it has to wait (see below), and then it carries the late bit.

So a trailer is late only when the track stream held a record or the trailer,
held the previous trailer past ``D - 2``, or its event's input closed after
``D - 18``. With an output latency at least 18 above the input deadline (taken
as 1 when 0), every input closes in time, and lateness does not build up from event to event,
whatever the input rate. Backpressure on the track stream holds records and
trailers in the block. Events whose trailers cannot leave keep their slots, and
once all eight are busy new events are refused.

The start of a record is counted from the cycle in which out takes the
record's track from dup. The first record of an event starts 5 cycles after
the later of that cycle and the cycle in which the previous trailer is taken.
Each further record starts 4 cycles after out takes its track, or in the cycle
after the second beat of the record before it is taken, whichever is later.
Records thus leave back to back on a free stream while dup keeps ahead of
them. A record that these times place after ``D - 2`` is dropped with the
records after it. Out takes the tracks from dup inside the block, so at the
ports alone a first record is known to start no sooner than 5 cycles after the
previous trailer is taken.

A trailer is presented in the latest of these cycles:

- ``D``,
- the cycle after the last record beat of the event is taken,
- the cycle after the previous trailer is taken,
- 3 cycles after out takes dup's end marker of the event, if out takes it in or
  after the cycle in which the previous trailer is taken,
- 18 cycles after the cycle ``C`` in which the event's input closes.

An output latency below the stage deadlines can bring ``D`` before the event
has left duplicate removal. The rule above still holds for its records, so a
record that is not started by ``D - 2`` is dropped. The trailer then waits
for dup's end marker as given above, and carries the late bit if it is
presented after ``D``.

The last rule lets every effect of the beats taken up to the close reach the
trailer: the layers' verdicts, overlong flags, leaves and skips, the input
deadline, and the superstrip cap, FIFO overflow and invalid layers of the
stubs. ``C`` is the cycle of the beat with which the last live layer leaves or
is skipped, ``T_open`` plus the input deadline, the cycle in which a soft flush
takes effect, or the cycle ``P`` below, whichever comes first.

An event whose input is still open in the cycle ``P`` in which the other rules
would present its trailer has its input closed by the trailer in ``P``. The
layers that have not left are invalid, bit 4 stays clear, and no missing
trailer or skipped event is counted. The trailer follows at ``P + 18`` with the
late bit. Beats of cycle ``P`` other than headers still belong to the event, so
a CRC beat in ``P`` closes its layer with its verdict. A header in ``P`` comes
after the close and finds its layer outside the event. A layer still inside
counts its beats from ``P + 1`` up to its next header as late beats. An input
deadline in ``P`` closes the input first, as usual.

With the default registers and one event every 144 cycles, every trailer
leaves exactly at ``T_open + 576`` with every kept record, which is within 600
cycles of the event's last input trailer, at every cap. Above that rate (events
that open less than 144 cycles apart) every trailer still leaves at
``T_open + 576`` unless the track stream holds it, with the records that fit
between the previous trailer and ``D - 2``.

Deadlines
~~~~~~~~~

Each stage after the input has a deadline measured from ``T_open``. When an
event is still in a stage at its deadline, the stage drops the rest of the
event's work and sets its deadline bit. An event that has not reached a stage
by that stage's deadline passes through it with no work and with the bit set.
A layer that joins an event after the encoder deadline has ended the event's
match takes no part in the match. Its stubs are still stored, and it never
delays a later event.
The defaults are not reached in a stream of one event per 144 cycles at every
cap, on every road mix.

An event leaves the encoder stage when its last road has been issued towards
comb. Roads that wait for comb at the encoder deadline are not cut: they
still reach comb, the trailer counts them and the encoder deadline bit stays
clear. The event's report to the event manager follows its last road beat.

.. list-table::
   :header-rows: 1

   * - deadline
     - default
     - stage
   * - input
     - 256
     - link input
   * - encoder
     - 384
     - match and road output
   * - comb
     - 416
     - combinations
   * - dup
     - 432
     - duplicate removal

An event closed by the input deadline is the latest case for the stages after
it. With the default registers such an event still presents its trailer at
``T_open + 576`` without the late bit, also with its heavy roads last (239
single roads followed by 17 roads of 16 in the large build, 111 and 9 in the
small build) and 64 kept tracks. If its work cannot end in time, a stage
deadline cuts it and that stage's deadline bit is set in the event's own
trailer.

The output stage's deadline is the trailer's due cycle (see Output timing).
The defaults are set from this case, working back from the trailer. The 64
records take 128 cycles on the track stream, so the first record beat must
leave by ``T_open + 448``. An event's records start while dup still hands its
kept tracks on, so the latest ends that still leave every record and the
trailer on time are:

.. list-table::
   :header-rows: 1

   * - stage
     - the stage has ended when
     - latest end
     - default deadline
   * - out
     - the first record beat is presented
     - 448
     -
   * - dup
     - the event's kept tracks start to leave
     - 441
     - 432
   * - comb
     - the event's end marker is sent
     - 427
     - 416
   * - encoder
     - the event's last road is issued
     - 409
     - 384

Once a passing track of an event has reached dup, dup ends the event at its
deadline at the latest, with the tracks it has kept by then, and drops the
event's tracks that reach it later. With the default registers every kept track is then sent. With the heavy
roads last, dup's deadline can be the one that ends the event, and its first
record beat still leaves by ``T_open + 448``.

The encoder and comb keep time for the event that opens right after a
late-closed one. The late-closed event's work in the encoder ends once that
next event is within ``ENC_RESERVE`` = 240 cycles of the late-closed event's
encoder deadline, and its work in comb ends once the next event is within
``COMB_RESERVE`` = 212 cycles of the late-closed event's comb deadline. The
stage's deadline bit is set as for the stage's own deadline. When the next
event opens ``G`` cycles after the late-closed one, the late-closed event's
encoder and comb deadlines therefore come ``240 - G`` and ``212 - G`` cycles
earlier where these are positive, at ``T_open + 288`` and ``T_open + 348`` for
``G`` = 144 with the default registers. Both reserves are fixed. Events that
are not closed by the input deadline keep their own deadlines. With the
reserves the event that opens next after a late-closed one is not cut.

Soft flush
~~~~~~~~~~

A write of 1 to the flush bit ends the work on every busy event whose output
has not started. Each such event sends its trailer by the rules of Output
timing (the flush closes an input that is still open), with its event ID, the
flushed bit, no records, a track count of zero and no deadline bits. Its other
counts, invalid-layer mask and status bits show how far the event
had come and are not specified. A cut at the encoder or comb deadline that the
stage reported before the flush stays counted in event counter 7 or 8. The input of every busy event closes, so
a header of a flushed event that comes later is stale. Layers inside an event
leave it, and their beats up to the next header are late beats. A flush
counts no missing trailer and no skipped event. Tables, registers, counters
and the ID state keep their values. A flushed event still reaches the usage
counts.

Loader
------

A loader beat is a complete table write.

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 127:124
     - target
   * - 123:120
     - zero
   * - 119:96
     - address
   * - 95:0
     - data

.. list-table::
   :header-rows: 1

   * - target
     - table
     - address
     - data
   * - 0
     - pattern
     - road ID (the whole address field)
     - [71:0] six layer words (layer L in [12L+11:12L]), [72] loaded
   * - 1
     - module map
     - [14:12] layer, [11:0] module ID
     - [47:0] map entry
   * - 2
     - hot-strip mask
     - [14:12] layer, [3:0] word w
     - [63:0] mask bits of superstrips 64w to 64w + 63 (bit i is superstrip 64w + i)
   * - 3
     - fit constants
     - [8:6] set, [5:2] row, [1:0] group
     - group 0 to 2: [18i+17:18i] coefficient 4 x group + i, for i = 0 to 3; group 3: [35:0] offset, and in row 0 also [36] kind (1 five-parameter)
   * - 4
     - filter constants
     - [6:4] set, [3:0] entry
     - entry e = 0 to 11 (coordinate e): [17:0] alpha, [35:18] beta, [71:36] gamma, [89:72] window; entry 12: [2:0] seed a, [5:3] seed b, [6] enable

The kind bit of a set is written by the group-3 beat of the set's row 0,
follows the loader's rules like the rows, and keeps its value through reset.
Bit 36 of a group-3 beat of another row is ignored and reads back as zero.
Data bits of a filter-constant beat outside the fields above are ignored and
read back as zero.

A beat is written when the run bit is clear and no slot is busy. While the run
bit is clear and a slot is busy, ``o_ld_tready`` is low, and it is high again
by the third cycle after the cycle in which the last busy slot's trailer is taken. While the
run bit is
set, beats are taken and discarded (apart from the readback hold below), the
discard flag is set and the discard counter counts. A beat with an unknown target or an address outside the build
(a road ID beyond the build's patterns, a layer above 5, a set above 6, a row
above 11, a filter entry above 12) is discarded and counted the same way, with no
effect on any table. Other address bits are ignored.

Readback is indirect. A write to READBACK_ADDR reads the table entry at that
target and address. READBACK_STATUS bit 0 clears with the write and is set
when DATA0 to DATA2 hold the entry, with unused bits zero. One readback is in
flight at a time, so a second write to READBACK_ADDR waits (its B response is
held) until the first has its data. An address outside the build reads back as
zero. Patterns read back
from the copy that comb uses, with the loaded bit as the loader last wrote it.
Reset clears the banks' loaded bits only, so after a reset a pattern can read
back as loaded and still match nothing until it is written again. If a loader write and a readback meet on one
entry in one cycle, the readback returns the value before the write. A readback
that takes effect in a later cycle than a beat to its entry is taken returns the
beat's value.

While a readback is in flight, from the cycle after the write to READBACK_ADDR
takes effect up to the cycle before READBACK_STATUS bit 0 is set,
``o_ld_tready`` is low, whatever the run bit and the beat. A readback of an
address outside the build holds no beat. READBACK_STATUS bit 0 is set at most
64 cycles after the write takes effect, at any traffic. A module-map readback
is the exception, because a layer's map is read only in a cycle in which the
layer looks up no stub. It waits while the layer's stubs arrive back to back,
which is at most 128 stubs per event, and its bit is set at most 160 cycles
after the write takes effect.

Pattern usage counts
--------------------

Every pattern has a usage count, which tuning software reads to find patterns
that never fire and patterns that fire on noise. The count of a pattern is the
number of events in which its road flag was set when its bank copied the match
of the event. The count is 16 bits wide and saturates at 65,535.

Every accepted event (event counter 0) reaches the copy exactly once, in
opening order and before its trailer leaves. This includes empty events,
events closed by the input deadline, events whose layers are all invalid and
flushed events. A refused header opens no event and counts nothing. For each
event, the count of a pattern rises by one when its road flag, as defined under
Matching, is set. The road cap, the deadlines and a flush that cut the event's
roads later do not change this, so every flag counts and not only the 256
roads reported. A bank outside the event's bank mask sets no flags, so it
counts nothing for the event. Patterns that are not loaded never count.

For an event whose trailer carries the flushed bit or the encoder deadline bit,
the match may have been cut before the copy. Which of its flags are set is not
specified, so a count rises by zero or one for such an event.

The banks add one event's flags to the counts at a time, in about 128 cycles,
and one more event can wait for its turn. The counts never hold up the match.
When an event's copy is due while an earlier event still waits for its turn,
the waiting event is skipped: no count changes for it in any bank, and it is
counted in event counter 21. Every bank counts or skips the same events. With
one event every 144 cycles and the input of every event closed within 137
cycles of its opening, no event is skipped. Events that open faster, and the
event after one closed by the input deadline, can be skipped. Which events are
skipped then depends on the times of their input closes, so at the ports it is
known only that every accepted event is either counted in every bank or counted
in event counter 21, exactly once.

Two settings in USAGE_CTRL are taken into the event's snapshot at its opening,
like the threshold registers, and apply to that event alone:

* **Freeze** leaves every count unchanged for the event. The event is counted
  in event counter 21 (events not scanned) instead.
* **Clear** makes the counts restart with the event. After it, the count of a
  pattern is 1 if its flag was set in the event and 0 otherwise, also in banks
  outside the bank mask. Every event opened while the bit is set restarts the
  counts, so software normally clears the bit again after one event.

Freeze takes precedence, so an event with both bits set leaves the counts
unchanged. The clear of a skipped event passes to the next event whose counts
are updated (neither frozen nor skipped), which then restarts the counts as if
its own clear bit were set. Event counter 21 counts a frozen event once its match is
copied, and a skipped event at the next event's copy. With the default
registers both come before the event's trailer leaves.

A write of USAGE_CTRL with the clear bit set while the run bit is clear sweeps
zeros into every count instead. The sweep waits until no slot is busy, the
last event's counts are updated and no usage read is in flight, then takes 128
cycles. STATUS bit 6 is set in the cycle the write takes effect and clears once
the sweep is done. While it is set, headers are refused as with the run bit
clear, and a run bit written meanwhile opens events only once bit 6 has
cleared. The loader follows the run bit alone. A clear written while bit 6 is
set starts no second sweep. When no slot has been busy for the last 140 cycles
and no usage read is in flight, bit 6 clears at most 140 cycles after the write
takes effect.

Reset sets every count to zero. Each bank sweeps zeros into its counts in the
first 130 cycles after reset, and the first match copy waits for the sweep,
so events that open meanwhile are counted normally. This sweep does not set
STATUS bit 6 and does not hold the run bit.

Readback
~~~~~~~~

Counts are read one at a time by pattern address, which is the road ID (0 to
``BANKS * PATTERNS_PER_BANK - 1``, the bank being the address divided by
``PATTERNS_PER_BANK``). A write to USAGE_ADDR starts the read of that
pattern's count and clears USAGE_DATA bit 31. Bit 31 is set when bits 15:0
hold the count, at most 140 cycles after the write takes effect. One read is
in flight at a time, so a second write to USAGE_ADDR waits (its B response is
held) until the first has its data. An address outside the build reads as zero.

A read returns the count after every event whose trailer left before the write
to USAGE_ADDR took effect, and it may include events that are still in the
block. A read that arrives while the bank updates the counts of an event
returns the count after that event. A read written while STATUS bit 6 is set
returns zero, the count after the sweep, and a sweep waits for a read in
flight. With no slot busy, a read is exact. A read issued right after
reset waits for the reset sweep and returns zero.

Loading a pattern leaves its count as it is.

Registers
---------

All registers are 32 bits wide. Unused bits read as zero. Unmapped addresses
read as zero, and writes to them or to read-only registers are ignored. Every
response is OKAY. WSTRB is honoured per byte, so the pulse and clear bits of
CTRL and LOADER_STATUS act only when byte 0 is written. Address bits 1 and 0
are ignored. A write takes effect in the cycle in which BVALID rises. Headers and
loader beats of that cycle see the new run bit, while the header rules (the
dead-layer mask of rule 0) and the snapshot take the other registers as they
were at the start of the cycle. The slave takes one write and one read at a
time.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x000
     - CTRL
     - RW, W1P
     - 0
     - [0] run (RW), [1] soft flush (write 1 pulses, reads 0), [2] counter clear (write 1 pulses, reads 0)
   * - 0x004
     - STATUS
     - RO
     - 
     - [3:0] busy slots, [4] run, [5] loader may write (run clear and no slot busy), [6] usage sweep busy
   * - 0x008
     - MAJORITY
     - RW
     - 5
     - [2:0] majority threshold (0 to 7)
   * - 0x00C
     - DEAD_LAYERS
     - RW
     - 0
     - [5:0] dead-layer mask
   * - 0x010
     - BANK_ENABLE
     - RW
     - all banks
     - [15:0] bank enable (bits of absent banks read 0)
   * - 0x014
     - CHI2_CUT
     - RW
     - 0x3FFFF
     - [17:0] chi-square cut
   * - 0x018
     - DUP_THRESHOLD
     - RW
     - 3
     - [2:0] shared stubs that make a duplicate, 0 disables
   * - 0x01C
     - OUT_LATENCY
     - RW
     - 576
     - [9:0] trailer due time after opening
   * - 0x020
     - INPUT_DEADLINE
     - RW
     - 256
     - [9:0]
   * - 0x024
     - ENC_DEADLINE
     - RW
     - 384
     - [9:0]
   * - 0x028
     - COMB_DEADLINE
     - RW
     - 416
     - [9:0]
   * - 0x02C
     - DUP_DEADLINE
     - RW
     - 432
     - [9:0]
   * - 0x030
     - LOADER_STATUS
     - RW1C, RO
     - 0
     - [0] discard flag (write 1 clears), [1] run clear and a slot busy (loader beats wait), [31:16] beats written (wraps)
   * - 0x034
     - READBACK_ADDR
     - RW
     - 0
     - [27:24] target, [23:0] address; a write starts a readback
   * - 0x038
     - READBACK_STATUS
     - RO
     - 0
     - [0] data valid
   * - 0x03C to 0x044
     - READBACK_DATA0 to 2
     - RO
     - 0
     - data bits [31:0], [63:32], [95:64]
   * - 0x048
     - BUILD
     - RO
     - 
     - [7:0] banks, [11:8] lanes, [15:12] log2 of patterns per bank, [27:16] combination cap
   * - 0x04C
     - VERSION
     - RO
     - 0x00010000
     - [31:16] major, [15:0] minor release (1.0)
   * - 0x050
     - LAST_EVENT_ID
     - RO
     - 0
     - [15:0] agreed ID of the last opened event
   * - 0x054
     - USAGE_CTRL
     - RW
     - 0
     - [0] freeze, [1] clear (a write of 1 while the run bit is clear also sweeps)
   * - 0x058
     - USAGE_ADDR
     - RW
     - 0
     - [13:0] pattern address; a write starts a read
   * - 0x05C
     - USAGE_DATA
     - RO
     - 0
     - [15:0] usage count, [31] done
   * - 0x060
     - CHI2_CUT_5P
     - RW
     - 0x3FFFF
     - [17:0] chi-square cut of five-parameter sets
   * - 0x064
     - FILTER_CTRL
     - RW
     - 0
     - [0] fine filter enable
   * - 0x100 + 0x80 L + 4 c
     - layer counters
     - RO
     - 0
     - counter of class c on layer L
   * - 0x400 + 4 i
     - event counters
     - RO
     - 0
     - event counter i

The threshold registers (0x008 to 0x02C), USAGE_CTRL, CHI2_CUT_5P and
FILTER_CTRL are the active copy.
Each event takes its snapshot at its opening, so a write never changes an
event that is already open.

Counters
~~~~~~~~

Counters are 32 bits and saturate. A write of 1 to the counter clear bit sets
all of them to zero, and the beats-written field of LOADER_STATUS too. A clear
and an increment in the same cycle leave zero. A high-water mark takes the
largest value seen since the last clear, so marks 18, 19 and 20, which take one
value per event, read zero after a clear until the next event. The counter clear bit does not
change the usage counts. A discard in the cycle of a
write that clears the discard flag leaves the flag set.

Each counter counts once per occurrence as listed, with these details. Refused
events count once per refused ID, while the layer counter counts every refused
header. A refused header counts as a refused event only when its ID differs from
the last refused ID as it stands before that header, in layer order, whatever
the reason for the refusal. Skipped events count once per layer and cycle in which the layer skips
one or more events. Events closed by the input deadline and flushed events are
counted when their trailer leaves. Event counter 22 counts every vetoed
combination once, in the event's fit, which is before its trailer leaves. For
an event whose trailer carries the flushed bit or the comb deadline bit, which
of its combinations reached the fit is not specified.

.. list-table::
   :header-rows: 1

   * - class c
     - layer counter counts
   * - 0
     - CRC errors
   * - 1
     - count mismatches
   * - 2
     - missing trailers (by a header or by the input deadline)
   * - 3
     - duplicate headers
   * - 4
     - stale headers
   * - 5
     - ID mismatches
   * - 6
     - refused headers
   * - 7
     - overlong events
   * - 8
     - beats outside an event
   * - 9
     - late beats
   * - 10
     - bad beats
   * - 11
     - stubs discarded by the sector window
   * - 12
     - stubs dropped as hot
   * - 13
     - duplicate stubs dropped
   * - 14
     - stubs dropped by the superstrip cap
   * - 15
     - broadcast overflows (events)
   * - 16
     - skipped events (the layer never joined)
   * - 17
     - headers dropped on a dead layer

.. list-table::
   :header-rows: 1

   * - index i
     - event counter
   * - 0
     - events accepted
   * - 1
     - trailers sent
   * - 2
     - headers refused
   * - 3
     - events at the road cap
   * - 4
     - events with a road at the road combination cap
   * - 5
     - events at the combination cap
   * - 6
     - events at the track cap
   * - 7
     - encoder deadlines
   * - 8
     - comb deadlines
   * - 9
     - dup or out deadlines (trailers with status bit 13)
   * - 10
     - events closed by the input deadline
   * - 11
     - late trailers
   * - 12
     - flushed events
   * - 13
     - ID jumps (events opened by rule 7)
   * - 14
     - events with an unfittable road
   * - 15
     - loader beats discarded
   * - 16
     - high-water mark: busy slots, after each cycle's openings and releases
   * - 17
     - high-water mark: broadcast FIFO entries on any layer (stored stubs and one end marker per queued event)
   * - 18
     - high-water mark: roads in an event
   * - 19
     - high-water mark: combinations in an event
   * - 20
     - high-water mark: trailer age when the trailer is taken (cycles after opening)
   * - 21
     - events not scanned (usage counts frozen or skipped)
   * - 22
     - combinations vetoed by the fine filter

Clock gating
------------

The banks hold nearly all of the block's flops, and most of them can change
only in a few cycles: the patterns when the loader writes them, the match
latches while an event's beats are broadcast, the flags and masks at the
event's copy. Each bank therefore clocks these registers through clock gates,
and a gate passes the clock only in the cycles in which its registers can
change. Gating changes nothing seen at the ports. Every record, trailer,
counter, register read, usage count and latency is the same as without the
gates, in both builds and for every value of ``i_test_mode``.

The gates of a bank, per group of 64 patterns (``min(64, PATTERNS_PER_BANK)``,
group ``g`` holds patterns ``64g`` to ``64g + 63`` of the bank), are listed
below. A gate is open at a clock edge when its registers take that edge. Every
other register of the block takes every edge.

.. list-table::
   :header-rows: 1

   * - gate (instance in ``eam_am_bank``)
     - registers behind it
     - flops (group of 64)
     - open at the edges
   * - ``g_group[g].u_gate_pattern``
     - the group's pattern words and loaded bits
     - 64 x 73
     - of a loader write into one of the group's patterns
   * - ``g_group[g].u_gate_copy``
     - the superstrips of the group's copy of the six broadcast buses
     - 6 x 10
     - at which the copy takes a beat that is valid in the bank, on any layer
   * - ``g_group[g].u_gate_latch``
     - the group's match latches
     - 64 x 6
     - at which the group's bus copy holds a beat that is valid in the bank, and of the copy
   * - ``g_group[g].u_gate_flag``
     - the group's road flags and matched-layer masks
     - 64 x 7
     - of the copy
   * - ``u_count.u_gate_scan``
     - the bank's scan buffer (one flag per pattern)
     - ``PATTERNS_PER_BANK``
     - of the scan's take

Every gate is also open at every edge while ``i_rst_n`` is low, and at every
edge while ``i_test_mode`` is high. A beat of an event whose snapshot leaves
the bank out of the bank mask is not valid in that bank. So a bank outside
an event's mask opens its latch and flag gates only at that event's copy, its
copy gates not at all, and its scan gate at the scan's take, which every bank
makes for every scanned event. A pattern group's gate opens only for loader
writes into the group. The usage count RAM of a bank outside an event's mask is
read and written for that event only when the event's scan clears the counts
(by the event's own clear or by one passed on from a skipped event), and its
scan keeps time with the other banks' scans.

``i_test_mode`` may change in any cycle. It is meant for scan test, where it
lets every flop take the shift clock, and it is held low in operation.

Reset
-----

The block has one clock domain with one synchronous active-low reset, which
has no minimum length. A reset held low for a single clock edge has its full
effect, and in the first cycle after it every register, counter and rule acts
on its reset value. While
``i_rst_n`` is low every TREADY, AWREADY, WREADY and ARREADY output is low and
every TVALID, BVALID and RVALID output is low, so no port accepts a transfer
during reset. Reset frees every slot, clears status, counters and the ID state,
sets every register to its reset value and clears the banks' loaded bits, so no
pattern matches until it is loaded. It does not clear the other tables
(pattern words, module maps, hot-strip masks, fit constants and their kind
bits, filter constants), which keep their contents. A loader beat taken before a reset is
written into its table, whatever the reset's length. The usage counts read zero after reset. Every port accepts a
transfer in the first cycle after reset.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - a register write in the cycle an event opens
     - the event keeps the old value, later events get the new one
   * - a loader beat while run is set
     - taken and discarded, flagged and counted
   * - a loader beat while run is clear and a slot is busy
     - waits (TREADY low) until no slot is busy
   * - a loader beat in the cycle in which a write of the run bit takes effect
     - the beat follows the new run bit (discarded, flagged and counted when the write sets run, written when it clears run and no slot is busy)
   * - a counter increment and a counter clear in one cycle
     - the counter is zero
   * - a readback and a loader write of the same entry in one cycle
     - the readback returns the value before the write
   * - a loader beat while a readback is in flight
     - waits (TREADY low) until READBACK_STATUS bit 0 is set
   * - a trailer and the input deadline in one cycle on one layer
     - the trailer counts, as trailers are applied first
   * - a header on several layers in one cycle
     - handled in layer order, 0 first
   * - a trailer, the input deadline, a flush, the close by an event's trailer and headers in one cycle
     - applied in this order: trailers, flush, input deadline, the close by the trailer, then headers
   * - a soft flush and an opening in one cycle
     - the new event is not flushed
   * - a soft flush and the first output beat of an event in one cycle (the cycle BVALID rises)
     - the event's output has started, so it is not flushed
   * - AW and W of one write in any order or together
     - the write happens when both have arrived
   * - a USAGE_CTRL write in the cycle an event opens
     - the event keeps the old freeze and clear bits
   * - a usage read while the bank updates the counts of an event
     - the read returns the count after the event
   * - a usage read while STATUS bit 6 is set
     - the read returns zero
   * - a clear written with the run bit clear, and a run bit written before the sweep is done
     - the run bit takes effect after the sweep
   * - a loader write of a pattern
     - the pattern's usage count is unchanged
   * - a four-parameter and a five-parameter track of one event that share the duplicate threshold of stubs
     - the lower chi-square is kept, whatever the kinds, and the kept track on a tie
   * - a fit-constant beat with the kind bit while run is set
     - taken and discarded, flagged and counted, and the kind is unchanged
   * - a filter-constant beat while run is set
     - taken and discarded, flagged and counted, and the filter constants are unchanged
   * - a FILTER_CTRL write in the cycle an event opens
     - the event keeps the old filter enable bit
   * - a vetoed combination whose chi-square is within the cut
     - it does not pass, and it is counted in event counter 22
   * - an event's due cycle while the track stream holds one of its records
     - the record is completed, later records of the event are dropped, and the trailer follows with the late bit
   * - an event's copy due while an earlier event still waits for its counts to be updated
     - the waiting event is skipped and counted in event counter 21
   * - a BANK_ENABLE write that leaves a bank out or lets it join, in the cycle before, of or after an opening
     - the event keeps the mask of its snapshot, and each bank takes part in exactly the events whose snapshot enables it, whatever the gates
   * - the first beat of an event in the cycle of the previous event's copy, with the two events' masks differing
     - each beat takes part in the match of its own event in exactly the banks of its own event's mask
   * - a loader write of a pattern in a bank outside the current events' masks
     - the pattern is written and reads back, and matches from the next event that enables its bank
   * - a clear (own or passed on from a skipped event) carried by an event that leaves a bank out
     - the bank's counts restart with that event, in which the bank counts nothing, so they read zero after it
   * - a usage read or a clear sweep of a bank outside the current events' masks
     - the same as for any other bank
   * - a reset while gates are closed
     - every gate opens for the reset, which has its usual effect
   * - ``i_test_mode`` changed in mid-traffic
     - no change at the ports
