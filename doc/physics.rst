Physics performance
===================

We measure track finding and fitting on a toy geometry in two ways. A NumPy
model of the block's data rules (``dv/physics/``) runs a large study, and the
first events of that study run through the RTL of the large build in the
simulator. The model follows the superstrip, matching, combination, fit and
duplicate-removal rules of the interface specification bit for bit, so the two
must give the same records. The study has a prompt sample, whose tracks come
from the beam line, and a displaced sample for five-parameter sets. The prompt
sample also runs with the fine filter on.
``make physics`` runs every sample in both ways on fixed seeds and fails when a
target is missed on any, or when a figure cannot be computed.

Toy detector
------------

Six barrel layers are tiled without overlap by modules of 1,024 phi strips and
32 z strips, so a track leaves exactly one stub per layer. The field is 3.8 T.
Tracks come from the beam line (d0 = 0) with q/pT uniform in ±1/3 c/GeV, phi0
uniform over a sector of 2π/96 starting at 1.0 rad, η uniform in 0 to 0.4 and
z0 Gaussian with σ = 5 cm, cut at ±15 cm. The bend is the track angle over the
sensor gap, in half strips, and is not used by the rules.

.. list-table::
   :header-rows: 1

   * - layer
     - radius (cm)
     - modules around
     - z strip (mm)
     - superstrip (strips × z strips)
     - pattern code
     - map entries
     - superstrips
   * - 0
     - 23.0
     - 16
     - 1.5
     - 128 × 8
     - 0
     - 10
     - 160
   * - 1
     - 35.7
     - 24
     - 1.5
     - 128 × 8
     - 0
     - 22
     - 308
   * - 2
     - 50.8
     - 32
     - 1.5
     - 128 × 16
     - 0
     - 24
     - 288
   * - 3
     - 68.6
     - 44
     - 3.0
     - 128 × 32
     - 1
     - 21
     - 140
   * - 4
     - 88.3
     - 56
     - 3.0
     - 128 × 32
     - 1
     - 40
     - 240
   * - 5
     - 108.0
     - 68
     - 3.0
     - 128 × 32
     - 2
     - 54
     - 387

Module IDs are the phi index around the ring times 32 plus the z index along
the layer. Every module that a sector track can reach gets a map entry whose
window (``phi_low`` to ``phi_high``) is the reachable strip range plus four
strips, with ``phi_pos`` counted from the first module of the window and
``z_pos`` equal to the z index. Superstrips are numbered module by module, so
the fit coordinates grow linearly with phi and z across the sector.

Noise stubs are spread uniformly over the window of each layer, 40 per layer
and event. Track and noise stubs reach a layer in random order.

Bank and constants
------------------

The bank is trained on 2,000,000 tracks. Each track's six superstrips, with
the low bits dropped that the pattern code ignores, form a key, and the 16,384
most frequent keys become patterns in order of frequency. They cover 77.4% of
the training tracks. Inner layers use exact superstrips and fine z to keep the
noise occupancy down, while the outer layers take don't-care codes 1 and 2
(256 and 512 strips), where the bank gains most of its coverage.

The fit constants come from 400,000 further tracks. For each of the seven sets
we take the coordinates that the set uses, find their principal components,
and express the four parameters through the four largest components. The
remaining components (eight for set 0, six for the others) divided by their
standard deviation are the chi-square terms. Rows that a set does not use are
zero.

.. list-table::
   :header-rows: 1

   * - row
     - quantity
     - output LSB
   * - 0
     - q/pT
     - 2\ :sup:`-16` c/GeV
   * - 1
     - phi0 − 1.0 rad
     - 2\ :sup:`-17` rad
   * - 2
     - cot θ
     - 2\ :sup:`-13`
   * - 3
     - z0
     - 2\ :sup:`-7` cm
   * - 4 to 11
     - chi-square terms
     - 1/8 standard deviation

The chi-square is therefore counted in units of 1/64, and the cut is 1,536
(χ² = 24). The largest coefficient is about 26, inside the ±32 range of the
18-bit field.

Plain rounding of the coefficients to 12 fraction bits is not good enough.
A phi coordinate is several thousand strips, so half a coefficient LSB is
worth up to an output LSB on its own. Each row is rounded by trying every
floor and ceiling choice of its coefficients and keeping the one with the
least error over the covariance of the training coordinates, and the mean of
the remaining error is folded into the offset.

Fine filter constants
---------------------

