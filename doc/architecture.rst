Microarchitecture
=================

Etsch-AM finds and fits tracks for one trigger sector. Six layer links deliver
stubs, the data organizer keeps them at full resolution and broadcasts their
superstrips to the associative-memory banks, which compare every stored pattern
against them in every cycle. Matched roads are read out in road-ID order,
expanded into one-stub-per-layer combinations, fitted, cleaned of duplicates and
sent out with a per-event trailer. Everything runs on one 360 MHz clock
(constrained at 2,777 ps) with one synchronous active-low reset. Events open every 144 cycles,
and the trailer of each event leaves a fixed, programmable number of cycles
after the event's opening.

The behaviour at the ports and registers is specified in ``interface.rst``.
This note describes how the units share the work and the contracts between
them. Shared types and formats live in ``rtl/eam_pkg.sv``.

Pipeline
--------

::

   stub links x6                                               loader  AXI4-Lite
        |                                                         |       |
    link_rx x6 -> ssid_map -> data_org ---- broadcast ----> am_bank x16   cfg
                                |  stub store, lists              |
                                |                             road_enc
                                +---- head and stub reads ---> comb (lanes)
                                                                  |
                                                fit x4 -> dup -> out -> tracks
                                              filter x4 (veto)
    evt_mgr: slots, snapshots, deadlines, status

.. list-table::
   :header-rows: 1

   * - unit
     - count (large, small)
     - job
   * - eam_link_rx
     - 6, 6
     - framing, CRC-32, count, 128-stub cap, error classes, header requests
   * - eam_ssid_map
     - 1
     - module lookup, superstrip and coordinates, sector window, hot strips, duplicate stubs
   * - eam_data_org
     - 1
     - stub store and lists per slot, 8-per-superstrip cap, broadcast FIFOs, read ports for comb
   * - eam_am_bank
     - 16, 2
     - 1,024 patterns, ternary compare, match latches, majority, flag buffer, usage counts
   * - eam_road_enc
     - 1
     - zero-suppressed priority encoder, road-ID order, 256-road cap
   * - eam_comb
     - 1
     - pattern fetch, stub counts, grants, deal, list walks, enumeration, ordered merge, caps
   * - eam_fit_const, eam_fit
     - 1, 4 or 2
     - constant store with a kind bit per set, 12-coordinate linear fit, four or five parameters, chi-square, cut
   * - eam_filter_const, eam_filter
     - 1, 4 or 2
     - line sets and windows, residual of every stub against the line through two seed stubs, veto at the cut
   * - eam_dup
     - 1
     - duplicate removal, 64-track cap, four tracks per cycle
   * - eam_out
     - 1
     - track records, trailer at a fixed latency
   * - eam_evt_mgr
     - 1
     - eight slots, header rules, deadlines, status, flush
   * - eam_cfg
     - 1
     - AXI4-Lite registers, loader and readback, counters, usage count control

The large build has 16 banks, four comb lanes and four fitters and a cap of 512
combinations. The small build has 2 banks, two lanes, two fitters and a cap of
256. Both are parameter sets of ``eam_top`` (``BANKS``, ``PATTERNS_PER_BANK``,
``LANES``, ``COMB_CAP``).

Slots and ordering
------------------

evt_mgr owns eight slots. Slots are taken in round-robin order, so the next
event always takes the slot after the last one taken, and a header that would
open an event is refused when that slot is still busy. Every stage works
through events in opening order and releases them in that order, so each unit
simply follows the slot sequence. The slot number travels with every token,
road, combination and track. A slot is released when its trailer has left.

evt_mgr publishes per slot the configuration snapshot (``o_snapshot``), the
status gathered so far (``o_slot_status``), whether it is busy, whether its
input has closed and settled, which layers joined it, the stage abort levels, the flush
mark and the due level of its trailer. Units index these arrays with the slot
they are working on.

Header decisions
----------------

link_rx sends each header beat to evt_mgr (``o_hdr_req``) a cycle after it
arrives, and a close (``o_close``) a cycle after the CRC beat of a trailer
arrives, with ``good`` set when count and CRC are right and no bad beat was
seen. Both leave registers in link_rx. A CRC beat can arrive before the headers ahead of it are decided, so the
close carries one verdict for each frame it may belong to (``CLOSE_FRAMES``):
frame 0 is the frame decided before those headers, and frame k is the one
started by the header k cycles earlier. evt_mgr applies the verdict of the
newest of those headers that it did not answer as a duplicate, or frame 0. Per
layer these messages come in beat order, at most one per cycle, and evt_mgr
applies them in that order.

link_rx derives frame 0 of the close from the response and the abort of the
CRC beat's cycle, and registers the result. evt_mgr drives the response and
the abort from registers, so every path between the two units starts at a
register. The response to a header (``i_hdr_rsp``) reaches link_rx exactly
``HDR_LATENCY`` cycles after the header beat, which is ``HDR_LATENCY`` - 1
cycles after the request leaves link_rx:

* ``HDR_DUPLICATE``: the layer stays in its current event and drops the
  header beat;
* ``HDR_ENTER``: the layer leaves its current event, if it was in one (that
  event lost its trailer on this layer), and enters ``slot``;
* ``HDR_DROP``: the layer leaves its current event, if any, and drops beats
  until its next header.

link_rx delays its output tokens by ``HDR_LATENCY`` cycles plus its own
pipeline, so every token already knows its slot. A layer emits
``TOKEN_START`` when it enters a slot, ``TOKEN_STUB`` per kept stub and
an end when it leaves the slot by any means (trailer, header, abort).

A layer sends at most one token per cycle, whatever its link sends. A cycle
holds at most one start or kept stub, and its end can only fall ahead of a
start (a header that ends the open event and enters the next, with or without
an abort in its decision cycle) or behind a stub (an abort after the beat).
Such an end rides on that token in its ``ends`` bit:

* ``TOKEN_START`` with ``ends`` set first ends the layer's open event, in the
  slot of its last START, then enters ``slot``;
* ``TOKEN_STUB`` with ``ends`` set is the last stub of its event, which ends
  after it;
* ``TOKEN_END`` is an end on its own (a trailer, a dropped header, or an abort
  after a beat that is not kept), with ``ends`` low.

The token queue (``eam_link_rx_fifo``) therefore holds one entry, which is
written in the decision cycle and popped in the next, and every token leaves
two cycles after its decision. Frames without trailers, headers on every beat
and a late layer that joins several open events in a row all keep that delay.
``i_abort`` from evt_mgr (input deadline or soft flush) makes the layer leave
its current event at once, and its later beats up to the next header are late
beats. evt_mgr decides aborts before the header rules of the same cycle, so
when an abort and a response arrive together, link_rx applies the abort first
and then the response. A layer that enters a slot in that cycle stays in it.
Behind any other beat the abort comes after the beat, because evt_mgr applied
that beat's close before the abort.

The header rules, in the order evt_mgr applies them, are given in
``interface.rst``. evt_mgr may pipeline them over ``HDR_LATENCY`` cycles. Six
headers in one cycle are handled as if in layer order 0 to 5.

Input close, validity and snapshot
----------------------------------

An event's input closes when every layer that is live in its snapshot has left
it or was skipped by the input deadline. At the deadline evt_mgr aborts every
layer still in the event and marks the layers that never joined as skipped.
out closes an input that is still open when the event's trailer could first
leave (``o_close_valid`` with the slot, from a register a cycle after that
cycle P). evt_mgr takes it like the release, two cycles after P as it takes
the beats of P, and applies it after the input deadline of its cycle: every
layer that has not left is done and its layer is aborted, with no status bit
and no count. The close finds the input already closed when a beat, the input
deadline or a flush of the cycles from P - 2 to P closed it, and then does nothing.

The effects of a close's beats reach the slot status late. Trailers, leaves,
skips, overlong flags and the deadline are in the table two cycles after the
beat, but the data organizer reports a stub's superstrip cap and FIFO overflow
from its lane's write stage, and they reach the table 16 cycles after the stub
beat (link_rx 5, ssid_map 6, the lane 4 with its report register, evt_mgr's
input register 1). evt_mgr therefore raises
``o_input_settled`` of a slot 15 cycles after the table closed its input, the
first cycle whose ``o_slot_status`` holds the report of a stub taken in the
cycle of the close. A counter per slot counts those cycles from
``o_input_closed`` and clears at the release. out registers the level and
presents the trailer a cycle later, which is ``INPUT_SETTLE`` (18) cycles after
the close at the ports for every kind of close. Assertions check that no
trailer, leave, deadline or lane report names a settled slot, that out
releases only settled slots, and that out closes an input once, while it
showed open.
A layer is valid for an event when it joined, left by a good trailer, and no
later stage marked it invalid (broadcast FIFO overflow). The snapshot holds
the active registers as they stood in the cycle before the opening, so a write
that takes effect in the opening cycle applies from the next opening on.

Event manager structure
-----------------------

Headers, closes and the output start reach ``eam_evt_mgr`` from registers in
their senders, which serve as its first input stage (s1). It registers them
once more (s2). The run bit and the flush pulse pass two stages of its own,
and the release, out's close and the stage reports one. The active settings pass three, one more
than the header, so that an opening and the dead-layer rule see them as they
stood in the cycle before the header beat. Reset fills this line from cfg. It also holds the registers of
the counter strobes and of the busy-slot count, which lags the slots by a
cycle. The work is done by five modules below it.

.. list-table::
   :header-rows: 1

   * - module
     - registers
     - work
   * - eam_evt_mgr_compare
     - compare results of the headers in s2
     - header IDs in s1 against each other, the ID state and the headers in s2
   * - eam_evt_mgr_layer (one per layer)
     - decided headers of the last cycles, layer abort
     - trailer frame, layer abort, the slots that await the layer, the oldest
       matching and awaiting slot, the slots each join would skip
   * - eam_evt_mgr_header
     - ID state, agreed IDs, layer state, responses
     - the header rules in layer order
   * - eam_evt_mgr_table
     - slot table (busy, snapshot, layers, status, counts, stage progress),
       settle counters
     - release, trailers, output start, flush, input deadline, out's close,
       stage reports, writes of the header rules
   * - eam_evt_mgr_release
     - oldest slot, age order of the slots, ages, due and abort levels,
       latency mark
     - release, ages, due level, stage deadlines

