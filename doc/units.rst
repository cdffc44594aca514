Unit interfaces
===============

The units meet through the signals that ``rtl/jh_top.sv`` wires and the
types in ``rtl/jh_pkg.sv``. This note gives the rules those types do not
carry: when a signal may be asserted, what a number means and which fixed
latencies a unit may count on. Names follow ``source_destination_meaning``,
and ``all`` marks a broadcast.

Contexts
--------

A context number is ``{lane, pipe, slot}`` (2, 1 and 3 bits), so pipe
``p = ctx[5:3]`` and slot ``ctx[2:0]``. Lane ``ctx[5:4]`` holds pipes
``2 x lane`` and ``2 x lane + 1``. Per-pipe arrays are indexed by ``p``.

``plan_all_arm_valid`` with ``plan_all_arm`` arms one context, at most one
per cycle. Every unit keeps its own copy of what it needs from the arm
command. ``plan_all_release_valid`` with ``plan_all_release_ctx`` releases
a context at its drain time, and the context is free from that cycle. A
context is never armed again before its release, the arm comes two cycles
after the arm stage takes the entry and so at least two cycles after the
release, and its aperture opens at least ``ARM_MIN_LEAD / 2 - 4`` ticks
after the arm cycle. Arms come in the arm stage's order, which is not plan
order when rates are mixed. Every unit must have
finished a context, with nothing of it in flight, by its release. The
drain time guarantees that when every latency budget in "Plan to report"
is met, and each unit's checker asserts it.

Timebase
--------

``plan_all_tick`` is the free timebase, the tick of ``s0`` of the ADC pair
at the top's port in the same cycle. It advances by two every cycle.
The plan shows host time on ``plan_host_status.time_now``: ``plan_all_tick``
plus the time offset of its configuration copy, both of the same cycle.

Resets
------

Each unit takes the system reset, the datapath reset (``dp_rst_n``) or
both, and both leave synchronizers in the top on a clock edge. The
``DATAPATH_RESET`` bit enters the datapath synchronizer as a synchronous
request, so ``dp_rst_n`` falls on the edge one cycle after the bit is set
and rises two edges after it clears. The top also forms ``dp_hold``, the
bit or the inverse of a copy of ``dp_rst_n`` from its own flop, which is
high from the cycle after the ``CTRL`` write until ``dp_rst_n`` rises.

Clear arcs are not timed, so we never let a flop on the system reset
depend on when a datapath flop is cleared. Every valid that such a flop
captures from the datapath side is gated with ``dp_hold``, and the fields
beside it are read only under the gated valid. The units concerned are:

* the plan's arm stage and walk, which take ``dp_hold`` as data;
* the generator's stop, adder and bit-error checker;
* the soft-bit writer's word from the lanes and its search outcomes;
* the front's gain word and its status fields for the host;
* the report unit's outcome and measurement valids.

Front to channelizer
--------------------

``front_chan_pair`` carries two samples and the tick of ``s0`` when it
entered the block, 6 cycles after it entered. ``front_chan_valid`` is high
every cycle from 70 cycles after the datapath reset is released, once the
gain history behind the compensation is known. The samples are the ADC samples times
``10^((GAIN_REF - g) / 320)``, where ``g`` is the gain word in force at the
amplifier for that sample. This places the ADC's 12 bits in the low part of
the 18-bit word, with 6 bits of headroom for the compensation.

Channelizer to select
---------------------

Every 8 cycles the channelizer delivers one bin frame of 32 bins, four bins
per cycle in order 0 to 3, 4 to 7 and so on, with ``chan_select_valid``
high. Each sample carries its bin and the frame number, which is
``tick[47:4]`` of the newest input sample that entered the frame's
filtering. Bins have unity passband gain and the usual FFT ordering. The
prototype is linear phase with 512 taps, so a bin sample of frame ``f``
stands for the input around tick ``16 f + 15 - 255.5``. The
odd-stack phase correction is applied, so a tone at a fixed frequency keeps
a continuous phase from frame to frame in its bin. After a reset, or any
gap in ``front_chan_valid``, no frame is delivered until 512 consecutive
samples have entered. The first bins of frame ``f`` leave 32 cycles after
the pair that carries tick ``16 f + 14``.

Test burst adder
----------------

The bin frame reaches select through the test burst generator's adder,
which adds the generator's sample into one bin with saturation and passes
every other sample, the bin and frame tags and ``chan_select_valid``
unchanged and without delay. Select sees the channelizer's timing exactly.

Configuration
-------------

The ``host_*_cfg`` input of the front, search, loops and plan, and the
``GAIN_REF`` input of acquisition, come from the host's operational copies.
A copy changes only on a host write or a refresh visit that found it
different, so a unit sees no change of configuration that the host did not
make.

Select outputs
--------------

``select_all_valid[p]`` and ``select_all_sample[p]`` carry at most one
sample per cycle for pipe ``p``. A context produces two samples per symbol,
numbered from 0 at its aperture open. Sample ``n`` is the matched-filter
output (root raised cosine, roll-off 0.2, unity DC gain) taken at tick
``open + n x 125 D / 6`` of the input, so a burst whose preamble symbol 0
is centred on that tick has ``n`` as an on-time sample. Each rail is a
signed 16-bit number in bin units, the filter's sum rounded half up and
saturated at -32,768 and 32,767. The NCO removes the planned offset before
filtering. The feed runs until ``SEL_FLUSH``
samples past the first sample at or after ``close``, and the final sample
is flagged ``last``. The flush gives the loops the interpolator and Gardner
samples after the last symbol of a burst that arrives at the late edge. The output of sample ``n``
leaves select within 2,600 cycles of the tick it stands for, at every rate.

A context starts ``H`` = 160, 68, 24 or 3 bin frames (rate codes 0 to 3)
before the frame of its open tick, but no earlier than 2 frames before the
frame of its arm cycle. A lead cut short by a late arm is rounded down to a
multiple of ``D``. Output 0 therefore has full filter history when the
frame of the open tick is at least ``H - 2`` frames after the frame of the
arm cycle, which holds whenever the arm comes at least ``16 (H - 2) + 15``
ticks before the open. In a plan within capacity the arm comes at most
135 ticks after the arm tick ``open - A(r)``: 63 cycles of waiting in the
arm stage, the two cycles from examination to the queue (at 2 Msym/s,
where the walk examines at the arm tick), one tick of rounding to the
cycle and the two cycles of the arm pipeline. With ``A(r) = 16 H + 128``
every rate thus has its full history with 10 ticks to spare. The carrier phase of select outputs
follows the start frame.

``make test-select_lookahead`` checks this at every rate with the arm
``A(r)``, ``A(r) - 135`` and ``16 (H - 2) + 15`` ticks ahead of the open. Every output, output 0 included, matches a model
fed with 64 more frames of history to the test's tolerance of 2 LSB. In the
model the two agree exactly, while a context with a quarter of its history
would be off by over 40 LSB in its first outputs. At 16 Msym/s output 0
needs no sample before the frame of its open tick.

``select_hold_valid[p]`` and ``select_hold_sample[p]`` carry the wideband
feed of pipe ``p``, at most one sample per cycle. A wideband sample is the
last half-band output before the RRC (the NCO output at 16 Msym/s), in bin
units and after the NCO has removed the planned offset. There are 125/48
of them per symbol at every rate. They are numbered from 0 at the aperture
open, and the RRC output ``n`` lies at wideband position

``n x 125 / 96 + phi``, where ``phi = (48 x (open mod 16) + 24) / 768`` at
16 Msym/s and ``phi = (48 x (open mod 16) + 792) / (768 D)`` at the other
rates.

``phi`` lies between 0 and 1 and depends only on the rate and the open tick,
because it follows from where the bin frame grid falls against the open
tick. In 1/768 of a wideband sample, the position unit of the interpolator,
it is a whole number. Wideband sample ``m`` thus stands for tick
``open + 16 D (m - phi)``. A filter that places an output at RRC position
``x`` must use wideband position ``x x 125 / 96 + phi``. Leaving ``phi``
out shifts the timing by up to one wideband sample (0.38 symbol).

The wideband feed runs past the RRC feed. Its last sample, flagged
``last``, is ``MF_HISTORY`` samples past the wideband sample at the
position of the last RRC output, which leaves ``MF_HISTORY - 16`` samples
beyond the newest sample of that output's filter window. A context is
therefore busy ``64 D`` ticks longer than its RRC feed alone would keep
it. A wideband sample leaves select within 2,600 cycles of the tick it
stands for, like an RRC output, and the select tests measure at most 599.
``make test-select_chain``, ``test-select_full``,
``test-select_history``, ``test-select_reset`` and
``test-select_lookahead`` compare every wideband sample, its index and
its ``last`` flag with the model's half-band chain at all four rates, and
the model checks the position rule above against its own RRC outputs.