The filter constants come from the same 400,000 tracks as the fit constants,
in the block's integer coordinates. For each set we try every pair of the
set's layers as seeds. For each pair, a least-squares line predicts every phi
coordinate of the set's layers from the two seed phi coordinates, and every z
coordinate from the two seed z coordinates, and we keep the pair whose
residuals have the least summed variance. Alpha and beta are rounded to 12
fraction bits by trying the floor and ceiling of each, as for the fit rows,
and the mean of the remaining error is folded into gamma. A seed layer
predicts itself with alpha 1, beta 0 and gamma 0, so its residual is zero and
so is its window. The layer that a set leaves out has zero constants, because
it is never checked.

Each window is five times the RMS of the block's integer residual over the
training tracks, rounded up. A prompt track crosses the layers close to a
straight line in phi and in z against the radius, so the residuals are about
half a strip and come from the digitization of the three stubs.

.. list-table::
   :header-rows: 1

   * - set
     - seed layers
     - phi windows, layers 0 to 5 (strips)
     - z windows, layers 0 to 5 (z strips)
   * - 0
     - 1, 5
     - 3, 0, 3, 4, 4, 0
     - 3, 0, 3, 2, 3, 0
   * - 1
     - 2, 5
     - −, 3, 0, 3, 3, 0
     - −, 3, 0, 2, 3, 0
   * - 2
     - 2, 5
     - 3, −, 0, 3, 3, 0
     - 4, −, 0, 2, 3, 0
   * - 3
     - 1, 5
     - 3, 0, −, 4, 4, 0
     - 3, 0, −, 2, 3, 0
   * - 4
     - 1, 5
     - 3, 0, 3, −, 4, 0
     - 3, 0, 3, −, 3, 0
   * - 5
     - 1, 5
     - 3, 0, 3, 4, −, 0
     - 3, 0, 3, 2, −, 0
   * - 6
     - 1, 4
     - 3, 0, 3, 3, 0, −
     - 3, 0, 3, 3, 0, −

The filter is enabled for the seven prompt sets. The displaced sample's
five-parameter sets are loaded with the filter disabled. A displaced track's
phi at a layer carries a term in d0/r, which a line through two stubs does not
follow, so on the displaced training tracks the same rule gives phi windows of
9 to 28 strips against 3 or 4 for prompt tracks. The displaced sample was not
run with the filter.

Results on the NumPy model
--------------------------

The acceptance run has 3,000 events of four tracks, with 40 noise stubs per
layer, one random layer per event lost on its link, 5/6 majority, duplicate
threshold 3 and a combination cap of 512. The lost layer sends its stubs with a
wrong CRC, so it is invalid for the event and its stored stubs are not used. A track
counts as found when a track that leaves the block shares at least four stubs
with it. Parameters are compared with a float64 evaluation of the same fit
with the constants before quantization.

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - measured
   * - covered tracks found
     - at least 95%
     - 97.69% (8,964 of 9,176)
   * - fitted parameters within 1 LSB
     - at least 99.9%
     - 100% of 2,823,616 (largest 0.685 LSB)
   * - fitted parameters more than 2 LSB off
     - none
     - none
   * - all tracks found
     - 
     - 81.1% (9,734 of 12,000)
   * - covered tracks found with all six layers valid
     - 
     - 91.1% (835 of 917, 300 events)

An event carries 74 roads and 235 combinations on average, and 787 of the
3,000 events reach a cap. The 212 misses are printed. Of these, 155 lost their
true combination to the cap of 16 combinations per road and 57 to the event's
combination cap, while none was lost to the chi-square cut or to duplicate
removal. The resolutions of the found tracks are 5.6 × 10\ :sup:`-4` c/GeV in
q/pT, 0.15 mrad in phi0, 1.2 × 10\ :sup:`-3` in cot θ and 0.58 mm in z0,
from strip digitization alone.

With all six layers valid at 5/6, any five layers may match, so the noise
gives 232 roads and 510 combinations per event and every event reaches the
combination cap. This run has no target. It exercises the left-out
combinations, and it shows that a sector with this noise should run at 6/6
while all its layers are valid.

The acceptance run is repeated on the same events with ``FILTER_CTRL`` bit 0
set. Only the first two rows have targets. A fake track is a track that
leaves the block and shares fewer than four stubs with every true track.

.. list-table::
   :header-rows: 1

   * - figure (``make physics``)
     - target
     - filter on
     - filter off
   * - covered tracks found
     - at least 95%
     - 97.69% (8,964 of 9,176)
     - 97.69% (8,964 of 9,176)
   * - fitted parameters within 1 LSB
     - at least 99.9%, none more than 2 LSB off
     - 100% of 2,823,616 (largest 0.685 LSB)
     - 100% of 2,823,616 (largest 0.685 LSB)
   * - fake tracks per event
     - 
     - 0
     - 0
   * - passing tracks into duplicate removal per event
     - 
     - 6.14
     - 6.14
   * - vetoed combinations per event
     - 
     - 229.0
     - 0