Within a cycle the slot table first applies the release, trailers, output
start, flush, input deadline, out's close and stage reports. Each of these is worked out
per slot, with no pass over the reporters or layers. The header rules then run
on that table in layer order. The rules do not wait for these steps. They read
the busy, done and closed bits of each slot as the registered bits with this
cycle's release, flush, out's close, trailers and input deadline ORed in per
bit, which
equals the table after the steps (an assertion compares the two). The output
start reaches the rules only through the flushed bit, and so only in the next
cycle. Everything a layer's rules need that no other
header of the same cycle can change is worked out beforehand in parallel, by
the layer modules and the table:

* the slots that await the layer, taken from the registers and masked by the
  release, flush and input deadline of this cycle;
* the oldest awaiting slot, the oldest slot whose agreed ID the header
  carries, with and without the jump slot, and the awaited ID;
* for each slot a join may take, the older awaiting slots that it skips;
* whether the layer is still in its event after an abort. A layer never sends
  a header and a close in one cycle, so the rules do not wait for the trailer
  frames.

The rules are not run layer after layer. Each layer is first decided as if no
event had opened in the cycle, against the state at the start of the cycle, and
only a few facts of the earlier layers enter its decision, each as the last
select:

* a restore of the jump slot and whether the header carries the restored ID;
* the last layer that wrote the expected ID (a restore, refusal or opening);
* an entry that ends the provisional jump slot;
* the slots that the earlier layers left or skipped, for a repeated refusal.

While the next slot is free, a refusal ahead of the opening repeats the last
refused ID and leaves it as it was, so the repeat rule compares the header with
the refused ID at the start of the cycle. The last refusal passes from layer to
layer only for the count of refused IDs. A restore ends the provisional jump
slot, so a restore and the end of the slot are decided as if no earlier layer
had restored, and only the other rules wait for an earlier restore.

The first layer that would open does open, which a priority over the six
layers finds. The decisions up to it stand. The layers after it await the new
event and are past the guard, so rule 5 cannot apply to them, and they are
decided again with the new event in place. Only the first of them to enter a
new jump slot can restore it, which a second priority finds. One cycle can hold
two restores. A layer restores the jump slot of an earlier cycle, its opener
then leaves it and jumps, and a later layer restores the new jump slot with the
restored ID plus one. The rules keep a flag for each of the two restores, and
both slots take their restored IDs. At most one layer opens and at most one
restores each jump slot, so the opening, the restores and the IDs and layers
they write are picked from the decisions at once. The other writes of the rules
are made from the decisions in layer order. The rules write back only by
setting bits (done, joined, marked, link error and ID mismatch) and by clearing
the ID jump bit on a restore, so the table merges them with a few gates per bit. An opening
replaces the whole entry of the next slot, and the header rules drop their
own earlier writes to that slot. Ages, due and abort levels are worked out for
both outcomes of an opening and selected at the end, to keep the deadline
compares off the rules. The input-closed flags, joined layers and invalid
layers that other units read are registered from the table's next state, so
they keep the timing they would have behind the table registers and add a few
gates after the rules' last writes.

The rules hold the jump slot twice: one-hot, and as a copy that takes the next
slot when a jump opens and is cleared when the slot is released. The two agree
while the slot is provisional, which is when the layer modules, the compare and
some of the rules read the copy. So the slot's loads, some 80 on one register
before, are shared between two registers that synthesis keeps apart.

Every compare of a header ID with a register is made a cycle early, in s1,
against the registered state, so the rules pass single bits from layer to
layer. Where the header rules write that register in the same cycle, from the
headers in s2, the compare module takes instead the compare of the header in
s1 with the header in s2 whose ID was written. Two of these cases are easy to miss:

* after a corrupted join the layer's last ID is the agreed ID of the oldest
  slot that awaited it, so the compare with that slot's agreed ID is taken;
* a jump that opens in the same cycle as a restore or refusal keeps the
  expected ID set by that earlier layer, plus one, as the ID that restores it.

The unit test has a directed case for each, and one for the two restores of a
cycle.

Input path tokens
-----------------

ssid_map takes ``link_token_t`` per layer and produces ``ss_token_t`` per layer
a fixed number of cycles later, keeping the token order and the ``ends`` bit.
It drops stubs (not START or END) by class and clears the layer's duplicate
CAM at START. A dropped stub with ``ends`` set leaves as ``TOKEN_END`` of its
slot, so the end is kept.

data_org writes each STUB token into the slot's stub store at the next free
index (0 to 127, in arrival order) and links it at the head of its
superstrip's list. START clears the slot's row-valid bits of that layer, so
nothing depends on the RAM contents before the event writes them. Each stored
stub's superstrip, and each end, is pushed into the layer's broadcast FIFO with
its slot. An entry holds a stub bit, an end bit, the slot and the superstrip,
so the last stub of an event and its end share one entry. A START with
``ends`` set pushes the end of the slot that the layer's previous START
entered, which the lane keeps for this, ahead of any stub of the new event.
The broadcast sends the superstrip of an entry with its stub bit set, and a
layer is done with the slot once it pops an entry with its end bit set.

Broadcast and match
-------------------

data_org broadcasts one event at a time, in slot order. For the current slot
it pops each layer's FIFO while the head belongs to that slot and drives
``o_bcast``. A layer is done with the event when its end has been popped, or
when the event's input has closed and the layer did not join, or when the
layer is dead in the snapshot (its entries for the slot are then popped and
discarded). When every layer is done and the banks' flag buffer is free,
data_org drives ``o_match_end`` for one cycle, after the last broadcast of the
event, with the enabled mask (live and valid layers), threshold and bank
enables. ``i_abort`` (the match and encode deadline) ends the broadcast of the
slot early: its remaining entries are discarded. The input of an aborted event
can still be open, so a layer can join it after its match end. A slot whose
match end has been sent takes no START until the event manager opens a new
event in it (``i_slot_busy`` rises), and the entries of a layer whose START it
refused are popped and discarded up to that layer's end. A layer can join an
event in the last cycles before its trailer and send its START only after the slot
has been released and opened again. data_org therefore keeps the joins of
``i_joined`` whose START has not arrived when ``i_slot_busy`` falls, and refuses
the layer's next START of that slot as the old event's, with its entries. Every broadcast beat also
carries the bank enables of its event (``bcast_t.bank_enable``), taken from the
snapshot of the slot being broadcast, as for the match end. A beat in the
cycle of a match end already belongs to the next slot and carries its enables.

Each bank registers the broadcast and ``o_match_end`` through the same
pipeline, so the end is seen after the last superstrip. At the end the bank
copies its latches into the flag buffer together with the road flag and clears
the latches for the next event in the same cycle; a superstrip of the next
event arriving in that cycle is kept. ``o_flag_full`` stays high until road_enc
pulses ``i_release``. The bank's usage-count scan takes the whole buffer into
a scan buffer of its own. ``o_copy_hold`` stays high until road_enc has
released the buffer and never waits for the scan. data_org issues no new end
while bank 0's ``o_copy_hold`` is high or a previous end is still in the bank
pipeline. Every bank holds, takes and skips in the same cycles, so bank 0's
hold stands for all of them.

Clock gates
~~~~~~~~~~~

Nearly all flops of the block sit in the banks, and most of them can change
only in a few cycles. We therefore clock them through integrated clock gates
(``eam_clock_gate``, the kit's ICG cell in synthesis and a latch model in
simulation), one set per group of 64 patterns (``min(64, PATTERNS)``). Each
gate's enable is a register, or a small decode of registers, from the cycle
before the edge it opens, ORed with ``!i_rst_n`` so that the synchronous reset
reaches every flop behind it. ``i_test_mode`` drives the test input of every
gate and opens them all.

.. list-table::
   :header-rows: 1

   * - gate
     - registers behind it
     - enable (cycle before the edge)
   * - ``g_group[g].u_gate_pattern``
     - ``pattern_r``, ``loaded_r``
     - ``write_group_r[g]``, the group of the registered loader write, one-hot
   * - ``g_group[g].u_gate_copy``
     - ``copy_ss_r``, the superstrips of the group's bus copy
     - ``bcast_any_r``, a beat valid in the bank in the input stage
   * - ``g_group[g].u_gate_latch``
     - ``latch_r``
     - a valid beat in the group's bus copy, or ``end_copy_r[g].valid``
   * - ``g_group[g].u_gate_flag``
     - ``flag_r``, ``mask_r``
     - ``end_copy_r[g].valid``
   * - ``u_count.u_gate_scan``
     - ``scan_flags_r``
     - ``scan_take``

The bank's input stage drops a beat whose ``bank_enable`` bit for the bank is
clear, so a bank outside an event's mask opens no copy gate for it and clocks
its latches and flags only at the copy, which clears the latches. The valid
bits of the bus and end copies, the input stage, the count control and the flag
buffer state take every edge. Every gated register has an explicit next value
(``*_nxt``), and the bank asserts, per group, that it differs from the current
value only while the gate's enable is set.

The superstrip of a copy is written as ``ss_nxt = source valid ? source ss :
ss_r``, and the gate opens on the valid bit of the stage it copies. A second
level of copies, if one is ever added, must open on the valid bit of the first
level, the stage it copies. The input stage's valid bit leads that by a cycle,
so a second level opened on it would load the first level's stale superstrip
beside a fresh valid bit (design review, bank clock gating).
The bank asserts that every valid copy equals what its source held in the
cycle before and that its gate opened at the edge that loaded it.

The bank's unit tests ``am_bank_gate``, ``am_bank_gate_test_mode`` and
``am_bank_gate_p64`` compare the edges of every gated clock, cycle by cycle,
with those expected from what the testbench sent, and check flags, masks and
counts against its model. They pass in the simulator and in Verilator, so in
both a flop behind a gate samples the value from before the edge, as every
other flop does.

The bank's gate checks keep the inputs of earlier cycles in registers of
their own rather than in ``$past``. Verilator 5.052 gives all instances of a
generate loop one ``$past`` register for a signal declared inside the loop, so
such a check compares one group's signal with another group's.

Usage counts
~~~~~~~~~~~~

Each bank counts, per pattern, the events in which the pattern's road flag was
set at the copy, whatever road_enc later does with the road. The counts live in
``eam_am_bank_count``, in a one-read one-write RAM of ``PATTERNS``/8 rows of
eight ``COUNT_W``-bit counts (128 rows of 8 x 16 bits at 1,024 patterns). Every
bank scans every event, a bank outside the event's bank mask with no flags set,
so all banks count the same events and keep the same timing. Every bank's scan
buffer takes every scanned event, whatever the mask, so a bank outside the mask
never scans flags left from an earlier event.