``exponent`` is the context's block-floating shift from the power tracker,
0 to 8. The start-of-burst search stores ``x >>> (8 - exponent)``
saturated to 8 bits and expands it back by ``<< (8 - exponent)``. The
tracker picks the exponent that puts the tracked RMS near 32 in that
8-bit mantissa.

``select_front_active`` is high while any context is between its open and
close ticks. The front holds its gain while it is high, except for
attack. The DC estimate ignores it.

Start-of-burst search
---------------------

The search runs on the contexts of its pipe from their first sample. A
half-symbol step is evaluated at every sample. The candidate arrival of a
step is the sample index of the on-time sample of preamble symbol 0. Steps
with arrivals from ``G`` before ``T`` to ``G`` after it are eligible, and
one further step on each side is evaluated so that a peak outside the range
is seen as such. A metric above the lower threshold opens a max search over
``search_steps`` steps; at its end the best step is accepted if it is
eligible and above the upper threshold, otherwise the search continues.
When no eligible step remains, the context is missed.

The metric of a step is ``|C|^2 / (32 E)``, where ``C`` is the cell that
the step picks among its 48 cells (each a coherent sum over the 64 on-time
samples of the candidate, as the segment sums and DFTs form it) and ``E``
is the energy of the 128 window samples. A noiseless burst on time and on
a cell gives 1. It is compared with thresholds by cross-multiplication,
never divided.

The step picks the cell with the largest magnitude estimate
``max(L, L - floor(L / 8) + floor(S / 2))``, where ``L`` and ``S`` are the
larger and the smaller of the two parts of the cell, each taken as ``v``
when ``v >= 0`` and as ``-v - 1`` when negative. A tie goes to the lowest
position, counting hypotheses from ``h = -1`` and within each the plain DFT
outputs 0 to 7 before the half-cell outputs 0 to 7. ``|C|^2`` is then the
exact power of the picked cell. Apart from a few units of rounding, the
estimate lies between 0.970 and 1.008 times ``|C|``, so where two cells are
within 0.33 dB of each other the search may pick the weaker one. The
search's own unit test follows this rule, while the reference model takes
the exact largest cell.

``sob_all_outcome_valid[p]`` with ``sob_all_outcome[p]`` reports each armed
context exactly once: detected with its ``start_index``, or missed. It
comes before the context's close tick plus 2,600 cycles. For a detection,
``sob_acq_valid[p]`` with ``sob_acq_sums[p]`` offers the acquisition sums
and stays until ``acq_sob_ready[p]``. ``freq_cell`` is the winning cell
in units of ``Rs / 128``, from -16 to 15 (hypothesis ``h`` in -1 to 1 and
DFT cell ``d`` in -8 to 7 give ``8 h + d``). ``energy`` is the sum of ``|x|^2`` over the 128
window samples.

The acquisition sums are in select output units and are derotated inside
each segment under the hypothesis nearest the winning cell, ``hn = -1`` for
cells up to -5, ``hn = +1`` for cells from 5 and ``hn = 0`` otherwise. This
is the winning hypothesis except where two hypotheses overlap, and there it
is the one with the smaller residual. With ``w(j) = exp(-j 2 pi hn j / 16)``
for preamble symbol ``j`` and ``c`` the preamble symbol:

* ``seg_on[k]`` is the sum over symbols ``8k`` to ``8k+7`` of the on-time
  sample times ``w(j)`` times the conjugate of ``c(j)``;
* ``seg_mid[k]`` is the sum over the same symbols of the mid-symbol sample
  between symbols ``j`` and ``j+1`` times ``w(j)`` times the conjugate of
  ``(c(j) - c(j+1)) / 2``, with no term for the last symbol.

This is exactly the DFT input of hypothesis ``hn``, so a burst 10% of the
symbol rate off its planned carrier reaches acquisition with at most the
residual loss of 1.3 dB instead of the 12.5 dB of plain sums. The twiddles
are 16,384 for 1.0, and each sum of eight twiddled terms is rounded to a
whole select unit before the turn by ``(1 - j) / sqrt(2)`` that takes off the
diagonal, which is rounded as well.

Hold buffer
-----------

The hold buffer keeps the last ``HOLD_DEPTH`` wideband samples of each
context, written as select delivers them whether or not the context has
been detected. When a context is detected, it presents to the loops the
samples from

``m0 = floor((start_index + 2 x PREAMBLE_LEN - HOLD_HISTORY) x 125 / 96) - MF_HISTORY``

on, from the third cycle after the outcome. The read index steps in the
cycle after a pop. ``hold_loops_ready[p][s]`` is
high while slot ``s`` has a sample to give. ``loops_hold_pop_valid[p]``
with ``loops_hold_pop_slot[p]`` takes the next sample, which appears on
``hold_loops_sample[p]`` with ``hold_loops_valid[p]`` exactly
``HOLD_READ_LATENCY`` cycles later, with its wideband index and ``last``
flag. The loops' matched filter pops slot ``s`` only in cycle ``s`` of its
8-cycle schedule, so one slot is popped at most once per 8 cycles, and the
ready bit reflects a pop within that time. A missed context and a released
context are emptied. At a release nothing of the context may be in flight
in the buffer: no pop in that cycle or the ``HOLD_READ_LATENCY`` cycles
before, no write, and no detection still being loaded.

``HOLD_DEPTH`` is 512 samples. The deepest backlog comes at 16 Msym/s, where
a context writes one sample per 8-cycle frame. We count it when all 64
contexts detect together after the longest max search and the first
search step won, which puts ``m0`` furthest behind the writer.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Item
     - Wideband samples
   * - Preamble window and max search. The winning step ``s`` needs RRC
       sample ``s + 127``, and 254 further steps follow it, so the newest
       RRC sample lies 261 samples past ``s + 120`` (261 x 125 / 96)
     - 340
   * - Matched filter history before its output 0 (``MF_HISTORY``)
     - 20
   * - Select's RRC window reaching 16 samples past an output, and ``phi``
     - 17
   * - Allowance for the search pipeline from that sample to the outcome,
       64 cycles
     - 8
   * - Acquisition queue of 64 detections at one per 2 cycles (126 cycles),
       acquisition latency (64 cycles) and the wait for the slot's pop
       cycle (8 cycles)
     - 25
   * - Backlog at the first pop
     - 410
   * - Left for the matched filter falling behind its schedule
     - 102

The matched filter reads at most one sample per slot per 8 cycles, which is
exactly the rate at which select writes a 16 Msym/s context, so the backlog
at the first pop stays for the whole burst. It only grows if the filter
waits on the buffer in front of the loop engine, and the 102 samples left
(about 39 symbols) bound that wait. At the lower rates select writes every
16, 32 or 64 cycles and the reader catches up. ``make test-hold_longest``
runs this case and measures a deepest backlog of 408 samples. The hold's
checker asserts that ``m0`` is still held when a detection takes effect and
that a pop never reads a sample that has been overwritten.

Each pipe keeps its eight slots in one array of 4,096 words of 37 bits
(``last`` and the sample) behind the RAM wrapper.

Acquisition
-----------

``acq_sob_ready`` accepts at most one set of sums every two cycles over
all pipes, round robin. ``acq_all_valid`` with ``acq_all_result`` gives one
result per accepted set, within 64 cycles:

* ``start_index`` and ``tau``: preamble symbol 0 is centred at sample
  ``start_index + tau / 128``;
* ``phase`` of the carrier at the centre of preamble symbol 0 and ``freq``
  in cycles per sample times ``2^32`` at two samples per symbol, both of the
  residual after select;
* ``amplitude``, the RMS symbol amplitude in select units, and ``gain``,
  ``SYM_ONE / amplitude``;
* ``noise``, the noise variance over unit symbol power;
* ``arrival`` in 1/256 symbol relative to ``T``, and ``power`` in 1/16 dB
  as the record gives them. The power is ``20 log10(amplitude / 2048)``
  minus ``(GAIN_REF - 512) / 16`` dB, so acq takes ``GAIN_REF`` from the
  host.

The sums come from select's matched filter at the planned carrier, so at an
offset the pulse they carry is not the matched one. Its on-time gain, its
mid-symbol against on-time timing curve and the window's signal share
change with the offset, and acq takes each from a table row chosen by the
magnitude of ``freq_cell``. The segment slope, the phase centre and the
segment loss follow the residual ``freq_cell - 8 hn`` of the derotated
sums, and ``freq`` counts from the whole cell.