The filter vetoes 229 of the 235 combinations of an event, but every vetoed
combination is also above the chi-square cut. The passing tracks, the kept
tracks and the 212 misses are therefore the same with the filter on and off.
At this noise the chi-square cut alone leaves no fake track, so the filter
gains nothing here. In the six-layer run, which has left-out combinations, the
filter vetoes 491 of the 510 combinations of an event, again none within the
chi-square cut, and the tracks found do not change.

Displaced sample
----------------

The displaced sample takes its tracks as above, with a transverse impact
parameter d0 drawn uniformly from -2 mm to +2 mm. The point of closest
approach lies at d0 (-sin phi0, cos phi0), so a positive d0 is on the left of
the direction of flight. Module map, noise and block settings are those of the
prompt study. The sample has its own seeds.

We chose ±2 mm for two reasons:

* The four-parameter fit loses displaced tracks to the chi-square cut from
  about 0.2 mm on and keeps none beyond 1 mm, so most of the sample needs the
  fifth parameter (see the table below).
* At 2 mm the shift d0/r is about 20 strips on every layer, a sixth of a
  128-strip superstrip, so a bank of the same size still covers a share of the
  tracks close to the prompt one. Tracks near the sector edge can leave the
  module map's window, which puts 13 of the 12,000 tracks of the study outside
  the acceptance.

The sample has a bank of its own, trained on 2,000,000 displaced tracks in the
same way as the prompt bank. It holds displaced patterns only, 16,384 of
91,617 distinct keys, which cover 76.2% of the training tracks.

The five-parameter constants come from 400,000 further displaced tracks. For
each set we take the principal components of its coordinates as before,
express the five parameters through the five largest, and scale each remaining
component to 1/8 of its standard deviation. That leaves seven chi-square
components for set 0 and five for the sets with a missing layer, whose rows
10 and 11 are zero. All seven sets are loaded with kind 1.

.. list-table::
   :header-rows: 1

   * - row
     - quantity
     - output LSB
   * - 0
     - q/pT
     - 2\ :sup:`-15` c/GeV
   * - 1
     - phi0 − 1.0 rad
     - 2\ :sup:`-15` rad
   * - 2
     - cot θ
     - 2\ :sup:`-13`
   * - 3
     - z0
     - 2\ :sup:`-7` cm
   * - 4
     - d0
     - 2\ :sup:`-10` cm
   * - 5 to 11
     - chi-square terms
     - 1/8 standard deviation

With d0 free, q/pT and phi0 are correlated with it and less well measured, so
their coefficients grow. At the prompt LSBs, and with d0 at 2\ :sup:`-12` cm,
the largest coefficients of these three rows were two to four times the ±32 of
the coefficient field. The coarser LSBs above bring the largest coefficient to
28.6 and still give at least seven LSBs per standard deviation of resolution,
as in the prompt sets. The five-parameter cut (``CHI2_CUT_5P``) is 1,536, the
same χ² = 24 as the prompt cut, because both count the components in eighths
of a standard deviation.

The displaced study runs the same 3,000 events with two kinds of constants: the
five-parameter sets, which carry the targets, and the prompt four-parameter
sets for comparison. Bank, events and settings are the same in both runs.

.. list-table::
   :header-rows: 1

   * - figure (``make physics``)
     - target
     - five-parameter sets
     - four-parameter sets
   * - covered tracks found
     - at least 95%
     - 97.95% (8,956 of 9,143)
     - 19.68% (1,799 of 9,143)
   * - fitted parameters within 1 LSB
     - at least 99.9%
     - 100% of 3,461,275 (largest 0.758 LSB)
     - 100% of 2,769,020 (largest 0.685 LSB)
   * - fitted parameters more than 2 LSB off
     - none
     - none
     - none
   * - all tracks found
     - 
     - 80.2% (9,619 of 11,987)
     - 16.2% (1,938 of 11,987)

Only the five-parameter column has targets. An event carries 72 roads and 231
combinations on average, and 771 of the 3,000 events reach a cap. The 187
misses of the five-parameter sets are printed. Of these, 118 lost their true
combination to the cap of 16 combinations per road, 68 to the event's
combination cap and one to the event's road cap of 256 roads. None was lost to
the chi-square cut or to duplicate removal. Of the 7,344 misses with
four-parameter sets, 7,153 fail the chi-square cut.