A scan of an event outside the bank's mask changes no count unless it clears
them, so its rows run in step with the other banks' scans while the RAM is
neither read nor written. The mask bit travels with the copy (``i_copy_enable``)
into the due scan, and the RAM takes the scan's reads and writes when the bank
was in the mask or the scan clears the counts, by the event's own clear or by
one carried from a skipped event. Following the event's own clear alone would
lose a carried clear in that bank (design review, bank clock gating).

Each copy without ``count_freeze`` makes a scan due. The scan first takes the
whole flag buffer into a scan buffer of ``PATTERNS`` flops in one cycle, together
with the event's ``count_clear``. It then reads one row of eight flags from the
scan buffer and one row of counts per cycle, and writes the row back with each
flag added in the next cycle, beside the read of the next row. A scan takes
``PATTERNS``/8 cycles whatever the flags and runs to its end unless a sweep
stops it. Flush, deadlines and the bank mask do not stop it.

.. list-table::
   :header-rows: 1

   * - cycle after the take
     - RAM read
     - RAM write
     - flag row taken
   * - 1
     - row 0
     -
     - flags 0 to 7
   * - k (2 to ``PATTERNS``/8)
     - row k - 1
     - row k - 2
     - flags of row k - 1
   * - ``PATTERNS``/8 + 1
     -
     - last row
     -

Each count saturates at its all-ones value. The match end carries two settings
from the event's snapshot. With ``count_clear`` the scan writes each flag in
place of the sum, so the counts restart with that event, counted once. With
``count_freeze`` there is no scan, the counts stay as they are and
``o_not_scanned`` pulses in the cycle after the copy. The scan adds the scan buffer and its
load mux, a 128:1 mux of 8-bit flag rows at 1,024 patterns and an increment to
the most replicated unit. The readback adds a ``PATTERNS``:1 mux of single
flags. We accept the area of the scan buffer.

A due scan takes the flags in the first cycle in which the RAM is free of
scans, with no scan read and no scan write, and no sweep is due or runs. When
scans follow each other, this is two cycles after the previous scan's last
read, so a scan can start every ``PATTERNS``/8 + 2 cycles (130 at 1,024
patterns), within the 144 cycles of an event. The take depends on the copies,
the scans and the sweep only, never on readback requests. A request goes to
one bank, and a take that waited for a read would let that bank skip an event
that the other banks scan.

The flag buffer goes to the next copy once road_enc has released it. The copy
never waits for a scan, at any input rate. ``o_copy_hold`` is high while
road_enc holds the buffer, in the cycle after the copy and while a sweep is due
or runs. When a copy (``i_copy``) finds the event in the buffer still due,
because the scan before it is still running, that event is skipped:

* it is scanned in no bank, and ``o_not_scanned`` pulses in the cycle after the
  copy, so event counter 21 counts it once, as for a frozen event;
* its ``count_clear`` passes to the next event that is scanned, whose scan
  then writes its flags in place of the sums, also across frozen events;
* beside a frozen copy, ``o_not_scanned`` pulses in the two cycles after the
  copy, one for each event.

The take and the copy are decided in the same cycle. A take in the cycle of
``i_copy`` reads the flag buffer before the copy loads it, so the take wins and
nothing is skipped. A copy one cycle earlier skips the event. The skip depends
on the same state as the take, so every bank skips the same events, a bank
outside the event's bank mask included, and cfg counts bank 0's pulses.

An event is skipped only when the copy of the event after it comes less than
``PATTERNS``/8 + 2 cycles after the take of the event before it. The take of an
event comes 3 cycles after its end reaches the bank, or 130 cycles after the
take before it, whichever is later. At one event per 144 cycles, with every end
in the bank within 157 cycles of its event's opening, every take comes by 160
cycles after the opening and every scan is done by 290. The copy of the event
two behind comes 290 cycles after that opening at the earliest, so nothing is
skipped. In the unit test an event A that ends 133 cycles after its opening
is taken at 136 and scanned from 137 to 264. Event B, opened at 144 and copied
at 163, is taken at 266, ahead of the copy of the event opened at 288. Above
the rated rate, for example with frames that open events every 72 cycles, the
banks skip nearly one event in two, and the match no longer falls behind.

An event closed by the input deadline falls outside that bound. It is copied
270 to 285 cycles after its opening in ``top_late_close_stream`` and scanned
for the next 130 cycles, and the event opened 144 cycles after it is copied
meanwhile and waits in the flag buffer. The event opened 288 cycles after the
late one then skips that waiting event if its own copy comes within about 113
to 128 cycles of its opening. The stream and join tests do this twice each,
where a late event is followed by two whole events and the second is copied
about 92 cycles after its opening. Such an event still has its trailer and
roads. Only its usage counts miss it, and event counter 21 counts it.

After reset the bank writes zeros to every row before its first copy, and
``i_count_sweep`` starts the same sweep. A sweep writes one row per cycle for
``PATTERNS``/8 cycles. It waits only for a copy that is already in the bank
pipeline (``i_copy_next``, ``i_copy``). When it starts, it drops a due scan and
stops a running one together with that scan's pending row write, because the
counts are zero after the sweep anyway. No scan takes flags while a sweep is
due or runs. ``o_sweep_busy`` is high from the request, or from reset, to the
end of the sweep, and falls ``PATTERNS``/8 + 2 cycles after the request (130 at
1,024 patterns), or up to two cycles later when a copy is in flight.

A readback request (``i_count_read`` with the pattern in ``i_count_addr``) is
held until a cycle in which no scan reads or writes, then reads its row through
the RAM's read port. The read waits for the last write of a scan that has taken
its flags, so it returns the count after an update that was under way. It can
also issue in the cycle a due scan takes its flags, one cycle ahead of that
scan's first read, and this is the only cycle in which a read meets a due scan.
A read that waits while its due event is skipped returns the count without it.
Such a read adds the pattern's flag from the flag buffer, which still holds the
due flags in that cycle, to the count read, saturating, or returns the flag
alone when the scan carries ``count_clear``. The flag and the clear are
registered with the read. A read issued after an event's copy therefore
returns the count after that event, unless the event is skipped, which matters with a low output latency,
where the trailer can leave before the scan has taken the flags. A request sent
while the match end is still in the two-cycle bank pipeline can read the count
before that event.

The answer comes within ``PATTERNS``/8 + 4 cycles of the request (132 at 1,024
patterns). The worst case is a request in the cycle a scan takes its flags. It
waits for the scan's reads and last write, then issues in the next free cycle,
also when the next scan takes in that cycle. A request that finds a sweep due
or running is answered with zero two cycles later without a read. A sweep
requested while a read waits for a scan makes that read return zero, and cfg
avoids that order.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_count_sweep``
     - in
     - one cycle, write zeros to every count
   * - ``o_sweep_busy``
     - out, register
     - a sweep is due or runs (after reset, or after ``i_count_sweep``)
   * - ``o_copy_hold``
     - out, register
     - the next copy must wait (road_enc holds the buffer, or a sweep)
   * - ``i_count_read``, ``i_count_addr``
     - in
     - one cycle, a count read by pattern within the bank
   * - ``o_count_valid``, ``o_count_data``
     - out, register
     - one cycle, the count read
   * - ``o_not_scanned``
     - out, register
     - one cycle for each event that is frozen or skipped, after its copy or
       the copy that skips it

``COUNT_W`` defaults to ``USAGE_COUNT_W`` (16). The unit test runs with 3 bits
as well, so that counts saturate within a short test. The unit testbench
(``make test TESTS='am_bank*'``) compares the cycle of every take, every count
read and the end of every sweep with its model. Its ``count_overlap`` case
places reads beside takes, with the due flag and with the clear, and sweeps
while a scan is due behind a running one, and reads every count as zero after
such a sweep. ``count_skip`` sends copies closer than a scan, aims copies at
the cycle of the take and the cycle before it, and skips clearing events
beside frozen ones. ``count_rate`` runs 1,024 patterns at one event per 144
cycles, with the A and B events above and ends up to 141 cycles after the
opening, and requires that nothing is skipped. The top asserts that all banks
pulse ``o_not_scanned`` and hold in the same cycles.

Roads
-----

road_enc reads the flags while ``i_flag_full`` is high and emits road beats of
up to two roads, in ascending road ID (``bank * PATTERNS_PER_BANK + index``),
with valid and ready. The beat with ``last`` set closes the event, also when
there is no road. The matched-layer mask of each road comes from the banks'
mask read port one cycle after the address. road_enc releases the flag buffer
with the last mask read, so the next event can start while the last beats wait
in the output queue. The queue is a FIFO of eight beats followed by an output
register. A beat that finds the FIFO empty and the register free goes straight
into the register, so the register adds no cycle. road_enc reports the road
count and its caps in the cycle after the last beat of the event is taken. A
deadline that falls due after the last road was issued cuts nothing, so the
queued beats still leave and the deadline bit stays clear.

We find each road by its rank among the set flags. A count tree per bank
builds running sums over groups of 16 flags, and each of the two lanes looks up
the bank, the group and the bit of its rank in four register stages. The flags
hold from ``i_flag_full`` to the release, so every stage of the tree holds its
value for the whole event.

.. list-table::
   :header-rows: 1

   * - cycle after the flags
     - register
     - content
   * - 1
     - ``group_count_r``
     - set flags in each group of 16
   * - 2
     - ``block_sums_r``
     - running sums over the eight groups of a block
   * - 3
     - ``block_ends_r``
     - running sums over the blocks of the bank, the last one the bank total
   * - 4
     - ``group_sums_r``, ``bank_sums_r``
     - running sums over the groups of each bank and over the banks, saturated at 511

The first rank is issued in cycle 4 and the lanes read the bank sums in that
cycle. They read the group sums a cycle later, so the group sums have one
cycle to spare. The add of the block end to the sums within a block has a stage
of its own, because the running sum over the blocks and that add did not fit
one cycle.

Combinations
------------

comb takes road beats and, per road, reads the six pattern words from one of
its two pattern copies and the head rows of the superstrips, counts the usable
stubs per layer and decides the road's combinations (see ``interface.rst``).
The count stage takes two roads per cycle. The road beat, the loader's table
writes and the readback requests are registered where they enter comb, and the
count stage takes them a cycle later, so that the hold buffers of these input
paths do not sit in series with the pattern copies' address and write logic.
In that series the paths missed setup at the slow corner in comb's layout. The
table ports share one register stage, so a write and a readback keep their
order. The head rows are registered on entry to comb as well, a cycle more in
the count stage, because the path from data_org's row read through the stub
sums missed setup in the same layout. comb takes a road beat only when its
queue can hold every beat still in the road register, the count stage and the
grant plus that one, and holds its road ready low in reset. Up to 15 beats are
in flight between the road port and the queue write, and comb asserts that
bound.