The offset pulse also turns the preamble's segment sums by amounts that
depend on the pattern and move with the delay, so the segment slope and the
phase carried back from the window centre to symbol 0 are biased. At 10%
offset and a quarter symbol of delay the frequency is off by about 4e-4
cycles per symbol, which puts the carrier about 0.1 rad off at the first
data symbol. That is below the noise at Es/N0 10 dB but costs a 35 dB burst
2 to 3 dB of MER while the carrier loop pulls it in. Acq removes the
noiseless error of both, taken for the default ``PREAMBLE`` from a table by
the magnitude of ``freq_cell`` and by ``tau`` (1/256 symbol, held to plus
and minus half a symbol), negated for a negative cell.

The estimates must meet these limits against the true values over offsets
of plus and minus 10% of the symbol rate and timing of plus and minus half a
symbol, on the preamble alone (``make test-acq``):

* at Es/N0 10 dB, the RMS frequency and timing errors of the unit's float
  model are within twice the modified Cramer-Rao bound;
* at Es/N0 10 dB and at Eb/N0 2 dB, the RMS errors of the results in phase,
  frequency, timing, amplitude and noise are within 1.25 times those of the
  float model on the same bursts, and no burst misses by more than five
  times the float model's RMS error;
* at Es/N0 35 dB with the carrier alternately 10% above and below the plan,
  the same holds for phase and frequency. Timing, amplitude and noise are
  not judged there, because the result's steps (1/256 symbol for ``tau``)
  and the share table set them more than the estimators do.

Loops
-----

Each pipe has a matched filter and a loop engine, each serving the pipe's
eight contexts. The filter turns the context's wideband samples into two
samples per symbol through the same interpolating root-raised-cosine module
as select, but centred on the acquired carrier and placed at the acquired
timing. The engine then tracks what acquisition left over.

The filter takes its start state from ``acq_all_result`` seven cycles after
``acq_all_valid`` (the NCO phase a cycle later, still before the first pop)
and only then pops the context's hold samples, from index ``m0`` of the hold
buffer. Slot ``s`` may pop only in cycle ``s`` of a
free-running 8-cycle schedule, so a pipe pops at most one sample per cycle
and a context one per 8 cycles. It pops when the hold shows the slot ready
and the slot's output buffer has a free place, counting the pops still in
the filter. Every popped sample is derotated by a per-context NCO. The NCO
phase at wideband sample ``m`` is

``phase + freq x 96 / 125 x (m - (start_index + tau / 128) x 125 / 96 - phi)``

in the units of ``acq_all_result`` (the step is rounded to 32 bits, the
derotator uses 1,024 phase steps), ``phi`` being the offset of select's
RRC grid against the wideband samples that the select outputs give. The
loops take it from the arm command's open tick and rate. The NCO is loaded
with its phase at ``m0`` and advances one step per popped sample.

Output ``k`` lies at wideband position

``P(k) = (start_index + 2 x PREAMBLE_LEN - HOLD_HISTORY + k + tau / 128) x 125 / 96 + phi``

so output ``HOLD_HISTORY`` is the on-time sample of the first data symbol.
It is made when the sample ``floor(P(k)) + 16`` is popped, from a window
of that sample and the 31 before it, with the coefficient phase
``floor(256 x frac(P(k)))``. The filter's table has 256 phases where
select's has 64, and its 32 taps are fitted so that the transmit pulse
through them follows the raised cosine at every lag, with a penalty on the
stopband. A truncated RRC of this span leaves errors near -45 dB along the
whole waveform, the fitted one about -52 dB, with the same noise bandwidth.
The derotated samples and the filter outputs keep two bits below the
wideband LSB. An output rail is a signed 18-bit number, rounded half up and
saturated at -32,768 and 32,767.75 wideband LSBs. A sample ends at most one
window, because the output step is longer than a sample. The filter makes
``2 x length - 116`` outputs, the number the engine takes, and then stops
popping. Samples left in the hold are emptied at the release. If the
sample flagged ``last`` ends no window before that, it passes on as a zero
output flagged ``last`` and the engine pads the remaining symbols.

A pipe's filter makes at most one output per cycle, which eight 16 Msym/s
contexts of one pipe with equal timing reach in 96 of every 125 schedule
rounds. Each context has a buffer of ``MF_BUFFER_DEPTH`` (4) outputs
between the filter and the engine, which absorbs the difference between the
8-cycle schedule and the engine's 10-cycle window. The engine pops it as it
popped the hold, with data ``HOLD_READ_LATENCY`` cycles after the pop.

The filter pipeline, counted from the pop:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Step
   * - 0
     - pop to the hold, NCO phase read and advanced
   * - 2
     - sample arrives, window decision, phase and count updated
   * - 5
     - derotated sample, delay line read in cycle 4 and written back
   * - 12
     - RRC output written to the context's buffer (the sums of eight taps
       take two stages here, one in select)

The engine starts a context with its carrier NCO, carrier integrator and
fine interpolator at zero, since the filter has removed acquisition's
phase, frequency and fractional timing, and with the digital gain from
acq's ``gain``. Gardner runs with basepoint slips. The fine interpolator
has 8 taps and 256 phases, fitted over the band of the raised cosine, and
the carrier NCO 2,048 phase steps.

Each context takes three things from its arm command, one cycle after it:
the modulation, the two switch symbols ``floor(3 Nd / 16)`` and
``floor(3 Nd / 4)`` with ``Nd = length - 64``, formed as ``(Nd + 2 Nd) >> 4``
and ``(Nd + 2 Nd) >> 2``, and the stage 0 shifts of the ``LOOP_GAINS`` row
of its modulation and length class ``jh_pkg::length_class(length)``. The
row is read from ``host_loops_cfg`` in the arm cycle, so a later write to
the table leaves the bursts already armed as they were. Data symbol ``n``
is in stage 0 while ``n`` is below the first switch symbol, in stage 2 from
the second, and in stage 1 between. Stage ``s`` shifts by the row's carrier
proportional shift plus ``s``, carrier integral shift plus ``2 s``, timing
proportional shift plus ``s`` and timing integral shift plus ``s``, each
held at 31 once the sum passes it. The quadricorrelator runs in stage 0,
and the update of the first symbol of stage 1 takes its last term back
out. The quadricorrelator and gain loop settings of ``LOOP_MISC`` are read
at every update, so a write to them acts from the next one.

Every modulation shares one pair of decision-directed detectors. With the
normalized symbol ``y = u + j v`` at unit mean energy and ``a`` the nearest
point of the burst's modulation (Interface specification, Modulations), the
carrier error is ``sqrt(2) Im(y a*)`` and the gain error is
``sqrt(2) (|a|^2 - Re(y a*))``. For QPSK these are exactly the modified
Costas output ``sgn(u) v - sgn(v) u`` and the old magnitude-sum error
``sqrt(2) - abs(u) - abs(v)``, so QPSK keeps its scaling bit for bit, and
the other two modulations get the same slope at lock, ``sqrt(2)`` per radian
and per unit of gain, averaged over their points. The slicer compares the
normalized symbol with constant thresholds, because the digital gain loop
holds it near unit mean energy (Gain settle point). It decides the
magnitudes of the components of ``A = sqrt(2) a``, whose signs are those of
``u`` and ``v`` (a zero component counts as positive):