.. list-table::
   :header-rows: 1

   * - \|d0\| (mm)
     - covered found, five-parameter sets
     - covered found, four-parameter sets
   * - 0 to 0.05
     - 97.8%
     - 97.8%
   * - 0.05 to 0.1
     - 97.7%
     - 97.7%
   * - 0.1 to 0.2
     - 97.8%
     - 97.3%
   * - 0.2 to 0.5
     - 98.6%
     - 58.1%
   * - 0.5 to 1
     - 97.7%
     - 5.2%
   * - 1 to 2
     - 97.9%
     - 0.0%

The resolutions of the tracks found with five-parameter sets are 9.0 ×
10\ :sup:`-4` c/GeV in q/pT, 0.45 mrad in phi0, 1.2 × 10\ :sup:`-3` in cot θ,
0.59 mm in z0 and 0.10 mm in d0. Freeing d0 costs a factor of 1.6 in q/pT and
3 in phi0 against the prompt fit.

Run on the RTL
--------------

The tracker writes the inputs of the top-level test ``top_physics`` into
``build/physics/cases/`` as text, one beat or write a line:

* ``loader.hex`` holds the module maps, the hot-strip masks (all clear), the
  fit constants and all 16,384 patterns of the bank, which fill the 16 banks
  of 1,024. These are 16,987 loader beats.
* ``registers.txt`` sets the majority to 5, the chi-square cut to 1,536 and the
  duplicate threshold to 3. The other registers keep their reset values.
* ``events.txt`` holds the first 500 events of the study as layer beats (``PHYSICS_EVENTS``)
  (header, stubs, count and CRC-32). The lost layer's CRC has bit 0 inverted.
* ``expected.txt`` holds the track beats that the NumPy model gives for these
  events, and ``state.pkl`` what the measurement needs.

The test resets the block, loads the tables through the loader stream, writes
the registers and sets run. It then starts an event every 144 cycles, with
each layer's beats back to back from the event's start. The testbench's
reference model checks every stage as in the other top-level tests, and the
test writes each track beat taken to ``track_beats.txt`` and compares the beats
with ``expected.txt``.

For the displaced sample the tracker writes the same files into
``build/physics/cases_displaced/``, with the displaced bank and the
five-parameter constants. The group-3 beat of row 0 of every set carries kind 1
in bit 36, and ``registers.txt`` also sets ``CHI2_CUT_5P`` (0x060) to 1,536.
For the filtered prompt run the tracker writes ``build/physics/cases_filtered/``
with the prompt bank and constants. Its loader file also holds the 91 filter
beats (target 4, entries 0 to 12 of the seven sets) after the fit constants,
and ``registers.txt`` also sets ``FILTER_CTRL`` (0x064) to 1. ``make physics``
runs the test on the three folders, one after the other, as ``top_physics``,
``top_physics_displaced`` and ``top_physics_filtered`` in
``build/physics/tests.list``. At the end of every run the test reads event
counter 22 and writes it to ``event_counters.txt`` in the run folder.

``dv/physics/measure.py`` splits the beats into events at the trailers. A
record carries its road ID and combination index, but not its stubs, so we take
the stubs from the model's combination of that road and index and check that
the constant set, the parameters and the chi-square agree. A covered track is
found when a record shares at least four stubs with it. Each parameter of a
record is compared with the float64 evaluation of the fit before quantization
on the same coordinates, as in the study. A record that names a combination
the model does not grant counts as all its parameters more than 2 LSB off. Only
kept tracks leave the block, so on the RTL the fit agreement covers the
parameters of the records, while the study covers every fitted combination.

A five-parameter record is told apart by bit 63 of its first beat. It carries
five parameters, but of the constant set only whether it is not 0, so for
these records we compare that bit in place of the set. For the displaced
sample the measurement also runs the model with the four-parameter sets on the
same events and gives the share found beside the RTL's figures. The RTL does
not run the four-parameter sets on this sample. For the filtered run it runs
the model with the filter off in the same way, and it compares event counter
22 with the combinations that the model vetoes.

Results on the RTL
------------------

The sample is the first 500 events of the acceptance run, with 2,000 tracks in
acceptance, of which 1,542 are covered by the bank. The run takes about 90,000
cycles, 17,000 of them for the loader. In the last run of ``make physics`` on a
shared machine, on the RTL with the banks' clock gates, the tracker took 8.6
minutes and the target 16 minutes in all, so it stays outside CI. Its found fractions,
largest parameter differences and veto count were the same as in the run before
the gates.