A pattern readback reads copy 0 in a cycle without a road beat. Once it has
waited ``READBACK_WAIT`` (32) cycles, comb holds its road ready low for one
cycle and serves the readback in the next, when the road cycle that the hold
left empty reaches the copies. comb's readback data therefore come at most 37
cycles after the request at its port, and a readback costs the road stream at
most that one cycle. At most one readback is in flight, and the next can start
only after the first has its data, so held cycles are at least 39 cycles
apart, four in any 144 cycles. An event of 256 roads takes 129 beats, which
leaves 11 of the 140 remaining cycles to spare.

comb's registers are reset from a register of the reset input (``rst_n_r``) and
leave reset one cycle after the rest of the block, because the input's path
through the reset's buffer tree missed setup at the slow corner in comb's
layout. The input reaches only ``rst_n_r``, a second register (``out_on_r``),
the road ready, the road valid register and the gates at comb's outputs. The
gates hold every output valid low from the first cycle of reset through the
second cycle after it, since comb's registers keep their values to the end of
the first cycle after reset, and the readback data and the high-water mark read
zero after reset. In the first cycle after reset the road ready is high, and a
road beat, a table write or readback request and the abort are taken by comb's
input registers, which have no reset, and reach the rest of comb once it has
left reset. The road valid register takes the port's handshake and the count
stage drops a readback request seen in its reset, so no road beat or readback
offered while the block is in reset is taken. comb asserts that its outputs are
quiet from the first cycle of reset through the first cycle after it.

Grants against the event cap happen in road order. Combinations are numbered
by a running index of ``INDEX_W`` (12) bits that runs on across events and
wraps. Each event starts at the group of ``LANES`` after the previous event's
last group, so its first index is the previous event's stop index rounded up
to a multiple of ``LANES``, and an event without combinations takes no group.
The grant works with indices within the event and adds the event's base a
register later, to keep the adds out of the cap chain. Each granted road
carries the running index of its first combination (``first``). The event's
last queue entry is marked ``last`` and carries the cap bits. It is the
event's last granted road, or an entry of its own when no road was granted.
Granted roads go into a queue of 256 entries.

Head rows and stubs are read from data_org with ``head_read_t`` and
``stub_read_t``. A head row comes ``HEAD_READ_LATENCY`` (2) cycles after its
request, from a register, and a row that the event has not written reads as
empty. A stub entry comes ``STUB_READ_LATENCY`` (1) cycle after its request,
straight from the stub store's RAM wrapper, which the rule between units
allows for read data. With a register there, a list step took three cycles,
and a road whose 16 stubs of one layer sit in two lists of eight kept its lane
busy for 24 cycles. Comb streams of heavy roads mixed with single roads then
fell 10 to 16 cycles per event further behind. The slot is part of every RAM
address. The head table has three copies written together, one read by the
input's read-modify-write and two by comb, so the input never competes with
comb for a read port. Row-valid bits per slot and layer are kept in flops and
cleared when the event starts.

From the queue the deal hands roads to ``LANES`` lanes. Each lane writes its
combinations by running index into a window of its own, and the merge sends
them from the windows to the fitters in running order::

   count -> grant -> queue (256) -> deal -> lane x LANES -> merge -> fit x LANES
                                     |                        ^
                                     +--- end queue (8) ------+

Deal
~~~~

The queue keeps its four head entries in registers, so the deal starts at
flops. The deal takes them in road order, at most one road per lane per cycle,
and nothing past an event end in the same cycle, so the heads of one cycle
belong to one event. The roads taken in a cycle are matched to the ready lanes
by size:

- The ready lanes are ranked by the combinations they still have to issue
  (``o_pending``), the lower lane first on a tie.
- The roads are ranked by their grants, the largest first, the earlier road
  first on a tie.
- The road of rank ``r`` goes to the ready lane of rank ``r``.

Both ranks come from pairwise compares of registers (the lanes' ``o_pending``
and the queue's heads) in the cycle of the deal. Lanes gives what ``o_pending``
counts in each cycle. A rule that gave the first
road of a cycle the lightest lane put every road of 16 that follows a single
road on one lane. A single road, a road of 16 and 12 single roads, repeated,
then took 176 cycles per event in the small build. The choice of lane changes
the timing of the combinations, not their order.

When the deal takes an event's end, it writes the event's end entry into the
end queue in the same cycle, behind the event's last dealt road. The end queue
holds eight entries in flops, one per slot, because each entry belongs to an
event that still holds its slot. The deal stops when the queue lacks room.

.. list-table::
   :header-rows: 1

   * - ``end_entry_t`` field
     - meaning
   * - ``slot``
     - the event
   * - ``stop``
     - running index after the event's last combination
   * - ``next``
     - the next event's first index, ``stop`` rounded up to a multiple of ``LANES``
   * - ``road_comb_cap``, ``comb_cap``
     - the event's cap status bits

Lanes
~~~~~

A lane holds 32 road buffers, taken in dealt order and freed in that order.
Each layer has its own walker, which fetches the road's usable stubs (at most
the road's grant per layer) into a buffer RAM of 512 x 33 bits, one word per
buffer and position. A list step is the request register and the one-cycle
read, whose returned pointer forms the next request, so each layer interleaves
``CONTEXTS`` (2) walks to keep its read port busy. The walker stages the next
list in a register, taking the next list of the oldest held road that has one
left on the layer, across events, and a context that ends its list takes the
staged one in the same cycle. The row, grant and slot of the buffer at the
walker's pointer are read into registers a cycle ahead, from two 32-way reads
(the buffer at the pointer and the one after it) that the pointer's step selects
between, so the list search starts at a register. Those registers hold the
buffer as it was a cycle before, so the walker takes a pushed buffer a cycle
after the tail has passed it.

The walker also tells which positions are written, from its own registers and
without a bit per position. Lists are staged in buffer order and, within a
buffer, in position order, and one context walks each list in order. A position
of a held buffer is therefore written once it lies before the walker's next
list (``pointer_r`` and ``list_r``) and outside the staged list and the rest of
each context's walk. The walker answers this for the enumerator's combination,
one position per layer. An aborted road's dropped walks read as written, which
no candidate uses. The lane keeps a bit per position under simulation only, and
asserts for every enumerated combination that the walker's answer matches it.

The enumerator runs through the held roads in dealt order and turns each into
candidates, one combination per cycle in the road's own order (full
combinations with the highest present layer fastest, then the blocks that leave
one layer out). A candidate holds the road's buffer, the combination's index
in the road, its layers and the stub position on each layer. It is enumerated
ahead of its stubs. The lane holds 32 candidates in a ring, in enumeration
order, with a hole where one has issued. Each candidate keeps a bit per layer
that is set when its stub is in the buffer, from the walker's answer when it is
enumerated and from the walker's writes after that, so its ready bit is a
register and no search of the written positions sits in front of the issue.

Every cycle the lane issues the first ready candidate from the ring's head.
This is the oldest held road that has a ready combination and, within it, the
lowest such index. The pick is registered, the buffer RAMs are read in the next
cycle at the candidate's positions, and a cycle later the combination is
written into the window. The road's first index plus the candidate's index
gives the combination's running index, which fixes its row and column. The
head of the ring skips to the oldest valid candidate a cycle late, to keep the
pick out of its path. The pick and the skip use one search, for the first set
bit at or after the head, wrapping once. Two lists of eight of one layer,
walked side by side, thus give one combination per cycle, and while one road
waits on a long list the candidates of later roads fill its steps.

A buffer is freed once the enumerator has left it, every combination of its
road has been read and no walk or staged list of it is left. A road cut at its
grant can fetch stubs that none of its combinations uses, so the last walk can
end after the last combination. An aborted buffer is freed a cycle after the
abort, from a register. ``o_busy`` covers held roads, the two issue stages and
the window's entries.

``o_pending`` counts the combinations of held roads not yet read from storage.
The lane keeps this count per slot. A push adds the road's grant to its slot,
a read from storage takes one off, and a slot whose abort was high in the
previous cycle is cleared, together with a push or read of it in that cycle.
``o_pending`` is a register that takes the sum of the eight counts as they will
be after the cycle. The deal therefore sees, in every cycle, the combinations
not yet read of the roads held at the start of that cycle, without the slots
whose abort was high two cycles before or earlier, so an aborted road is
counted in the abort's first two cycles. This equals the sum over the held
buffers that the lane computed before it kept counts, and the lane asserts
every cycle that the total and each slot's count equal that sum. The count
relies on an abort staying high until the lane holds nothing of its slot.

Each buffer keeps what its consumers read:

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - read by
   * - ``slot``
     - 3
     - walkers, enumerator, free, busy
   * - ``road``
     - 14
     - the read stage
   * - ``combs``
     - 5
     - walkers (to cut lists), enumerator
   * - ``first``
     - 12
     - enumerator, the read stage
   * - ``row`` per layer
     - 6 x 44
     - walkers, enumerator (radix)
   * - ``remaining_r``
     - 5
     - free

A layer's radix and presence follow from its row counts (the clipped sum, zero
for a missing layer), so the enumerator derives them from the row when it
loads a road, and the buffer does not hold them. The deal's road still
carries them, and the lane asserts on every push that they agree with the row.
The buffers stay in flops. Each layer's rows (32 x 44 bits) lie under the RAM
wrapper's 4,096-bit floor, and the buffers as a whole would need a read port
for each of the six walkers, the enumerator and the read stage.

Buffers are freed in order, so a road of 16 on a slow list holds every buffer
dealt to its lane after it until its last combination is read. With 16 buffers
a lane behind such a road filled up with single roads and refused the next road
of the queue, which stalled the deal for every lane. Roads of 16 on two lists
among singles then ended 9 to 15 cycles later in a stream than alone
(``comb_two_lists``, simulator). With 32 buffers they end as they do alone. The
cost per lane is 16 more buffers of 303 bits in flops and twice the buffer RAM,
24 register-file tiles in place of 12.

Window
~~~~~~

The combinations of an event are cut into aligned groups of ``LANES``: group
``k`` holds running indices ``k * LANES`` to ``k * LANES + LANES - 1``, and
combination ``g`` sits at position ``g mod LANES``. Each lane writes its
combinations into a window of its own of ``WINDOW_DEPTH`` (32) rows of
``LANES`` entries, row ``(g / LANES) mod 32`` and column ``g mod LANES``,
with a valid bit per entry. The group number runs on across events and every
event starts at a new group, so the rows of two events never alias.