.. list-table::
   :header-rows: 1
   :widths: 12 30 30 28

   * - Modulation
     - Slicer
     - ``abs(A_re)``, ``abs(A_im)`` in 1/1024
     - Gain target ``sqrt(2) |a|^2`` in 1/4,096
   * - QPSK
     - signs
     - 1,024 and 1,024
     - 5,793
   * - 8PSK
     - signs, ``abs(v) > abs(u)`` with each negative component taken one
       step of 1/4,096 smaller (ones' complement)
     - 1,338 and 554 (``sqrt(2)`` times ``cos(pi / 8)`` and
       ``sin(pi / 8)``), swapped where ``abs(v) > abs(u)``
     - 5,793
   * - 16QAM
     - signs, ``abs(u)`` and ``abs(v)`` each above 2,590 (``2 / sqrt(10)``
       in 1/4,096) for the outer level
     - 458 (``sqrt(2 / 10)``) for the inner level and 1,374 for the outer,
       each component on its own
     - 1,159 with both components inner, 5,793 with one outer, 10,427
       with both

The normalized samples carry three fraction bits, so unit amplitude is
4,096. The carrier error ``v A_re - u A_im`` and the gain error, the target
less ``u A_re + v A_im``, are formed from products kept in carry-save form at
the constants' scale of 1/1024. Each of their vectors is truncated to the
samples' scale before the sum. A constant puts back the two owed by each
inverted QPSK product and, for 8PSK and 16QAM, one per product for the mean
of what is dropped. For QPSK this is exact. For 8PSK and 16QAM the
errors lie within two steps of 1/4,096 of the exact products' value, with no
mean offset. The carrier error is doubled and held to plus and minus 32,767
as before, and the gain error is held to plus and minus 131,071. Only the
table above and the two sums would change for soft decisions.

The gain loop is first order. On every data symbol the held gain error (in
1/4,096), shifted left by two and then right by the ``LOOP_MISC`` gain shift (rounded
down), is added to the context's gain mantissa. The mantissa has 14
fraction bits, starts from the mantissa of acq's ``gain`` and is held
between 8,192 and 65,535. The exponent stays at acq's for the whole burst,
and the gain shift is the same in every stage. Since the shift rounds down,
a shift of 20 or more still takes one step of 2^-14 off the mantissa for
every negative gain error. A gain held this way can fall by up to 2% over a
burst of 400 symbols and 25% over one of 4,096.

An update takes ``LOOP_ISSUE_CYCLES`` (10) cycles from the issue, in which
the context's state is read, to the cycle in which its new state is
written, so the context's next sample reads it with no bypass:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Step
   * - 0
     - issue, context state read, the sample's stage and the
       quadricorrelator's close found from its data symbol against the
       context's switch symbols
   * - 1
     - interpolator coefficients and window, carrier sine and cosine,
       squared gain
   * - 2
     - tap products, gain times the carrier phasor
   * - 3
     - interpolated sample
   * - 4
     - derotation partial products, Gardner difference
   * - 5
     - derotated sample, Gardner products of both rails reduced to one
       carry-save pair
   * - 6
     - normalized sample ``y`` (shifted by the gain exponent and
       saturated), and from it the slicer's decision, the multiples of
       ``u`` and ``v`` by the four constants of the table in carry-save
       form, and the constant of each error sum (the gain target and the
       ones owed by truncation and negation); Gardner sum
   * - 7
     - carrier and gain errors: the decision selects two carry-save
       multiples for each, inverted where the sum takes them negative, and
       one carry chain adds their truncated vectors to the constant before
       the saturation;
       Gardner error normalized; shifts of the sample's stage from the
       context's row; the symbol rounded to ``SYM_W`` bits, leaving a
       cycle later
   * - 8
     - loop terms: carrier proportional and integral, quadricorrelator,
       gain step, timing terms of the previous symbol's Gardner error,
       Gardner error times the squared gain in parts
   * - 9
     - carrier phase and frequency, timing, drift and gain written
   * - 10
     - Gardner error written, read in cycle 7 of the context's next
       on-time sample, which issues at least 20 cycles after this one

A context sees at most one sample per ``LOOP_ISSUE_CYCLES`` cycles.

Symbols leave on ``loops_demap_symbol[p]`` scaled so that unit symbol
power is ``SYM_ONE``, flagged ``first`` and ``last``, one burst's
``length - 64`` data symbols in order. If a context's samples end before
its last data symbol, the remaining symbols are zeros, so the packet is
never short. ``loops_report_end[p]`` gives the sum of acquisition's
``freq`` and the carrier integrator, converted to ``f_tick / 2^32``, in the
cycle of the last symbol or later.

The drain time must cover the loops' latency past the close. The last
symbol leaves at most ``8 b + 70`` cycles after the hold receives the
sample that ends the final window, ``b`` being the samples of that context
waiting in the hold ahead of it. The 70 cycles are the filter pipeline, up
to three buffered outputs at the engine's 10-cycle spacing, the scheduler's
round robin and the engine pipeline. With 40 samples waiting the unit tests
measure 350 to 361 cycles (``make test-loops_peak``, ``test-loops_quality``),
so about 40 cycles for this part. The frequency report leaves 5 cycles
after the last symbol. Samples arrive every ``8 D`` cycles and the filter
pops one per 8 cycles, so at 16 Msym/s the backlog ``b`` stays what it
was when the filter started, and at the lower rates it shrinks by one
every ``8 D / (D - 1)`` cycles until it is gone. Since ``b`` never
exceeds ``HOLD_DEPTH``, ``8 x 512 + 70 = 4,166`` cycles bound every rate.
The sample flagged ``last`` comes after the final window's sample, so the
same figure bounds the time from ``last`` to the last symbol.

Timing lock point
^^^^^^^^^^^^^^^^^

Noiseless bursts leave the loops below the 45 dB symbol floor, with their
symbols placed early, and we used a bit-true model of the engine's timing
path to look for a cause in its arithmetic. The model
(``dv/unit/loops/timing_model.py``) takes the matched filter's outputs and
the gain words from the testbench's trace of the floor case and forms the
interpolated samples, Gardner errors and timing state from them. It
matches the engine on every sample (``make test-loops_timing_model``).

Each rounding, truncation and table of the path was then made exact in
turn, and the loop's error delay and shifts were changed, on the eight
QPSK bursts of the floor case and the eight 16QAM bursts of its 16QAM
variant, both with the gains row ``0x1107_0904`` (timing shifts 7 and 17 in
stage 0). The lateness of the on-time samples is fitted against
the sent symbols through a raised cosine, and the MER compares them with the
sent points after one complex gain per burst, so the carrier and gain loops
are taken as ideal. Every variant keeps the gain words of the trace, so
the gain loop's answer to a changed timing is left out. Both are taken from data symbol 150 on, and the timing
RMS is the spread of the timing state about its mean over the same symbols.
The fitted lateness of the matched filter's outputs lies within 0.00024
symbol of the position that the generator gave each burst, so the fit is
good to about that figure (``make loops-timing-bisect``, and
``make loops-timing-bisect LOOPS_TIMING_CASE=floor_16qam``):

.. list-table::
   :header-rows: 1
   :widths: 34 11 11 7 11 11 7

   * - Path
     - QPSK mean lateness (symbol)
     - QPSK mean (worst) MER, dB
     - QPSK bursts under 45 dB
     - 16QAM mean lateness (symbol)
     - 16QAM mean (worst) MER, dB
     - 16QAM bursts under 45 dB
   * - Matched filter's on-time outputs, no engine
     - -0.00063
     - 51.92 (50.67)
     - 0
     - -0.00023
     - 51.90 (49.44)
     - 0
   * - Interpolator held at each burst's own Gardner zero, no loop
     - -0.00063
     - 51.26 (48.68)
     - 0
     - +0.00025
     - 49.99 (42.62)
     - 1
   * - Engine, bit-true
     - -0.00166
     - 44.80 (42.80)
     - 4
     - -0.00313
     - 41.32 (36.61)
     - 8
   * - Interpolator phase exact instead of 256 phases
     - -0.00161
     - 44.97 (43.08)
     - 4
     - -0.00307
     - 41.39 (36.65)
     - 8
   * - Interpolator taps unrounded
     - -0.00165
     - 44.87 (42.89)
     - 4
     - -0.00311
     - 41.35 (36.61)
     - 8
   * - 64-tap windowed sinc instead of the 8-tap table
     - -0.00160
     - 45.00 (43.12)
     - 4
     - -0.00306
     - 41.40 (36.68)
     - 8
   * - Interpolator output unrounded
     - -0.00165
     - 44.83 (42.85)
     - 5
     - -0.00313
     - 41.32 (36.61)
     - 8
   * - Gardner normalization shift exact
     - -0.00167
     - 44.81 (42.84)
     - 4
     - -0.00312
     - 41.32 (36.61)
     - 8
   * - Gain square exact
     - -0.00168
     - 44.80 (42.82)
     - 5
     - -0.00313
     - 41.32 (36.61)
     - 8
   * - Gardner error times gain square exact
     - -0.00166
     - 44.80 (42.80)
     - 4
     - -0.00313
     - 41.32 (36.61)
     - 8
   * - Proportional term exact
     - -0.00166
     - 44.80 (42.80)
     - 4
     - -0.00313
     - 41.32 (36.61)
     - 8
   * - Integral term exact
     - -0.00170
     - 44.78 (42.81)
     - 5
     - -0.00313
     - 41.32 (36.61)
     - 8
   * - All of the above exact
     - -0.00159
     - 45.00 (43.15)
     - 4
     - -0.00306
     - 41.41 (36.68)
     - 8
   * - Error applied in its own symbol
     - +0.00638
     - 39.31 (36.50)
     - 8
     - +0.00915
     - 36.31 (33.55)
     - 8
   * - Error applied two symbols late
     - -0.00182
     - 44.31 (40.82)
     - 4
     - -0.00093
     - 42.97 (41.50)
     - 8
   * - Timing proportional shift one larger
     - -0.00153
     - 47.37 (44.24)
     - 2
     - -0.00245
     - 45.06 (38.92)
     - 3
   * - Timing proportional shift two larger
     - -0.00161
     - 48.35 (44.00)
     - 1
     - -0.00199
     - 47.19 (40.50)
     - 2
   * - Timing integral path off
     - -0.00145
     - 45.17 (43.39)
     - 4
     - -0.00278
     - 41.64 (37.34)
     - 8
   * - Timing shifts of the reset row of the bursts' class
     - -0.00143
     - 48.79 (45.31)
     - 0
     - -0.00199
     - 45.76 (40.22)
     - 2

No rounding, truncation or table of the path moves the mean lock point by
more than 0.00007 symbol or the MER by more than 0.2 dB in either
modulation, and all of them made exact together do neither, so the RTL was
left as it is. The loss is in the loop itself:

* Held at each burst's own Gardner zero, the interpolator's samples reach
  51.26 dB at QPSK and 49.99 dB at 16QAM. The closed loop loses 6.5 and
  8.7 dB of that. Its timing state spreads by 0.0028 symbol RMS at QPSK and
  0.0041 at 16QAM after symbol 150, and its mean lock lies 0.0010 and
  0.0034 symbol earlier than the Gardner zero. At 16QAM all eight bursts
  lock early.
* Each proportional shift step halves the spread. The class 9 row, which
  these 800-symbol bursts take at reset, gives 48.79 dB at QPSK in the
  model and 47.69 dB in the engine (``make test-loops_floor_reset_rows``).
* The delay of the Gardner error sets the early bias. Applied in its own
  symbol, the error would share the on-time sample that the update moved,
  and the lock would be 0.0080 (QPSK) and 0.0123 symbol (16QAM) later than
  the engine's. Two symbols late, it leaves 16QAM 0.0022 symbol later and
  1.7 dB better, and QPSK 0.0002 symbol earlier and 0.5 dB worse.

Gain settle point
^^^^^^^^^^^^^^^^^

The gain loop settles where the mean gain error is zero. The decisions
follow the noise, so at low Es/N0 that point lies below unit signal
amplitude, most of all for 16QAM, whose outer points are taken for inner
ones and the reverse. The symbols' total energy there is above unit by
about the noise. We found the point by bisection over 400,000 random
symbols with white noise and ideal carrier and timing
(``dv/unit/loops/gain_settle.py``):

.. list-table::
   :header-rows: 1

   * - Modulation
     - Es/N0, dB
     - Signal amplitude
     - Symbol energy, dB
   * - QPSK
     - 8
     - 0.998
     - +0.62
   * - 8PSK
     - 8
     - 0.983
     - +0.49
   * - 16QAM
     - 8
     - 0.944
     - +0.14
   * - QPSK
     - 14
     - 1.000
     - +0.17
   * - 8PSK
     - 14
     - 1.000
     - +0.17
   * - 16QAM
     - 14
     - 0.999
     - +0.16

The LLRs follow the symbol's scale, so at Es/N0 8 dB the mean 16QAM LLRs
of a settled burst lie 6 to 7% under the ratio taken at unit signal
amplitude (Interface specification, Modulations), and the 8PSK LLRs about
2% under it.

``make test-loops_gain_settle`` runs eight 400-symbol bursts of each
modulation at Es/N0 8 dB with the reset ``LOOP_GAINS`` rows and
``LOOP_MISC``, acquisition's amplitude within 0.5 dB. The mean energy of
each modulation's symbols from data symbol 150 on, pooled over its bursts,
must lie within 0.3 dB of the energy in the table. The bursts' own means
scatter by about 0.35 dB at 16QAM, and the loops' phase and timing jitter
lowers the settle point a little further.

Demapper
--------

One demapper per lane takes both pipes' symbols into a queue and emits one
LLR group per symbol on ``demap_out_llr[lane]``, in symbol order per
context, with ``first`` and ``last`` from the symbol. ``count`` is the
bits per symbol ``m`` of the context's modulation (2, 3 or 4), ``llr[0]``
to ``llr[m-1]`` carry ``b0`` to ``b(m-1)`` and the rest are zero. Each
context keeps the modulation of its arm command and the scale of that
modulation from acquisition's ``noise``. ``demap_report_end[lane]`` gives
Es/N0 in 1/16 dB after the last symbol.

A symbol that enters in cycle ``c`` with the queue empty leaves as an LLR
group in cycle ``c + 6``, and where it is the last of its burst, the Es/N0
leaves in cycle ``c + 15``. These figures count against the tail row of
the drain time. A context's ``acq_all_valid`` may come in the cycle of
its arm or later, and its symbols from the second cycle after
``acq_all_valid`` on, which the loops' own latency leaves far behind.

LLRs
^^^^

We write a symbol's rails as integers ``re`` and ``im`` (``SYM_ONE`` =
512) with ``u = abs(re)`` and ``v = abs(im)``. Each LLR is an unsigned
integer argument ``A`` with a sign, and the argument times the scale gives
twice the LLR, that is the LLR in steps of 0.5. The arguments are the
max-log forms of the Interface specification (Modulations) with constant
coordinates in integers:

.. list-table::
   :header-rows: 1
   :widths: 14 16 46 24

   * - Modulation
     - LLR
     - ``A``
     - Negative where
   * - QPSK
     - ``b0``, ``b1``
     - ``u``, ``v``
     - ``re < 0``, ``im < 0``
   * - 8PSK
     - ``b0``
     - ``140 u`` where ``u <= v``, else ``239 u - 99 v``
     - ``re < 0``
   * -
     - ``b1``
     - ``140 v`` where ``v <= u``, else ``239 v - 99 u``
     - ``im < 0``
   * -
     - ``b2``
     - ``99 abs(u - v)``
     - ``v > u``
   * - 16QAM
     - ``b0``, ``b1``
     - ``64 u`` where ``64 u <= E``, else ``128 u - E``; the same in ``v``
     - ``re < 0``, ``im < 0``
   * -
     - ``b2``, ``b3``
     - ``abs(E - 64 u)``, ``abs(E - 64 v)``
     - ``64 u > E``, ``64 v > E``

For 8PSK, with ``c + js`` the point at ``pi / 8``, the max-log form of
``b0`` reduces to ``2 s u`` while ``u <= v`` and ``(c + s) u - (c - s) v``
beyond, and that of ``b2`` to ``(c - s) (u - v)``. ``169 + 70j`` stands
for ``c + js`` (within 1.1e-5 rad), so ``140 = 2 x 70``, ``239 = 169 + 70`` and
``99 = 169 - 70``, and the arguments are in units of
``sqrt(33461) / 512``. For 16QAM, ``E = 20,724`` is ``2 d x 512`` with six
fraction bits (``d = 1 / sqrt(10)``), and the arguments are in units of
1/64 of a rail step. Since ``E / 64`` lies between 323 and 324, the outer
forms apply from ``u = 324`` on.

The scale comes from a 128-entry table indexed by the seven mantissa bits
below the leading one of ``noise`` (bits 10:4), taken at the centre of its
bucket, and from the noise exponent ``e``:

``R = round(K x 2048 / (2048 + 16 i + 8))`` and ``s = B + e``

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Modulation
     - ``K``
     - ``B``
   * - QPSK
     - ``2^13 x 4 sqrt(2)``
     - 22
   * - 8PSK
     - ``2^21 x 4 / sqrt(33461)``
     - 30
   * - 16QAM
     - ``2^14 x 8 / sqrt(10)``
     - 29

The LLR is the signed value ``A R / 2^s`` rounded half up and saturated
at plus and minus 31. In the hardware its magnitude is
``min(31, floor((A R + 2^(s-1) - n) / 2^s))`` with ``n`` one for a
negative LLR and zero otherwise, and the sign is applied last. An argument
of zero gives zero. A ``noise`` mantissa without its leading one (bit 11)
is taken as zero noise, and then, as for ``s <= 0``, every nonzero
argument gives plus or minus 31. ``R`` is at most ``2^16 - 1`` and ``A``
under ``2^19``, so the product is exact. The table's bucket puts the scale
within 0.4% of the exact one, and the integer coordinates add under
3e-5 of an argument, or up to 0.3 of the 16QAM argument's unit near the
edge, so an LLR is within one step of the exact value and most often
equal to it (99.7% of the LLRs in ``make test-demap``).

Es/N0
^^^^^

The decision ``D`` of each symbol is an integer form of its nearest point,
with a zero rail deciding positive:

* QPSK: ``D = sgn(re) + j sgn(im)``, ``abs(D)^2 = 2``;
* 16QAM: ``D = a + j c`` with ``abs(a) = 3`` where ``64 u > E`` and 1
  otherwise, ``a`` of the sign of ``re``, ``c`` the same in ``im``, so
  ``abs(D)^2`` is 2, 10 or 18;
* 8PSK: ``D = sgn(re) X + j sgn(im) Y`` with ``(X, Y) = (33461, 13860)``
  where ``u >= v`` and ``(13860, 33461)`` otherwise, so a symbol with
  ``u = v`` decides ``b2 = 0``. ``abs(D)^2 = 1,311,738,121``.

``X + jY`` lies within 2.7e-10 rad of ``pi / 8``. The ratio does not
depend on the scale of the points, so these forms give the specification's
ratio exactly for QPSK and 16QAM.