.. list-table::
   :header-rows: 1

   * - figure (``make physics``)
     - target
     - RTL
     - NumPy model, same events
   * - covered tracks found
     - at least 95%
     - 97.92% (1,510 of 1,542)
     - 97.92% (1,510 of 1,542)
   * - fitted parameters within 1 LSB
     - at least 99.9%
     - 100% of 6,524 (largest 0.555 LSB)
     - 100% of 6,524 (largest 0.555 LSB)
   * - fitted parameters more than 2 LSB off
     - none
     - none
     - none
   * - records equal to the model's
     - all
     - 1,631 of 1,631, and all 500 trailers
     - 
   * - all tracks found
     - 
     - 81.55% (1,631 of 2,000)
     - 81.55% (1,631 of 2,000)

Against the float64 evaluation with the loaded constants, no parameter is more
than 0.500 LSB off, which is the rounding of the output alone. All 32 misses
are also misses of the model, and ``make physics`` prints each with its cause.
Every one is a road that reached its cap of 16 combinations or was cut by the
event's cap of 512 combinations (for example event 26, track 1, road 12041,
cut by the event's cap, and event 91, track 3, road 5405, at its own cap).

The RTL and the model have not disagreed on any record or trailer.

The displaced run takes the first 500 events of the displaced study, with
1,998 tracks in acceptance, of which 1,503 are covered by the displaced bank.
Every record is a five-parameter record.

.. list-table::
   :header-rows: 1

   * - figure (``make physics``)
     - target
     - RTL, five-parameter sets
     - NumPy model, five-parameter sets
     - NumPy model, four-parameter sets
   * - covered tracks found
     - at least 95%
     - 98.34% (1,478 of 1,503)
     - 98.34% (1,478 of 1,503)
     - 19.23% (289 of 1,503)
   * - fitted parameters within 1 LSB
     - at least 99.9%
     - 100% of 7,940 (largest 0.548 LSB)
     - 100% of 7,940 (largest 0.548 LSB)
     - 
   * - fitted parameters more than 2 LSB off
     - none
     - none
     - none
     - 
   * - records equal to the model's
     - all
     - 1,588 of 1,588, and all 500 trailers
     - 
     - 
   * - all tracks found
     - 
     - 79.48% (1,588 of 1,998)
     - 79.48% (1,588 of 1,998)
     - 

Against the loaded constants no parameter is more than 0.500 LSB off here
either. The 25 misses are misses of the model too. 15 lost their road's
combinations to its cap of 16 and 10 to the event's cap of 512.

The filtered run takes the same 500 events as the prompt run, with the
filter constants loaded and ``FILTER_CTRL`` set.

.. list-table::
   :header-rows: 1

   * - figure (``make physics``)
     - target
     - RTL, filter on
     - NumPy model, filter on
     - NumPy model, filter off
   * - covered tracks found
     - at least 95%
     - 97.92% (1,510 of 1,542)
     - 97.92% (1,510 of 1,542)
     - 97.92% (1,510 of 1,542)
   * - fitted parameters within 1 LSB
     - at least 99.9%
     - 100% of 6,524 (largest 0.555 LSB)
     - 100% of 6,524 (largest 0.555 LSB)
     - 
   * - fitted parameters more than 2 LSB off
     - none
     - none
     - none
     - 
   * - records equal to the model's
     - all
     - 1,631 of 1,631, and all 500 trailers
     - 
     - 
   * - vetoed combinations per event
     - 
     - 224.4 (event counter 22, 112,205)
     - 224.4 (112,205)
     - 0
   * - fake tracks per event
     - 
     - 0
     - 0
     - 0
   * - passing tracks into duplicate removal per event
     - 
     - 
     - 6.18
     - 6.18

The block's veto counter equals the number of combinations that the model
vetoes, and its records are those of the unfiltered run. The 32 misses are
those of the prompt run. Every event has one layer dropped, so neither the
acceptance run nor the RTL runs contain left-out combinations or a seed layer
that the combination does not use. The RTL does not run the six-layer sample.

Smoke test
----------

``top_physics_smoke`` in ``dv/tests.list`` runs the first 8 events on the small
build, with the first 2,048 patterns of the bank and its combination cap of
256, and compares the track beats with those of the NumPy model. Its inputs in
``dv/tests/cases/physics_smoke/`` are generated by ``python3
dv/physics/tracker.py --cases-only --smoke dv/tests/cases/physics_smoke`` and
must be written again whenever the tracker or its seeds change.