Each position of the window is a RAM of 32 rows of ``comb_t`` (229 bits) behind
the one-read one-write wrapper, so a lane has ``LANES`` of them. A lane writes at
most one combination per cycle, into the RAM of its position, and the merge reads
one row of every RAM in the cycle in which it takes the row. The read data comes
a cycle later (``o_take_comb``). The valid bit and a copy of the slot of every
entry stay in flops. The merge decides on them, the abort clears entries by the
slot and ``o_busy`` is taken from them, so no decision waits on a RAM read. In
flops, the windows were 117,248 bits with their write enables and a 32:1 read
multiplexer per bit, about half of comb's cells. In simulation the window keeps
a copy of its entries in flops and asserts that every row taken reads back the
combinations written to it.

.. list-table::
   :header-rows: 1

   * - event
     - window
   * - write of combination ``g``
     - only while ``(g / LANES - i_group) mod 1024 < 32``, onto an empty entry
   * - ``i_row_take``
     - clears the valid bits of row ``i_group mod 32`` and reads the row from the RAMs
   * - ``i_abort[s]``
     - clears every entry of slot ``s``, and the lane writes nothing more of ``s``

The lane keeps the window bound at the enumerator. Running indices increase
along the lane, because roads are dealt in order and an event's indices follow
the previous event's, so a combination past the window is followed only by
others past it. The enumerator waits while its next combination lies past the
window, and every candidate therefore lies inside it. ``i_group`` only moves
forward and never passes a combination that is still to be written, so a
candidate stays inside the window until it is written.

The depth sets how far a lane can run ahead of the merge. A road of 16 on a
slow list holds ``i_group`` while the other lanes go on with the singles
behind it, and with 16 rows they stopped at the window's edge. We measured
comb's rate in the simulator on the large build, with 16 road buffers per lane
for the first two columns:

.. list-table::
   :header-rows: 1

   * - test
     - 16 rows
     - 32 rows
     - 32 rows, 32 buffers
   * - ``comb_throughput`` (heavy then light)
     - 174 cycles per event
     - 144.0
     - 144.0
   * - ``comb_stream`` (a road of 16 and 14 singles, repeated)
     - 171 and 175
     - 144.0
     - 144.0
   * - ``comb_two_lists`` (roads of 16 on two lists among singles)
     - 187 and 190
     - 143.7 and 144.3, events up to 15 cycles late
     - 144.0
   * - ``comb_two_lists_ends``
     - 170 and 177
     - 143.6
     - 143.6

Every other mix of the comb unit tests keeps 143.9 to 144.1 cycles per event
with 32 rows and 32 buffers, in both builds (see Lanes for the buffers), except
the small build's roads of 16 on two lists among singles at 144.3 on seed 3
(``comb_two_lists_small``). The tests allow 8 cycles over a stream of 24
events for the jitter of its first and last marker, so that run passes.

The merge cannot deadlock. It waits for the lowest unsent combination ``g``,
which lies in group ``i_group``, and we show that the lane that holds it
always writes it:

- Storage. ``g``'s road is held, because the deal pushed it. The walkers walk
  every held road's lists in dealt order and a walk waits for nothing but its
  read port, so ``g``'s stubs reach the buffer in bounded time. A full lane
  only refuses new roads.
- Candidates. Every combination enumerated before ``g`` has a lower index, so
  it is either written or in group ``i_group``. At most ``LANES - 1`` of them
  can be candidates, so the ring has room for ``g``, and ``g`` is inside the
  window.
- Issue. Once its stubs are in, ``g`` is ready. Only older candidates go before
  it, each once, so it issues within 32 cycles.
- Window. ``g``'s entry is in row ``i_group mod 32``, which holds only entries
  of group ``i_group``, so it is empty.

The lane asserts these steps: the ring is never full while the enumerator's
next combination is in group ``i_group``, a ready candidate is passed over for
at most 32 cycles, every candidate lies inside the window, and every write lands
inside the window on an empty entry.

Merge
~~~~~

The merge keeps the current group number ``group_r`` (``INDEX_W - log2 LANES``
bits, running across events) in a register. Each lane's ``i_group`` comes from
a copy of its own, and its window RAMs read the row from a further copy, so that
no register drives the windows of every lane. A lane's copies follow the group
while the lane is busy or takes a road. While it is idle the group copy is zero
and the row copy holds, which keeps the copies apart in synthesis, and an idle
lane shows no row and enumerates no road. Each lane shows the valid bits and slots of its window row for
that group on ``o_row_valid`` and ``o_row_slot``, by position. A position counts
as written when a lane shows it, and the merge asserts that no two lanes show
one position. The merge sends the group once every position due is written:

- all ``LANES`` positions, while the end entry at the head is not this event's
  or the group is not the event's last,
- the positions below ``stop mod LANES`` in the event's last group, when the
  event does not fill it.

It sends at most one group per cycle. In that cycle it raises ``o_row_take``,
the lanes clear the row and read it from their RAMs, and ``group_r`` steps by
one. The merge keeps which lane showed each position, and in the next cycle it
takes those lanes' read data into its output register. The fitter at position
``p`` takes combination ``group_r * LANES + p``, so combination ``g`` goes to
fitter ``g mod LANES`` as before, and only the event's last group can have
positions with ``valid`` low. The group after ``group_r`` is kept in a register
of its own, so the compare with the end entry has no adder in front of it.

When ``group_r`` reaches the head end entry's ``next``, every group of the
event has been sent. The merge then sends the event's marker, a beat with
``last`` set and ``valid`` low on lane 0 in a cycle of its own, reports the
combinations sent and the event's status bits, and pops the entry.
``group_r`` is then already the next event's first group, and that event's
groups wait behind the marker, because the merge sends nothing at ``next``
while the ending event's entry is at the head.

The merge cannot deadlock. The combination it waits for lies in group
``group_r``, inside every lane's window, so the lane that holds it can always
write it (see Lanes). Every output of comb to another unit leaves a register.
The merge decides with dup's registered ``o_comb_ready`` of a cycle, the lanes
read the row in that cycle, and the merge drives ``o_comb`` and ``o_report``
from its output registers two cycles after the decision. dup therefore sees two
cycles more between its ready and a combination than a combinational valid would
give, and its room covers them (see below). The event's marker and report go
through the same two registers, so they stay behind the event's last group.
Driving ``o_comb`` from the RAMs' read data through the lane selection would
save the cycle, but it would put logic behind the macros on a signal between
units. The pattern readback to cfg is registered as well.

.. list-table::
   :header-rows: 1

   * - merge register
     - meaning
   * - ``group_r``
     - the group that the merge waits for, ``i_group`` of every lane
   * - ``group_after_r``
     - ``group_r + 1``, compared with the end entry's ``next``
   * - ``count_r``
     - combinations sent of the event, reported at its marker
   * - ``take_lanes_r``
     - by position, the lane whose read data goes out, a cycle after the decision
   * - ``take_valid_r``, ``marker_r``
     - the positions sent and the marker, a cycle after the decision
   * - ``beat_valid_r``, ``beat_last_r``, ``beat_comb_r``, ``report_r``
     - ``o_comb`` and ``o_report``, two cycles after the decision

Deadline and flush
~~~~~~~~~~~~~~~~~~

``i_abort`` of a slot discards the event's work at every step, also for roads
that arrive after the abort, up to the event end. comb registers the abort where
it enters (``abort_r``), and every part below takes it from that register:

* The grant grants nothing to an aborted slot, and still writes the end entry.
  Roads granted before the abort keep their indices, so ``stop`` counts them.
* The deal pops the slot's roads without a lane, and writes the end entry into
  the end queue. A road dealt in the abort's first cycle, while the register is
  still low, reaches a lane, which drops it in the next.
* The queue skips the slot's stored roads. While the deal's first head is a
  road of an aborted slot and the deal takes no end in that cycle, it asks for
  a skip, and in the next cycle the queue's read side jumps to the slot's end
  entry if that is still in the banks, or to the write side if the end has
  not been written yet. An event's entries lie together ahead of its end, so
  the jump passes no entry of another slot and never the end. The queue knows
  where each slot's end is from ``end_place_r`` and ``end_at_r``, written at
  the push of the end and cleared when the deal takes it. The entries already
  in the skid and the heads, at most 20, still go through the deal.
* A lane drops the slot's held roads and candidates, writes nothing more of the
  slot and clears its window entries of the slot. A combination read or stored
  in the abort's first cycle is dropped at the next stage. ``o_busy`` shows
  every slot of which the lane holds a road, a combination in flight or a
  window entry.
* The merge sends nothing of an aborted slot. A group with an entry of an
  aborted slot waits until the lanes have cleared it. A group decided in the
  cycle before the abort is already on its way and leaves comb in the abort's
  second cycle. A group decided in the abort's first cycle is dropped at the
  merge's take stage and not counted, so nothing of the slot leaves comb after
  the abort's second cycle. An abort that rises in the cycle in which a
  finished event's end is decided still sets the deadline bit of its report.
  Once the end entry is at the head and no lane is busy with the
  slot, the merge sends the marker once, reports with the comb deadline bit and
  moves ``group_r`` to the entry's ``next``. The rows of the groups it skips are
  empty by then, because they held only the aborted event's entries.

Every event's combinations lie between its first index and its ``stop``, and
the next event starts at ``next``, so none of an aborted event's work reaches
the next event's groups.

Fit, duplicates and output
--------------------------

Each fitter is a fixed-latency pipeline (``FIT_LATENCY`` cycles) with no
stall. It passes ``last`` along and produces a ``track_t`` per combination
with the parameters, the chi-square and the pass bit against the slot's
cut. comb sends a group only two cycles after dup's ``o_comb_ready`` was
high. dup raises the ready only while its FIFO has room for 14 more groups: the
ready register, comb's window read and output register, the ``FIT_LATENCY`` (8)
stages of the fitter, dup's input register, its group register and the FIFO
write.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - 1
     - constant set and kind select, coordinates, cut of the kind
   * - 2
     - products, phi in two 8-bit halves
   * - 3
     - carry-save reduction of the 19 terms of each row to two words
   * - 4
     - row sums
   * - 5
     - rounding and saturation
   * - 6
     - squares of rows 4 to 11, the square of row 4 cleared in a five-parameter track
   * - 7
     - carry-save reduction of the squares to two words
   * - 8
     - chi-square, saturation and cut