Each context keeps four sums over its burst: ``W = sum abs(D)^2``,
``P = sum abs(y)^2`` and the real and imaginary parts of ``C = sum y D*``.
At the last symbol the signal term ``S = abs(C)^2`` and the noise term
``N = W P - S`` are formed exactly in 78 bits, so ``N`` never goes
negative and nothing cancels in rounding. Each term ``x`` is read as
``L(x) = 1024 p + T(i)``, where ``p`` is the position of its leading one
(zero for ``x`` of 0 or 1), ``i`` the eight bits below the leading one
(``floor(256 x / 2^p) mod 256``) and
``T(i) = round(1024 log2(1 + (i + 0.5) / 256))``. The reading is

``floor(((L(S) - L(N)) x 3083 + 2^15) / 2^16)``

with ``3083 / 64`` standing for ``160 log10(2)``. A term of zero thus reads
as one.

The table and the scale keep the reading before its rounding within
0.32 steps plus 1.5e-4 of the reading of ``160 log10`` of the exact ratio,
so the reading lies within one step of it up to about 75 dB and within one
step of the exact ratio rounded to a step up to 144 dB, the whole range
the sums can hold. The 8PSK points change the noise term by a fraction of
at most 5.4e-10 over the symbols' RMS error relative to their amplitude.
Integer rails come no closer to the 8PSK angles than 3.1e-7 rad, so the
fraction stays under 0.2% (0.12 steps), and below 100 dB it is negligible.
The demapper
test runs every modulation from noise alone up to noiseless and
full-scale bursts of 4,032 symbols and checks every reading against the
rule above exactly and against the exact ratio rounded to a step within
one step (``make test-demap``). Its readings lie within 0.67 steps of the
unrounded ratio.

Soft-bit buffer
---------------

For every arm command the buffer answers on ``out_report_reserve`` exactly
``OUT_RESERVE_LATENCY`` cycles later with the dropped flag. It never
stalls the demappers.

The buffer's top (``jh_out``) wires its parts together and gathers the
status word:

* ``jh_out_lanes`` packs each lane's LLR groups into per-context words
  (``jh_out_pack``) and offers the writer one word a cycle, taking the
  lanes in turn;
* ``jh_out_reserve`` works out the pages an arm needs and reserves them
  against the free count, to which missed, completed and swept bursts and
  the reader give pages back;
* ``jh_out_writer`` holds the context table, gives each word its page and
  address, closes completed bursts and runs the sweep after a datapath
  reset;
* ``jh_out_store`` holds the free pages, the page links and the four
  buffer banks;
* ``jh_out_done`` queues completed bursts, each with the plan fields kept
  from its arm, for the reader;
* ``jh_out_reader`` sends each burst as a descriptor and its LLR beats.

A reservation is ``(length - 64) x m`` LLRs rounded up to pages of 1,024
LLRs. The reservation unit forms it as ``(length x m + 1023 - 64 m) >> 10``
from the arm command alone, so it needs no subtractor in front of the sum.
A burst of 4,096 symbols takes 8, 12 or 16 pages for QPSK, 8PSK or 16QAM.
The demapper sends exactly the LLRs that the reservation counts, so the
words of a burst always fit its pages, and the writer's checker asserts that
no page is taken beyond the reservation.

A lane packer keeps one partial word per context and appends each LLR group
(2, 3 or 4 LLRs) behind the LLRs it holds, whatever the symbol boundaries.
A group that fills the word queues it and keeps the LLRs that spill over as
the start of the next word, so an 8PSK symbol can straddle two words. The
burst's last group queues the word it ends in even when it is short, and
when it spills past a full word, the spill (at most three LLRs) follows as
a second word in the same cycle. Each word carries its LLR count, whose sum
is the descriptor's ``llr_count``, and the reader sets ``tkeep`` of the
last beat from ``llr_count mod 16``.

The bank and link writes leave from registers one cycle after the write
decision. A stream read that meets a write to the same bank waits a cycle,
so the writer never waits for the reader. This moves only the timing of
the soft-bit stream, never its contents.

Plan to report
--------------

The walk rejects modulation code 3 as invalid, so every arm command carries
modulation 0, 1 or 2 and a unit may take its bits per symbol from
``bits_per_symbol`` without a case for the reserved code.

``plan_report_sched`` announces every plan entry once, with its context
(if any), its reject status (or detected for an armed entry) and its due
tick. An armed entry is announced three cycles after the arm stage takes
it, one cycle after its arm command, so armed entries arrive in arm order.
Rejected entries, from the walk and from the arm stage, go through a queue
in the plan of 512 words, each holding the rejects of one cycle, which
yields the port to armed entries. They leave it in the order of their rejection cycles, the arm
stage's reject of a cycle ahead of the walk's, and so in due order,
because every reject is due ``A_max / 2 + L`` cycles after its rejection
cycle. Its backlog never exceeds the entries that were waiting in the arm
queues (256) and the few in the pipeline, so it cannot overflow and delays
a reject by at most about 260 cycles. Frame-ended ranges take the cycles that are left. The report
orders records by due cycle, then frame, then index, and its list of armed
records applies that order to armed entries that arrive out of it.

The plan releases each context on ``plan_all_release_*`` at its drain
time, without waiting for the record. The report collects a context's
measurements by context while it is held. At the release it copies them
into a slot of its record store, which was taken when the entry was
scheduled and is found through a context-to-slot map that lives until the
release. The record leaves from that slot, and the report returns the slot
on ``report_plan_slot_valid`` in the cycle the record departs. The plan
counts the slots in use and rejects an entry as no free context while all
``RECORD_SLOTS`` are taken.

Drain time
^^^^^^^^^^

The drain time is the budget below, worked out for the burst that ends
last in its aperture. Figures are cycles, with ``d = 16 / Rs`` (8, 4, 2 or
1) and ``S`` the max-search length in half-symbol steps. A select output
sample is ``125 d / 12`` cycles apart, a wideband sample ``8 d``.

.. list-table::
   :header-rows: 1
   :widths: 46 24 10

   * - Part
     - Cycles
     - 16 Msym/s
   * - Feed past the close: the RRC feed's 8 flush samples after the first
       sample at or after the close, then 21 wideband samples (``MF_HISTORY``
       and one for rounding) past the last RRC position. This covers the
       Gardner sample, the fine interpolator's four samples and the loops'
       matched filter's half span of 16 wideband samples.
     - ``262 d``
     - 262
   * - Select and the hold buffer: a wideband sample is in the hold buffer
       this long after the tick it stands for (channelizer 167, frame
       buffer 16, half-bands 56 per stage of decimation).
     - ``224 + 72 (d - 1)``
     - 224
   * - Matched filter behind real time: it starts ``S + 25`` select samples
       and the RRC's 16-sample half span behind the search decision, plus
       48 cycles of search pipeline, 128 of acquisition queue (64 detections
       at one per 2 cycles) and 64 of acquisition. It reads one wideband
       sample of a context per 8 cycles, so it gains ``d - 1`` samples per
       8 cycles and by the close, at least 195 wideband samples after its
       start, has gained ``1,560 (d - 1)`` cycles.
     - ``max(0, 10.42 S + 1,800 - 1,171.6 d)``
     - ``10.42 S + 629``
   * - Tail: matched filter pipeline, the last loop update at one sample
       per context per 10 cycles, demapper, Es/N0 and the last soft-bit
       buffer writes.
     - 120
     - 120

The sum, doubled into ticks and rounded up, is ``DRAIN(r, S)`` of the
specification. At 16 Msym/s the matched filter reads exactly as fast as
samples arrive and the loop engine keeps up with it, so the delay at the
search decision is not worked off before the close and every step of
``S`` lands in the drain. A unit whose latency exceeds its row must have
the row raised, not rely on the margin of another.

The drain checker (``dv/checkers/jh_drain_checker.sv``) measures every
row on every context of every top-level case and fails the case when one
exceeds its row. The rows are taken one after the other, so that they add
up to the time from the close to the context's end:

* feed: from the close to the tick that the context's last wideband
  sample stands for;
* select and the hold buffer: from the tick a wideband sample stands for
  to its delivery to the hold buffer, the worst sample of the context;
* matched filter: from the delivery of the last wideband sample to the
  loops' final read of the context from the hold buffer. The filter stops
  after the sample that ends its final window, so where it has caught up
  with real time this is negative;
* tail: from that read to the last of the loops' end report, the
  demapper's last LLR group and Es/N0 report, and the soft-bit buffer's
  last write.