The row sums and the sum of squares cross a register as a sum word and a carry
word, so their carries propagate only in the next stage. The phi products are
taken in two halves, which the row sums shift and add back.

The kind bit of the combination's set is taken with its coefficients in stage 1,
where it also selects the slot's cut for that kind, and travels with the track.
In a five-parameter track row 4 leaves as ``param4``, and the square register of
stage 6 is cleared for it by the kind flop of stage 5. The sum of squares thus
has the same depth for both kinds. ``param4`` is zero in a four-parameter track.

Stage 1 keeps a copy of the coordinates for each of the 12 rows, which costs
about 1,700 flops per fitter. With one copy, every coordinate bit drove the
multipliers of all rows, and its buffer tree took up to 900 ps of the cycle by
the synthesis estimate. Synthesis merges equal registers, so a row's copy is
cleared where the row's coefficient is zero, which leaves the product
unchanged.

dup takes the lanes in combination order, starting each cycle at the lane after
the last one taken, and keeps up to 64 tracks per event in one of two keep
lists of 72 flop entries each. At the end of the event it hands the list to out
as a stream of ``track_beat_t`` closed by a beat with ``last``, and reports the
track count and caps.

dup resolves a group of up to four tracks in every cycle, at every list fill.
The compare stage compares each track with every entry of the list and with the
other tracks of its group. The resolve stage (``eam_dup_resolve``) then works
out, for every set of kept earlier tracks in the group, the entries that are
left and whether a later track hits or loses against them. The chain through
the four tracks only selects among these outcomes, so the cap decision is exact
after any removals in the same cycle. Each track is written to an entry
preallocated for its lane whether it is kept or not, and only the entry's valid
bit waits for the decision. The keep list (``eam_dup_list``) keeps the append
order in an age matrix for the drain.

The count of kept entries is held in a register rather than counted from the
valid bits. The cap can only be reached when fewer than four entries are
removed, so each set of kept earlier tracks needs its removals counted only up
to four, by a tree of saturated counts. This count and the register's distance
from the cap give the cap decision for every number of tracks appended before a
lane. The count after each of the 16 sets of kept tracks is worked out beside
the chain, and the chain's decision selects the one that updates the register.
The deadline abort arrives late from the event manager, so the chain runs
without it and the abort clears the chain's decisions afterwards.

The four entries of the next cycle are chosen among the entries that are
neither valid nor preallocated in this cycle. A parallel prefix counts, for
every entry, the free entries up to it, saturated at four, and lane n takes the
free entry with n free entries below it, so the four searches run side by side.
The valid bits are kept by role (fill and drain) and swap when an event closes.
The cap decision then starts at a register rather than at the bank select.

Each track carries its kind (``five_param``) and parameter 4 through the FIFO,
the resolve stage and the keep lists, so an entry holds 179 bits. The compare
and resolve stages never read these two fields, so the rules treat both kinds
alike. A FIFO word of four tracks is 724
bits wide and takes one row of 16 ``fakeregfile_32x46`` tiles.

out stores records in its record buffer and starts an event's records once the
previous trailer has left and the event's first record is in the buffer. dup
then still drains the rest of the keep list, one track per cycle, while out
sends two beats per record, so the drain keeps ahead. The beat with ``last``
gives out the event's record count, and out loads the trailer once that many
records have been sent. An event that is flushed before it starts waits in the
buffer for its ``last`` and is discarded.

The trailer's due cycle D is out's deadline. out loads a record's first beat
only up to D - 3, so that the beat is presented by D - 2, the second beat by
D - 1 and the trailer at D. A record whose first beat has been presented is
always completed, and under backpressure its second beat and the trailer leave
late. From D - 2 on, once no record is under way, out frees the event's records
in the buffer, clears the read stage (the read in flight included) and frees
the records that still arrive, as it does for a flushed event. The trailer
counts the records sent and sets bit 13 when fewer were sent than dup kept. An
event whose due level is already high when out reaches it sends no record.
Lateness therefore does not build up from event to event. A trailer is late
only while the stream holds it, or when a trailer that the stream held kept its
event from starting in time.

The rest of a cut event can still be in dup's drain list when the output
latency is low or the stream was held. Dropping it at dup's rate of one track
per cycle would hold the next event's tracks behind it, so out pulses
``o_discard_valid`` with the slot, from a register, in every cycle in which it
drops an event that has not ended. dup clears its drain list at once when the
slot is the one it drains, and sends the event's ``last`` when the drain is
free again (after the event's marker for an event closed at dup's deadline).
The trailer waits for that ``last``, so an event that has not left dup by
D - 2 can leave its trailer a few cycles late. A flushed event that has not
ended is discarded in dup the same way.

out counts event counter 9 (``EV_DUP_DEADLINE``) when a trailer with bit 13
is taken. The counter then counts once every event cut by dup, by out or by
both, and never a flushed event, whose trailer carries no deadline bit. The
event manager no longer counts it at dup's report.

out formats each record by the track's kind before the record buffer. A
four-parameter track gives the four-parameter record and a five-parameter
track the five-parameter record, whose first beat has bit 63 set. The buffer
keeps its two 64-bit words per record, so nothing behind it depends on the
kind.

evt_mgr decides an opening two cycles after the header reaches the port, and
out must know two cycles ahead of the due cycle that it may start no more
records. evt_mgr therefore raises the slot's due level ``DUE_LEAD`` (4) cycles
before the slot's age reaches the output latency, which is ``OUT_DUE_DELAY``
(2) cycles ahead of the due cycle. out stops loading first beats from the rise
and keeps a two-cycle history of each slot's level. It presents the trailer
once the level has been high for two more cycles, so the trailer reaches the
port exactly at the opening plus the latency, and once the slot has settled.
In the first cycle in which the trailer waits only for the settle, out closes
the event's input if ``o_input_closed`` shows it open. Until the trailer is
first presented, out loads it from the slot status in every cycle, with the
late bit set when the due cycle has already come. A trailer that could not be
presented in its due cycle is late. When the trailer has been taken, out
pulses the release.

Events open in consecutive cycles when headers of different IDs reach
different layers, so their trailers can be due in consecutive cycles. Once a
trailer is taken in cycle T, out goes on in one of two ways:

- When the next event in its event queue has ended and has nothing to send
  (no kept track, flushed, or due level already high, so that no record could
  start by D - 2), out loads that event's trailer into the output register in
  cycle T, from the slot status of the queue's next entry, and frees its
  records. The trailer is presented in T + 1, or at D or the settle when
  later, and carries the late bit when it is presented after D.
- Otherwise out is idle in T + 1, reads the event's first record in T + 2 and
  presents its first beat in T + 5. An event can therefore send a record only
  when the previous trailer is taken by D - 7. An event that has nothing to
  send and whose ``last`` is taken in cycle T or later has its trailer in the
  output register three cycles after that ``last``.

Trailers due in consecutive cycles thus leave in consecutive cycles on a free
stream, and the release, start and strobes can pulse in consecutive cycles,
each from its register. The event manager takes a release in every cycle, and
the slot freed by one can be taken from the next cycle on. An assertion checks
that a trailer with nothing left to send is presented, once due and settled, at
the latest in the cycle after the previous trailer was taken.

Five-parameter sets
~~~~~~~~~~~~~~~~~~~

A track from a long-lived particle misses the beam line, so a fit that takes
d0 as zero gives it a large chi-square and the cut loses it. A constant set can
therefore be loaded as a five-parameter set, whose rows are read as five
parameters and seven chi-square components. The multipliers, the row sums, the
pipeline and the constant store stay as they are. Only the use of row 4
changes: it leaves as parameter 4 and is left out of the sum of squares.

The kind belongs to the set, because it says how the set's rows are read. It
rides on the loader beat of the set's row 0 offset, is read back with it, is
written only while the block is stopped and keeps its value through reset, like
the rows. A shadowed mode register would have let an event fit old rows under a
new mode, and a reset would have put d0 back into the chi-square of a set loaded
as five-parameter. The second chi-square cut is a register, because it is a
threshold, and it is snapshotted at the opening like ``CHI2_CUT``. Each
combination is cut by the cut of its own set's kind, so one event can mix
kinds.

A five-parameter record is two beats like any other, marked by bit 63 of the
first beat, which is zero in a four-parameter record. Five parameters, the
chi-square, the road ID, the combination index and the whole set would take
130 bits, so the record keeps the index, which names the stubs, and one bit
that tells a set other than 0. A third beat would take 193 beats for 64 tracks,
more than an event period. The road ID is split into bits 13 to 10 and 9 to 0
rather than a bank and a pattern, so the fields mean the same at every bank
size.

dup carries parameter 4 and the mark with each track, 19 bits more per keep
list entry, and applies its rules unchanged. The lower chi-square wins whatever
the kinds, and software that mixes kinds sets the two cuts to a common scale.
out formats each record by its mark.

Fine hit filter
~~~~~~~~~~~~~~~

A filter stands beside each fitter and takes the same combination beat in the
same cycle. It predicts every coordinate of the combination from the two seed
layers of its set, and vetoes the combination when a coordinate of a used layer
lies outside its window. The verdict reaches the fitter in the stage that
registers the pass bit, which is then cleared for a vetoed combination. The
fitter's latency, its other outputs and everything behind it stay as they are,
so dup drops a vetoed track like any failing one, and with ``FILTER_CTRL``
clear the track stream does not change. The rules and the formats are in
``interface.rst``.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - 1
     - set select, seed coordinates for each entry, own coordinates, check bits
   * - 2
     - products of alpha and beta, each in two 8-bit halves, and gamma plus the rounding half
   * - 3
     - carry-save reduction of the five terms of each entry to two words
   * - 4
     - entry sums, shifted to the prediction
   * - 5
     - residual, saturation and magnitude
   * - 6
     - compare with the window
   * - 7
     - veto, the OR over the entries

The veto register is stage 7, so ``o_veto`` is presented ``FILTER_LATENCY`` (7)
cycles after the combination, in the cycle in which the fitter's stage 7
computes the pass bit. The fitter checks at elaboration that the two stage
numbers agree and asserts that a veto only arrives with a combination in that
stage.