The worst case is run by ``make test-drain_worst_r0`` to
``test-drain_worst_r3``: at each rate all 64 contexts detect together
with ``S`` = 255, the 128-symbol bursts lie a quarter symbol inside the
late edge, and the carriers open on 32 consecutive ticks so that the
wideband grid takes every phase of the bin frame. The worst figures, in
cycles, with the budget at ``S`` = 255 and the margin:

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Part
     - 2 Msym/s
     - 4 Msym/s
     - 8 Msym/s
     - 16 Msym/s
   * - Feed past the close
     - 2,018.25 of 2,096 (77.75)
     - 1,004.75 of 1,048 (43.25)
     - 498.25 of 524 (25.75)
     - 247.25 of 262 (14.75)
   * - Select and the hold buffer
     - 606.25 of 728 (121.75)
     - 374.25 of 440 (65.75)
     - 254.25 of 296 (41.75)
     - 190.25 of 224 (33.75)
   * - Matched filter behind real time
     - -828 of 0 (828)
     - -380 of 0 (380)
     - -188 of 2,113.9 (2,301.9)
     - 484 of 3,285.5 (2,801.5)
   * - Tail
     - 72 of 120 (48)
     - 72 of 120 (48)
     - 72 of 120 (48)
     - 40 of 120 (80)
   * - Close to the end, against the drain
     - 1,863 of 2,944 (1,081)
     - 1,042.5 of 1,608 (565.5)
     - 631 of 3,074.5 (2,443.5)
     - 955.5 of 3,912 (2,956.5)

No row exceeds its budget. The matched-filter row does not grow with
``S``: the search ends a max search at the last eligible step, so at the
late edge it decides one step after ``T + G`` whatever ``S`` is. The same
16 Msym/s case run once with ``S`` = 8 gave the same figures (484 cycles
for the filter, 955.5 from close to end). The step term of the filter row
is therefore not used by the design as built.

``L`` must cover the largest drain, the release queue of at most 63 cycles
when all contexts drain together, the copy into the store (2 cycles) and
the departure decision 2 cycles ahead of the stream: 3,912 + 72 = 3,984
cycles, within ``L`` = 4,096.

Record store
^^^^^^^^^^^^

A slot is held from the entry's examination until its record departs, or
until the arm stage rejects the entry. Per context there is at most one
record whose context is still held, plus records waiting between their
release and their departure. A wait lasts at most ``L - 940 + B`` cycles,
940 being the shortest drain and ``B`` the longest a departure trails its
due cycle. Records become due at no more than two per cycle, one
rejected at examination and one taken by the arm stage, except for a
frame-ended range of up to 4,096 records due in one cycle, up to 64 armed
records closing together and the up to 256 entries of the arm queues, so
``B`` stays below 4,500 cycles. Two closes of one context are at least the
shortest drain plus ``ARM_MIN_LEAD / 2 - 4`` plus the shortest burst
apart (940 + 14 + 2,667 = 3,621 cycles, with ``G`` = 0 at 16 Msym/s), so at
most ``floor((4,096 - 940 + 4,500) / 3,621) + 1 = 3`` records of one
context wait.

Entries waiting in the arm queues hold slots as well. In a plan within
capacity they number at most 64, because those waiting in one cycle are
all armed within ``A_max - A(3) + 126`` ticks, well inside the shortest
hold, and then hold their contexts together. The store therefore needs
``64 x (1 + 3) + 64 = 320`` records, and holds 512 (``RECORD_SLOTS``), the
next power of two, which its free list and queues need.

Inside the report, records of armed entries are kept in due order in a
64-entry list while their contexts are held, and are moved to a first-in
first-out queue ``MOVE_LEAD`` = 3,264 cycles before their due cycle. That
is no later than the release (``L - 940 + 63 < 3,264``) and always after
the schedule, which comes at least ``L + 2,680`` cycles before the due
cycle, because an entry is armed at least ``ARM_MIN_LEAD / 2 - 4`` ticks
before its open. The queue thus stays in due order and the list never
holds more than one record per context.

Storage and area
----------------

The figures below come from one ``make synth`` of the whole hub build at
3.0 ns on an earlier revision's RTL (6,122,384 cells, 1,047,210 registers, area
1,805,536 um\ :sup:`2`). Synthesis flattens the design and names only
registers and macros, so flops and macros are counted by instance name per
unit. Cells per unit come from ``make synth-unit`` runs of single units,
which were not repeated for every unit on this revision. The rows of
``jh_select``, ``jh_sob`` and ``jh_loops`` come from ``make synth-unit`` runs
after the change of the RAM wrapper's macro choice and of the search's
storage, and the search's row again after its peak and sum widths changed.
The cells of ``jh_front`` and ``jh_chan`` come from runs after their timing
fixes, whose register copies add 15 and 3,191 flops to the counts shown.
The rows of ``jh_loops``, ``jh_demap``, ``jh_out`` and ``jh_tbg`` are
newer, from after 8PSK and 16QAM were added and after the timing changes of
the loops' detectors and the generator: their flops come from the last
``make synth`` of the whole build (4,911,851 cells, 898,696 registers, given
in ``tools/README.rst``, Synthesis), and their cells from ``make synth-unit``
runs on the same revision.
The rows of
``jh_plan`` and ``jh_report`` come from ``make synth-unit SYNTH_UNIT=plan``
and ``make synth-unit SYNTH_UNIT=report`` with the arm
queues, the plan's reject queue and the record store of 512 slots, and count
the unit's own registers in the Flops column.

.. list-table::
   :header-rows: 1

   * - Unit
     - Flops
     - ``fakeram7_2048x39``
     - ``fakeregfile_128x64``
     - ``fakeregfile_32x46``
     - Cells (``synth-unit``)
   * - ``jh_front``
     - 2,139
     - 0
     - 0
     - 0
     - 12,273
   * - ``jh_chan``
     - 38,555
     - 0
     - 0
     - 0
     - 224,336
   * - ``jh_select``
     - 103,281
     - 0
     - 0
     - 464
     - 676,499
   * - ``jh_sob``
     - 476,326
     - 0
     - 0
     - 920
     - 2,471,942
   * - hold buffers
     - 2,960
     - 0
     - 256
     - 0
     - not run alone
   * - ``jh_acq``
     - 23,303
     - 0
     - 0
     - 0
     - not run alone
   * - ``jh_loops``
     - 173,791
     - 0
     - 0
     - 200
     - 1,020,778
   * - ``jh_demap``
     - 26,034
     - 0
     - 0
     - 0
     - 147,598
   * - ``jh_out``
     - 24,992
     - 128
     - 34
     - 0
     - 92,989
   * - ``jh_plan``
     - 6,209
     - 16
     - 24
     - 0
     - 27,233
   * - ``jh_report``
     - 16,491
     - 0
     - 88
     - 0
     - 83,715
   * - ``jh_host`` and the configuration copies
     - 1,695
     - 0
     - 0
     - 0
     - not run alone
   * - ``jh_tbg``
     - 2,864
     - 0
     - 0
     - 0
     - 18,342

Each array against the bits its job needs:

.. list-table::
   :header-rows: 1

   * - Array
     - Built (bits)
     - Needed (bits)
     - Why the difference
   * - Plan banks
     - 16 macros, 1,277,952
     - 2 x 4,096 x 84 = 688,128
     - The only large macro is 39 bits wide, so the fields take two and
       the tick and offset one each per 2,048 entries.
   * - Bin frame buffer
     - flops in select
     - 2 x 32 x 36 = 2,304
     - none
   * - Select context state (delay lines)
     - 464 small macros, 683,008
     - 64 x 2,628 = 168,192
     - One 2,628-bit word holds all of a context's taps, 58 macros wide,
       and 8 of each macro's 32 rows are used.
   * - Search windows
     - 448 small macros, 659,456
     - 8 x 8 x 128 x 20 = 163,840
     - One word per context again, 56 macros wide, 8 of 32 rows used.
   * - Search step delay
     - 336 small macros, 494,592
     - 8 x 16 x 1,920 = 245,760
     - The segment sums of both sample phases under the three
       hypotheses, 1,920 bits and 42 macros wide, in 16 entries by step
       tag, 16 of 32 rows used.
   * - Search step records
     - 136 small macros, 200,192
     - 64 x 768 = 49,152
     - The acquisition sums of a context's best step, 17 macros wide, 8
       of 32 rows used.
   * - Hold buffers
     - 256 macros, 2,097,152
     - 8 x 8 x 512 x 37 = 1,212,416
     - 37 of each macro's 64 bits are used.
   * - Loops' matched-filter delay lines
     - 200 small macros, 294,400
     - 64 x 31 x 36 = 71,424
     - One word per context, 25 macros wide, 8 of 32 rows used.
   * - Loop contexts
     - flops in the loop engine
     - 64 x about 600 = 38,400
     - none
   * - Soft-bit buffer
     - 128 macros, 10,223,616
     - 65,536 x 128 = 8,388,608
     - Four 39-bit macros carry a 128-bit word. 65,536 words hold 64
       reservations of the longest 16QAM burst.
   * - Record FIFO
     - 8 macros, 65,536
     - 512 x 128 = 65,536
     - none
   * - Rejected-entry queue
     - 64 macros, 524,288
     - 8,192 entries, two whole banks of rejects
     - none beyond the word width
   * - Arm queues
     - 16 macros, 131,072
     - 4 x 64 x 245 = 62,720
     - A 245-bit waiting entry takes four 64-bit macros, and 64 of each
       macro's 128 rows are used.
   * - Plan reject queue
     - 8 macros, 65,536
     - 512 x 114 = 58,368
     - Two 64-bit macros carry the 114-bit word of one cycle's rejects.
   * - Report due list of armed records
     - 8 macros, 65,536
     - 512 x 66 = 33,792
     - Two 64-bit macros carry the 66-bit word.