Stage 1 keeps two seed coordinates for each of the 12 entries, as the fitter
keeps its coordinates for each row, and clears a copy where the entry's alpha or
beta is zero. A seed field that names no layer, or a seed layer the combination
does not use, selects no coordinate, so that seed enters as zero. A check bit is
set for the entries of a used layer only when the slot's ``filter_enable`` and
the set's enable are both set, so stage 7 only has to OR the failures. The
rounding half is added to gamma in stage 2, beside the multipliers, so the shift
of stage 4 rounds halves up as the fit does. Stage 5 forms the residual and its negation side by
side, and the sign of one only selects and clamps, which keeps the saturation
off a second carry chain. The windows, own coordinates and check bits travel
with the entry to the stage that reads them.

A filter takes every input in the combination's cycle, like the fitter, so a
verdict depends on nothing that changes later. The 24 products are each taken as
two half products, 48 multipliers of 18 by 9 bits, and the z coordinates are
held zero-extended to 16 bits, whose constant upper bits synthesis removes.

The constant store (``eam_filter_const``) keeps the seven sets in flops without
reset, like the fit constants, and the four filters of the large build share
it. Loader target 4 writes one entry, or the seeds and enable, of one set, and
the readback answers one cycle after the request with zero for an address
outside the table. ``eam_cfg_table_range`` refuses set 7 and entries 13 to 15,
so those beats are discarded and counted like other out-of-range beats. Both
constant stores answer through one readback register (``eam_table_readback``),
whose data is zero in every cycle without an answer.

``FILTER_CTRL`` is a control register of cfg and is taken into the snapshot at
the opening like the thresholds. cfg counts the vetoes (event counter
``EV_VETOED``) from the lanes' ``o_veto`` bits, which it registers on entry with
the other strobes, so the counter adds up to one per lane and cycle.

Stage deadlines and flush
-------------------------

evt_mgr raises ``o_abort_enc``, ``o_abort_comb`` and ``o_abort_dup`` for a
slot from its stage deadline until that stage reports the event done, and for
every slot marked by a soft flush. The encoder and comb aborts of a late-closed
event can also rise earlier, for the event opened after it (Reserve for the
next event, below). A stage that sees the abort of the slot it
is working on, or reaches a slot whose abort is already high, drops the rest
of that event's work, sends its ``last`` marker and reports with its deadline
bit. evt_mgr clears deadline bits of flushed events and sets their flushed
bit.

A flush spares the events whose output has started. out pulses
``o_start_valid`` with the slot from a register, a cycle after it presents an
event's first beat (its first record beat, or its trailer when it has no
records). evt_mgr takes the start into its second input stage, where it meets
the flush pulse of the cycle of that beat, and applies it first, so an event
whose first beat is presented in the cycle of
the flush pulse is not flushed. evt_mgr shows the flush in ``o_flushed`` three
cycles after the pulse. out also takes the flush pulse itself and treats an
event that has not started as flushed from the pulse on. It presents no record
of such an event, frees its records, and sends its trailer with the flushed
bit, no deadline bits and a track count of zero.

dup closes an event at its deadline rather than at its end marker, once a group
of the event has reached the resolve stage. The close then swaps the keep lists
as at a marker, and the kept tracks drain to out. The rest of the event's
groups and its marker are skipped (``skip_r`` per slot), and the drain holds
the event's ``last`` beat until the marker has passed, so the slot is released
only after comb and the fitters are done with it. An event with no group in dup
by its deadline still closes at its marker. The close decision takes the abort
from a register in dup, so it comes 3 cycles after the deadline.

The default deadlines are set from an event closed by the input deadline with
its heavy roads last and 64 kept tracks, working back from its trailer. Its
first record beat must leave by the opening plus 448, because the 64th record
must start by 574 (D - 2), and a later start costs records at out's cut. The
times between the stages were measured in ``top_comb_late_close_large``
(``make test``):

.. list-table::
   :header-rows: 1

   * - step
     - cycles
   * - dup's close of the event to out's first record beat (drain start, record
       write, event start, buffer read, read stage, output register)
     - 7
   * - comb's end marker to dup's close (comb's output register, the fitter,
       dup's input and group registers, FIFO and prefetch)
     - 14
   * - the event's last road to comb's end marker, with comb already aborted
     - 18
   * - encoder deadline to the event's last road
     - 8
   * - comb deadline to comb's end marker
     - 6 (small build) to 11 (large)

This gives the latest ends in the specification: the first record beat at 448,
dup's close at 441, comb's marker at 427 and the last road at 409. With the
encoder deadline at 384 the last road leaves by 392 and comb's marker follows
by 410 once comb is aborted. With comb's deadline at 416 the marker comes by
427, comb's latest end. dup would then close by 441, but its own deadline at
432 closes the event at 435 with the tracks it has kept, and the first record
beat follows by 442. In that test the late-closed event is cut in the encoder
alone in the large build, where comb's marker comes at 419 with every issued
road combined, and in comb and dup in the small build, where the marker comes
at 424. All 64 records leave at 440 to 567 (large) and 442 to 569 (small), and
the trailer at 576 without the late bit.

comb's deadline was 404 at first, with the marker by 415 and dup's close by
429. We raised it to 416, which comb's latest end still allows, because the
whole event opened 144 cycles after a late-closed one ends in comb as late as
408 (Reserve for the next event, below).

comb can end an aborted event later than this. The queue skips the event's
stored roads, but each lane frees the event's held roads one per cycle, up to
its 32 road buffers, and the marker waits until no lane holds any of them.
With the roads of 16 first the small build's marker came about 38 cycles after
comb's cut in ``top_late_close_stream`` (simulator). dup's deadline at 432
covers that case for an event cut at its own comb deadline. dup closes by 435
and the first record beat follows by 442.

The queue's skip did not shorten the times we measured. In
``comb_abort_queued`` (``make test``) the aborted event had 132 entries stored
in the queue (63 in the small build) behind a stalled heavy event, and its
marker came 11 cycles (7) after the heavy event's marker with the skip and
without it, because the deal's drop of up to four entries per cycle runs
beside the lanes' drop and the heavy event's last groups. The skip bounds the
queue's part whatever the number of stored roads, and the lanes' one road per
cycle is now what sets the hand-over.

Every signal that link_rx, evt_mgr and out send to another unit leaves a
register in the sender. The one exception among them is out's record ready
(``o_track_ready``), the ready of a valid-ready pair, which out compares from
its registered buffer fill in the cycle it is used.

Reserve for the next event
~~~~~~~~~~~~~~~~~~~~~~~~~~

A late-closed event reaches the encoder and comb late, with roads from about
288 cycles after its opening, and used to hold comb up to its own comb
deadline, 260 cycles into the event opened 144 cycles after it. That event, at
the caps, needs about 150 cycles of comb after the hand-over and was cut by its
own comb deadline (``top_late_close_stream``). The encoder was a limit as well,
because it issues the next event's roads only after the late-closed event's.
With light roads only the next event's roads came at 261 to 390.

The encoder and comb therefore end a late-closed event's work early, as the
reserve rule in ``interface.rst`` (Deadlines) gives, with ``ENC_RESERVE`` = 240
and ``COMB_RESERVE`` = 212 in ``eam_pkg``. Slots open in turn, so the event
opened right after a slot's own sits in the next slot. For every slot, release
compares the next slot's registered age, plus the reserve and one, with the
slot's own encoder and comb deadlines, and takes the slot's input deadline
bit, both busy bits and the age order, all from registers. The results are
registered (``enc_reserve_r``, ``comb_reserve_r``) and join the aborts beside
the compares of the slot's own age. The compares stay off the header rules'
chain, and the abort rises a cycle after the rule holds.

We first applied the comb rule to every event. In a stream of one event per
144 cycles it then cut every event, because each has a younger one 144 cycles
behind it, and the event after a late-closed one still had a window of 144
cycles in comb whatever the reserve. Its end marker came at 380 to 411 with a
reserve of 176, so the rule now applies only to events closed by the input
deadline.

The reserves were set from ``top_late_close_stream`` and
``top_late_close_join`` (``make test``, simulator), with comb's deadline still
at 404. In these a late-closed event at the caps with 64 kept tracks is
followed 144 cycles later by a whole event at the caps, for three road mixes. The comb reserve is set by the heavy
roads first in the small build, where comb is the limit: with 176 the whole
events ended at 407 to 409, with 200 at 384. The encoder reserve is set by the
heavy roads last in the large build, where comb needs about 101 cycles after
an event's last road: with 176, 200 and 230 the whole events ended at 413, 412
and 404 to 409, with 240 at 394 after a late-closed event whose lost layer
stays silent. After one whose lost layer loses its trailer the whole event's
first road comes at 178 to 180 whatever the encoder reserve, because the banks
match it only after the late-closed event's input deadline. With a gap of 144
cycles the late-closed event's encoder deadline falls at 288, so it issues
only up to about 25 roads.

That whole event, with the heavy roads last, ended in comb at 406 to 409 and
was cut by comb's deadline in one of three such events. No reserve moves its
first road, so we raised comb's deadline to 416 and the comb reserve to 212
with it. The late-closed event's comb cut stays where it was, at the next
event's age 204 (348 after the late-closed event's opening at a gap of 144).

The end markers of the whole events after late-closed ones, after their
opening, are now:

.. list-table::
   :header-rows: 1

   * - test
     - build
     - end markers
     - latest against 416
   * - ``top_late_close_stream``, seeds 1 and 2
     - small
     - 321 to 374
     - 42 cycles early
   * - ``top_late_close_join``, seeds 1 and 2
     - small
     - 321 to 373
     - 43 cycles early
   * - ``top_late_close_stream_large``, seed 1
     - large
     - 321 to 408
     - 8 cycles early
   * - ``top_late_close_join_large``, seed 1
     - large
     - 321 to 407
     - 9 cycles early

Only the large build's events with the heavy roads last after a late-closed
event with a lost trailer end past 394. The others end by 394. In Verilator
(``make test SIMS=verilator``) ``top_late_close_stream`` ends at 321 to 375 and
``top_late_close_stream_large`` at 321 to 406, all uncut.

Control and usage counts
------------------------

cfg holds the registers, the loader and the counters. The threshold registers
and USAGE_CTRL form the active copy (``o_active``) that evt_mgr takes into a
slot's snapshot at each opening. data_org copies the freeze and clear bits of
the slot's snapshot into the match end, so every bank scans or skips each event
by the settings of the event itself.

A clear written while the run bit is clear starts cfg's sweep sequence:

- wait until no slot is busy, no count read is in flight and bank 0 shows
  neither ``o_copy_hold`` nor ``o_sweep_busy``, so the sweep never meets a
  read, and a scan it meets is dropped or stopped, which leaves the same zero
  counts;
- pulse ``o_count_sweep`` to every bank from a register;
- wait for bank 0's ``o_sweep_busy`` to rise and fall again.