At 3.0 ns, ``make synth-unit SYNTH_UNIT=plan`` gives a worst slack of
+46.4 ps before repair and +59 ps by the layout estimate (area
65,178 um\ :sup:`2`), on the walk's limit for the walk after the next
one (``later_valid_q`` to ``next_open_limit_q``), and ``make synth-unit SYNTH_UNIT=report`` gives
+111.9 ps and +16 ps (area 36,185 um\ :sup:`2`). The first plan build with
the arm queues missed by 829 ps (total negative slack 60.6 ns), on these
paths:

* The open and arm ticks of an examined entry were summed after its
  registers and fanned out to the four queues' write data. The walk now
  sums them into the examined entry's registers, in carry-save form with
  the upper blocks picked by the carry.
* The arm stage's comparisons of each head's arm tick with the timebase and
  with the other heads ran as 24-bit subtractions before the pop. They now
  work out the upper half for both borrows of the lower half, and the tie
  test is a plain equality.
* The pop reached the FIFO's counters through its next-state logic. The
  FIFO now works out its next state for both values of the pop and picks
  one at the end.
* The limit of the next walk subtracted the frame starts and then added G.
  The three terms are now summed in one carry-save step.

None of these changes a cycle of the unit's behaviour.

The wrappers keep every array of up to 4,096 bits in flops. Above that,
``jh_ram_1r1w`` takes ``fakeregfile_32x46`` for arrays of up to 32 words and
``fakeregfile_64x64`` for deeper ones, and ``jh_ram_sp`` takes
``fakeram7_2048x39``. The choice rests on the area per stored bit at the
8 and 16 words that the per-context arrays hold:

.. list-table::
   :header-rows: 1

   * - Storage
     - Area (um\ :sup:`2`)
     - Per stored bit at 8 words
     - Per stored bit at 16 words
   * - ``fakeregfile_128x64`` (8.36 x 33.6 um in its LEF)
     - 281
     - 0.55
     - 0.27
   * - ``fakeregfile_64x64`` (8.36 x 28.0 um in its LEF)
     - 234
     - 0.46
     - 0.23
   * - ``fakeregfile_32x46`` (6.08 x 16.8 um in its LEF)
     - 102
     - 0.28
     - 0.14
   * - Flops, 8 words of 512 bits with write enables and read multiplexer
     - 2,346
     - 0.57
     - about 0.57

Deep arrays took ``fakeregfile_128x64`` until layouts of the report and the
soft-bit buffer (``make pnr-unit``) showed that it cannot be routed clean.
Its M4 supply rails end 24 nm from its pin column, so a wire to any pin
beside a rail puts the rail's corner inside that wire's end-of-line
keep-out, and the router left about 110 such violations on every macro. The
rails of ``fakeregfile_64x64`` end 72 nm from the pins. A 128-word array now
takes two 64-word macros, which costs about two thirds more area per bit.
The ``fakeregfile_128x64`` columns of the tables above and the first table's
macro counts predate this change.

The flop figure comes from one synthesis of a plain 8 x 512 flop array with
the script and libraries of ``make synth-unit``, which is not kept as a
target. Flops are no smaller than the large register file at 8 words, so
moving these arrays into flops would have added over 700,000 registers
for no area. The small register file stores a bit in about half the area
of either, at the cost of more macros: 1,616 small macros replace 1,184
large ones in select, the search and the loops. Their rows are still only
a quarter full for the per-context words, because the platform has no
register file shallower than 32 words. This is listed as a known weakness.

The search keeps the segment sums of all three hypotheses for each step in
its step delay and forms acquisition sums only for the hypothesis nearest
the step's strongest cell, after reading them back, in the four stages up
to the one after the decision. Forming them for all three hypotheses before
the delay took 90,240 registers, against 30,848, and a 2,304-bit word in
the delay instead of 2,112 bits, while a segment sum was 22 bits wide.

The search's arithmetic was then cut to what its job needs:

* the peak picks its cell by a magnitude estimate and squares only the
  winner (see Start-of-burst search above), where it squared all 48 cells;
* the segment sums add the twiddle products of two symbols in the stage
  that forms them, where every product had a register;
* the unrounded twiddled sums, the segment sums and the DFTs take the
  widths that their bounds need (32 and 34, 20 and 24 bits), where they
  carried 37, 22 and 26, because a window sample stays within 2^15 and a
  twiddle's two parts add up to at most sqrt(2).

The DFTs keep their registered twiddle products, because summing them in
the same stage missed the clock by 95 ps.

.. list-table::
   :header-rows: 1

   * - ``make synth-unit SYNTH_UNIT=sob``
     - Before
     - After
   * - Registers
     - 620,566
     - 476,326
   * - of which segment sums, DFTs, peak
     - 244,024, 114,744, 126,208
     - 180,968, 106,728, 55,600
   * - Cells
     - 3,721,950
     - 2,471,942
   * - Area (um\ :sup:`2`)
     - 623,172
     - 446,159
   * - Small register files
     - 952
     - 920
   * - Worst slack on ideal clocks (ps)
     - -80.4
     - -109.3

The worst path of both runs on ideal clocks is the window energy sum, whose
RTL did not change. Both meet the clock by the layout estimate of synthesis
(42 and 20 ps). Each twiddled term is summed over half a segment in stage 3
and the hypothesis sums are formed in stage 4, because the sums of eight
terms in one stage missed the layout estimate by 53 ps; that costs 23,536
registers against the single stage.

The window energy was then taken off the critical path without a change of
its arithmetic. A context's energy is read one stage ahead of its update,
through a select decoded from the incoming sample and kept in four copies of
10 bits each, and the update is split at bit 20 with the carry of the low
half registered. The update is written back two stages after the read, which
the spacing of a context's samples (at least 7 cycles) allows. The step
record now leaves the window one cycle after its samples and joins the
segment sums at their stage 1, so a step's latency through the search is
unchanged. The two steps on the way gave -297.8 ps (the read select as one
net of 64 loads) and -74.8 ps (the three-term sum whole). ``make synth-unit
SYNTH_UNIT=sob`` gave, before and after:

.. list-table::
   :header-rows: 1

   * - ``make synth-unit SYNTH_UNIT=sob``
     - Before
     - After
   * - Registers
     - 476,326
     - 477,094
   * - Cells
     - 2,471,942
     - 2,473,479
   * - Area (um\ :sup:`2`)
     - 446,159
     - 446,316
   * - Worst slack on ideal clocks (ps)
     - -109.3
     - -107.7
   * - Total negative slack (ps)
     - -11,710.5
     - -768.7
   * - Negative endpoints
     - 203
     - 34
   * - Layout estimate of synthesis (ps)
     - +20
     - +82

No window endpoint is among the 2,000 worst after the change, so the energy
update has more than 404 ps to spare. The worst path is now the final sum of
the decision's products (``u_new_mul.product`` and ``u_best_mul.product``,
-107.7 ps, against -100.5 ps before), then the metric's ``check_q4``
(-14.3 ps). The whole build was not synthesized with this change.

``make synth-unit`` gave, before and after these two changes:

.. list-table::
   :header-rows: 1

   * - Unit
     - Registers
     - Area (um\ :sup:`2`)
     - Macros
   * - ``select``
     - 103,289 to 103,281
     - 188,843 to 134,770
     - 336 large to 464 small
   * - ``sob``
     - 673,334 to 620,566
     - 778,099 to 623,172
     - 704 large to 952 small
   * - ``loops``
     - 148,774 to 148,766
     - 162,649 to 139,576
     - 144 large to 200 small

Synthesis maps the arrays that the wrappers keep in flops, and every other
register array of the RTL, to flip-flops and multiplexers, so the netlist
that layout reads holds no memory left to infer. The layout flow's limit of
4,096 bits on an inferred memory applies only where that flow synthesizes
the RTL itself, which it does not here. Layout receives the macros as
instances of the three macros above, and its configuration must list the
LEF and Liberty files of all three.