From the write until the end of the sequence, ``o_run`` is held low while the
run bit itself reads back as written. ``o_run`` is a register of its own, so a
run bit written meanwhile reaches evt_mgr in the cycle the sequence ends. The
banks run their sweeps in lockstep, so bank 0 stands for all of them.

A write to USAGE_ADDR sends ``o_count_read`` with the pattern address from a
register. eam_top registers the request once more into the bank of the
address, ORs the banks' answers and registers the result towards cfg. A bank
answers within ``PATTERNS_PER_BANK / 8 + 8`` cycles of its request, which
covers a whole scan or sweep ahead of the read. With the register of cfg's
request, the top's two registers and cfg's data register, USAGE_DATA is ready
at most 140 cycles after the write takes effect. An address beyond the build
is answered in cfg with zero, and so is every read written while the sweep
sequence runs, because zero is the count after the sweep and a bank read could
still see the counts before it.

The not-scanned counter is event counter 21 in ``eam_cfg_counters``. It counts
bank 0's ``o_not_scanned`` (cfg's ``i_scan_frozen``), frozen and skipped
events alike, through the same input register as the other strobes, so the counter clear drops an increment of its own cycle.

Event counter 2 counts refused IDs, and several layers can refuse different
IDs in one cycle, so it takes a count instead of a strobe bit. The header rules
mark each refusal whose ID is not the last refused ID as the earlier layers of
the cycle left it, and evt_mgr registers the number of marks (0 to 6,
``o_refused_count``). cfg passes it to ``eam_cfg_counters``, which registers it
with the strobes and adds it to the counter, saturating at the top. The strobe
bit of index 2 counts nothing.

Memories
--------

.. list-table::
   :header-rows: 1

   * - memory
     - unit
     - size per instance
     - ports per cycle
     - instances
   * - module map
     - ssid_map
     - 4,096 x 48 bits
     - 1 read, loader write when stopped
     - 6
   * - head table
     - data_org
     - 8 slots x 256 rows x 4 x 11 bits
     - 1 write (input); 1 read on copy A (input), 1 read each on copies B and C (comb)
     - 6 x 3 copies
   * - stub store
     - data_org
     - 8 slots x 128 x 34 bits
     - 1 write (input), 1 read (lane)
     - 6 x one copy per lane
   * - broadcast FIFO
     - data_org
     - 512 x 14 bits
     - 1 write, 1 read
     - 6
   * - pattern copy
     - comb
     - 16,384 x 73 bits
     - 1 read each
     - 2
   * - road buffer
     - comb
     - 512 x 33 bits (32 roads x 16 positions)
     - 1 write (walker), 1 read (issue)
     - 6 per lane
   * - combination window
     - comb
     - 32 x 229 bits (one group per row)
     - 1 write (lane), 1 read (merge)
     - ``LANES`` per lane
   * - record buffer
     - out
     - 256 x 128 bits
     - 1 write, 1 read
     - 1
   * - usage counts
     - am_bank
     - 128 x 128 bits (8 counts of 16 bits per row)
     - 1 read (scan or readback), 1 write (scan or sweep)
     - 16 (large), 2 (small)

Arrays of up to 4,096 bits stay in flops. Patterns, match latches and flags in
the banks are flops by nature, because every word is compared in every cycle.
The valid bits and slot copies of comb's combination windows stay in flops,
because the merge decides on the current row of every lane and the abort
clears entries by slot. The end queue (8 x 29 bits) is in flops as well.

Signals between units
---------------------

Every signal between units leaves a register in the unit that drives it, so a
path between units is a register, a wire and the first stage of the receiver.
The units of the large build are spread over a few square millimetres, and a
path through the logic of two units cannot be fixed after placement. Logic
behind the last register of the driver, such as a FIFO read mux or an OR of
several registers, breaks the rule. Where several units feed one input, each
reaches the receiver on its own port and the receiver merges them in its first
stage. cfg takes the table read data of ssid_map, comb and fit_const this way,
and the counter strobes of every unit.

The exceptions are:

- The ready of a valid-ready pair (comb's road ready to road_enc, out's track
  ready to dup). The ready answers the valid of the same cycle, and a
  registered ready would need a skid buffer in the receiver.
- The read data of a RAM wrapper. The macro's output stands in for the
  register, and a register behind it would cost a cycle of read latency.

RAM wrappers
------------

Every RAM sits behind one of two wrappers, which map larger arrays to the kit's
macros: ``eam_ram_1p`` (one port, one-port macros) and ``eam_ram_1r1w`` (one
read and one write port, register-file macros). A wrapper tiles its array from
the macro shape of least area, in rows of tiles for depth and columns for
width. Both return the old word when a read meets a write of the same word in
one cycle. The kit does not say what its register files read in that case, so
the one-read one-write wrapper never lets a macro see it. It holds each write
in flops for one cycle before it reaches the macros, and a read of the held word
takes the data from those flops. The pin models that the wrapper test uses read
unknown data on such a collision, so a wrapper that let one through would fail.

.. list-table::
   :header-rows: 1

   * - parameter
     - wrapper
     - default
     - meaning
   * - ``DEPTH``, ``WIDTH``
     - both
     -
     - words and bits
   * - ``LATENCY``
     - one port
     - 1
     - cycles from a request to its read data. With 2 the request is registered
       in the wrapper before it reaches the macros.
   * - ``GROUP_ROWS``
     - both
     - 0
     - tile rows served by one copy of the held write (one read, one write) or
       of the registered request (one port, ``LATENCY`` 2), 0 for a single copy

A register that drives the pins of many macros is slow, because placement has
to buffer a long net to every macro. The wrappers therefore keep the held write,
or the registered request, in one copy per group of ``GROUP_ROWS`` tile rows.
A copy loads only the writes or requests to its own rows. The copies hold
different values, so synthesis keeps them apart, and the project needs no keep
attribute. Copies in different instances that are written together, such as the
three head-table copies, are equal, and synthesis joins them. Such a register
then drives one group in each instance.

The tiles of one row share their address, and synthesis would join copies made
per column. A row of many columns (comb's queue banks and dup's FIFO) therefore
keeps one address register for the row.

The read address of the one-read one-write wrapper and the request of the
one-port wrapper at ``LATENCY`` 1 go to the macro pins straight from the user's
logic, because a register there would cost a cycle of read latency. comb's
pattern copies register their requests (``LATENCY`` 2), and the count stage
takes the pattern words a cycle later. This moves comb's count pipeline and its
pattern readback by one cycle. The output latency and every top-level figure
stay the same.

ssid_map registers the loader's writes and readback requests where they enter
the unit, ahead of the lanes' choice of who uses the map port. Only a stub
lookup reaches the map macros straight from an input port, so the token latency
stays the same, while a loader write or a readback takes one cycle more. Taken
from the ports, the loader's requests drove the macros' enables through that
choice, and the hold buffers that the fast corner needed on those paths cost
the setup at the slow corner after layout.

.. list-table::
   :header-rows: 1

   * - memory
     - tiles
     - setting
     - macros per address register
   * - pattern copy (comb)
     - 8 x 2 of 2048 x 39
     - ``LATENCY`` 2, ``GROUP_ROWS`` 2
     - 4
   * - head table (data_org)
     - 16 x 1 of 128 x 64
     - ``GROUP_ROWS`` 1
     - 3, one in each copy
   * - stub store (data_org)
     - 8 x 1 of 128 x 64
     - ``GROUP_ROWS`` 1
     - 4, one in each lane's copy
   * - broadcast FIFO (data_org)
     - 4 x 1 of 128 x 64
     - default
     - 4
   * - module map (ssid_map)
     - 2 x 2 of 2048 x 39
     - default
     - none, the request is not registered
   * - queue bank (comb)
     - 1 x 6 of 64 x 64
     - default
     - 6
   * - road buffer (comb)
     - 1 x 1 of 128 x 64
     - default
     - 1
   * - combination window (comb)
     - 1 x 5 of 32 x 46
     - default
     - 5
   * - record buffer (out)
     - 2 x 2 of 128 x 64
     - default
     - 4
   * - FIFO (dup)
     - 1 x 15 of 32 x 46
     - default
     - 15
   * - usage counts (am_bank)
     - 1 x 2 of 128 x 64
     - default
     - 2

The bank's count RAM is 4,096 bits at 256 patterns and 1,024 bits at 64, so the
bank's layouts at those sizes keep it in flops.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - stage
     - work per event at every cap
     - rate
     - occupancy (cycles)
     - done after opening
   * - input
     - 131 beats per layer
     - 1 beat per layer per cycle
     - 131
     - about 131 (input close)
   * - match
     - concurrent with input
     - 1 superstrip per layer per cycle
     -
     - close + 6
   * - road_enc
     - 256 roads
     - 2 per cycle
     - about 138
     - close + 145
   * - comb
     - 256 roads, 512 combinations
     - 2 roads counted, 1 combination per lane and 1 group of ``LANES`` merged per cycle
     - at least 129 at the merge
     - road_enc's end + about 86 (heavy roads last)
   * - fit
     - 512 combinations
     - 4 per cycle
     - 128
     - close + 181
   * - dup
     - 512 tracks
     - 4 per cycle
     - 128
     - close + 186
   * - out
     - 64 records and a trailer
     - 1 beat per cycle
     - 129
     - trailer at opening + 576

An event at every cap is ready for output about 317 cycles after its opening
and leaves at 576, so a late close or a slow stage has about 130 cycles of
slack. comb's merge sends a group of ``LANES`` combinations per cycle from
whichever lanes hold them, so an event of 239 single-combination roads and 17
roads of 16 needs 128 groups and a marker at the merge, and 128 cycles at the
count stage. The lanes keep up only if each issues close to one combination in
every cycle, so the deal matches the roads of each cycle to the lanes by size
and every lane fetches the stubs of its next roads while it issues.

The worst road order puts the heavy roads last. With 239 single roads and then
17 roads of 16, the heavy roads reach comb in road_enc's last cycles, and their
272 combinations need about 80 cycles more on four lanes. comb then ends about
85 cycles after road_enc's end, near close + 225. An event closed by the input
deadline would then end in comb near opening + 480, and its records would end
past the trailer time with 64 kept tracks. The encoder and comb deadlines cut
that case (see Stage deadlines and flush, and ``interface.rst``).

Paths to watch at 360 MHz: the 18 x 18 multiply, the bank broadcast fan-out,
the encoder's compare levels and dup's four-track resolution. Each has its own
pipeline stage.
