Design review
=============

The plan was reviewed before design work by reviewers who had no part in
it and worked from the requirements and the plan alone. Each row below is a
fault they showed with a concrete case, the fix the plan took, and the test
or run that now covers it. A later reading of the plan added the second
table.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - 32 entries at ``T = G`` open on the first tick of a frame, so arming
       them ahead of time needs the new bank before the strobe.
     - critical
     - The strobe announces the frame ``FRAME_LEAD`` ticks ahead, banks
       swap at the strobe, and ``A`` is at most ``FRAME_LEAD``.
     - Top-level ``swap`` and ``lockstep``, ``plan_report_lockstep`` and
       ``plan_report_first``.
   * - A record for a rejected entry was due at its open tick and left long
       before the record of an earlier aperture.
     - critical
     - Every record is due ``L`` cycles after its aperture closes. Rejected
       entries get an empty aperture and a context-less slot in the due
       list. Frame-ended entries are due ``L`` after the new frame start.
     - ``plan_report_random1``, ``plan_report_random2``, top-level
       ``rejects``, ``nofree`` and ``random_plan``, the bound control
       checker in every top-level case, proof ``record_order``.
   * - 32 apertures closing on one tick, with one record per cycle on the
       port, gave load-dependent latency.
     - critical
     - Records due in one cycle leave on consecutive cycles in plan order,
       so departure depends on the plan alone.
     - ``plan_report_lockstep`` (64 closes in one cycle), top-level
       ``lockstep``, ``throughput_empty`` and ``rate3_sink``.
   * - A late peak won the max search, ran past the aperture close, and its
       context was reused while still in flight.
     - critical
     - Only arrivals within ``G`` of ``T`` are accepted and the search ends
       at the last such step. The feed flushes past the close and ``L``
       covers flush and drain.
     - Top-level ``edges`` and ``edge_shoulder``, ``sob``, proof
       ``context_once``.
   * - A datapath reset cut a packet in mid-stream and wiped the due list,
       and after ``rst_n`` the walk read an uncommitted bank.
     - critical
     - The datapath reset spares the walk, the report unit and the reader
       side of the soft-bit buffer. Banks carry valid flags cleared by
       ``rst_n``.
     - ``plan_report_reset``, ``out`` and top-level ``datapath_reset``.
   * - A frame start just below the 48-bit wrap made an open tick wrap and
       arm at once.
     - critical
     - Every tick comparison uses the sign of the modular difference.
     - ``plan_report_wrap`` and the three proofs, whose timebase starts
       below its wrap.
   * - Three hypotheses ``Rs/8`` apart and one DFT lost 6.8 dB at a 7%
       offset, about 90% detection over the offset range.
     - critical
     - Hypotheses at 0 and plus or minus ``Rs/16`` and two DFTs each, 48
       cells at ``Rs/128``, at most about 2 dB loss inside 10%.
     - ``sob`` across plus and minus 10% offsets, and top-level
       ``detection`` (4,000 bursts at Eb/N0 2 dB over that range and 4,000
       empty apertures, 1,000 of each at every rate).
   * - The capacity rule left out the arming lookahead, so short
       back-to-back bursts needed three contexts per carrier.
     - major
     - A context is held ``A + 2G + N + L``. The specification gives the
       shortest back-to-back burst for 32 carriers.
     - Top-level ``capacity_min`` (32 carriers back to back at the shortest
       length) and ``capacity_short`` (a guard one tick past the rule, where
       exactly the entries that the control model names find no free
       context), ``nofree`` and ``throughput``.
   * - 32 lockstep bursts of 8,000 symbols needed twice the soft-bit buffer.
     - major
     - Lengths are capped at 4,096 symbols, space is reserved at arming,
       and a burst that cannot reserve is measured but dropped whole.
     - ``out`` and ``out_small`` under backpressure, top-level
       ``throughput_long``.
   * - A strong burst arriving mid-window changed the block-floating scale
       inside the preamble sums.
     - major
     - Select outputs full precision, every window sample carries its own
       exponent, and the correlator sums in one absolute scale.
     - ``sob`` level steps, top-level ``strong_neighbour``.
   * - Eight contexts at one sample per 10 cycles give 0.8 samples per
       cycle against 0.768, and an update read from a macro did not fit.
     - major
     - Loop state in flops, power-of-two gains, slicer thresholds scaled by
       the gain. The hold buffer and ``L`` cover the slow backlog.
     - ``loops`` and ``loops_quality``, top-level ``throughput``.
   * - At 2 Msym/s a bin sample had to pass the NCO and three half-bands
       within one 8-cycle frame.
     - minor
     - A half-band output waits in the context as a pending sample and
       enters the next stage one frame later.
     - ``select_chain`` and ``select_full`` at 2 Msym/s.

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A 16 Msym/s burst 10% off frequency passes the receive filter before
       its offset is removed, so the folded response is not flat and leaves
       ISI near -20 dB.
     - major
     - The loops' own matched filter, listed again in the review of the
       matched-filter change below.
     - Unit ``loops_offset``, top-level ``offset_isi``.
   * - Back-to-back 16QAM bursts of 4,096 symbols on 32 bins reserve the
       whole 32,768-word buffer, so every second burst is dropped.
     - major
     - The buffer holds 65,536 words, enough for 64 such reservations.
     - ``out`` and top-level ``throughput_long`` in the QPSK form. The
       16QAM and 8PSK forms wait for those modulations.
   * - With ``A`` close to ``FRAME_LEAD``, entries opening in the last part
       of a frame were reported as frame ended when the strobe swapped the
       banks.
     - major
     - The old bank keeps being armed after the strobe for every entry that
       opens before the new frame start, and stays write protected until
       then.
     - Top-level ``frame_end`` and ``plan_report_drain``.
   * - A strong burst half a symbol outside the aperture was accepted on the
       shoulder of its peak at the last eligible step.
     - major
     - One further half-symbol step beyond each edge is evaluated and takes
       part in the max search. A maximum outside the range is a miss.
     - Top-level ``edge_shoulder`` and ``sob``.
   * - Loading the timer in traffic moved every stored open, close and due
       tick far from the timer, and no context was released for minutes.
     - critical
     - Scheduling runs on a free timebase that is never loaded. Host time is
       that timebase plus an offset, which only the host sees.
     - Top-level ``host_time`` against ``host_time_base``.
   * - An out-of-order entry examined just before its open tick was accepted
       but could not be armed in time.
     - major
     - An entry with fewer than ``ARM_MIN_LEAD`` ticks left before its open
       tick is rejected as late.
     - Top-level ``arm_lead`` and ``plan_report_lockstep``.
   * - With apertures back to back on every bin the DC estimate, which
       holds while any aperture is open, never updates, so a DC step at the
       ADC stays in bin 0 and a burst there loses its MER.
     - major
     - DC removal keeps updating while apertures are open.
     - Top-level ``dc_busy``.

Review of the matched-filter change
-----------------------------------

Moving the soft-bit matched filter behind acquisition changed the
architecture, so the plan was reviewed again in the same way.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A 16 Msym/s burst 10% off its planned carrier reaches 0.7 Rs, where
       the RRC at the planned carrier is falling. After the loops remove
       the offset the folded response is not flat, and the soft bits keep
       ISI near -20 dB (MER about 16.4 dB for 20 dB in). A model that
       copies the chain hides it.
     - critical
     - Select also delivers its half-band output before the RRC, the hold
       buffer keeps it, and each pipe of the loops derotates it with the
       acquired phase and frequency and applies select's interpolating RRC
       at the acquired timing before the loop engine.
     - Unit ``loops_offset`` (20 dB bursts at and across the full offset,
       MER of the pooled symbols at least 19.5 dB for each group).
       Top-level ``offset_isi`` and ``throughput``, and the model checks
       (``model``).
   * - Eight contexts of one pipe with the same timing all emit in 96 of
       every 125 frames, one output per cycle, where the filter budget
       assumed 0.77.
     - major
     - The filter is built for one output per cycle per pipe, with one
       interpolating RRC per pipe (64 real products) and a buffer of four
       outputs per context in front of the engine.
     - Unit ``loops_peak`` (outputs on 32 consecutive cycles, no symbol
       lost, no filter stall). Top-level ``pipe_peak`` and ``throughput``,
       and ``make synth-unit SYNTH_UNIT=loops``.
   * - The acquisition sums were plain 8-symbol segment sums, which lose
       12.5 dB at 10% offset before acquisition sees them.
     - major
     - The search forms the sums under the hypothesis nearest the winning
       cell, derotated inside each segment exactly as the DFT input, so the
       loss at 10% offset is at most 1.3 dB. Acquisition follows the
       residual of that derotation and takes the offset pulse's timing
       curve, on-time gain and window share from tables by cell.
     - ``sob`` (offsets over plus and minus 10% with both ends, timing over
       plus and minus half a symbol, at Es/N0 10 dB and Eb/N0 2 dB, the sums
       bit for bit against the model and their coherent gain checked),
       ``acq`` (every estimate against the truth at both Es/N0 points),
       top-level ``accuracy`` and ``low_snr``.
   * - The matched filter's half span was taken as 500 cycles at 2 Msym/s.
       It is 16 wideband samples, about 1,000 cycles, plus the fine
       interpolator's samples, so a 2 Msym/s burst at the late edge was
       released about 800 cycles before its tail was processed.
     - critical
     - A context is released at a drain time per rate and max-search length,
       worked out from the feed, select, the matched filter's delay behind
       real time and the tail of the chain. Every unit asserts that it has
       nothing of a context in flight at its release.
     - Top-level ``edge_late_2m`` with the release assertions bound,
       ``plan_report_release`` (releases at every rate and at max searches
       of 0, 8 and 255, cycle by cycle against the model), and the proof
       ``record_order`` (no record leaves before its context's release).
   * - With the record holding its context until departure, 32 carriers of
       back-to-back 128-symbol bursts at 16 Msym/s needed about three
       contexts per carrier at each seam.
     - critical
     - The context is released at its drain time and the report keeps the
       measurements in a record store of 256 slots until the record
       departs. The hold is ``A + 2 G + N + DRAIN``. At 16 Msym/s with the
       default configuration the shortest back-to-back length this admits is
       134 symbols, not 128, as the specification states.
     - Top-level ``capacity_min`` and ``capacity_short``,
       ``plan_report_release`` (a context taken in its release cycle and an
       entry refused one cycle earlier), ``plan_report_store_full`` (a
       16-slot store refusing entries while contexts are free).
   * - The plan said a record that shares its due cycle with no other always
       leaves exactly ``L`` after its close, but a record due a few cycles
       after 32 same-cycle records still waits for them.
     - minor
     - The specification states the true rule: a record leaves ``L`` after
       its close unless records due earlier or in the same cycle are still
       leaving, and software computes every departure from the plan.
     - Top-level ``lockstep_lone`` and the control model's departure check
       in every top-level case, ``plan_report_lockstep_lone``.

Review of the per-rate lookahead
--------------------------------

Arming each rate at its own lookahead, so that 32 carriers of
back-to-back 128-symbol bursts fit at 16 Msym/s, changed the architecture
again, and the plan was reviewed once more. The capacity rows of the
first review and of the matched-filter review are superseded by these.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - With the plan ordered by arm tick and the walk leaving the old bank
       at the strobe, a 16 Msym/s burst opening in the last
       ``FRAME_LEAD - A(3)`` ticks of a frame, one that spans the boundary
       among them, had its arm tick after the strobe and was reported frame
       ended. Mixed-rate entries of the old and new banks also interleave
       in arm order near the frame start, which one pointer cannot walk.
     - critical
     - The walk still examines in tick order at ``A_max = A(0)``, so the
       swap and the draining of the old bank are as before. An examined
       entry waits in the arm queue of its rate (64 deep), and the arm
       stage takes the earliest due head, one per cycle, at
       ``open - A(r)``. A full queue rejects the entry as no free context,
       which only a plan past capacity at that rate reaches. Waiting
       entries hold record slots, so the store counts them (320 needed,
       512 built), and the report's due list breaks ties on frame and
       index because arms no longer come in plan order.
     - ``plan_report_arm_order`` (a spanning 16 Msym/s burst armed after
       the swap, old- and new-bank entries of four rates armed out of plan
       order, equal arm ticks in and out of tick order),
       ``plan_report_queue_full`` (65 entries in one queue window, 64 on
       one arm tick), the proofs ``context_once``, ``record_order`` and
       ``atomic_swap`` with mixed rates and the arm queues, and the arming
       margin proved in ``context_once`` and asserted in every simulation.
       Top-level ``swap_mixed`` (a spanning 16 Msym/s burst and mixed
       rates on both sides of the frame start), ``arm_order`` and
       ``queue_full``, against the control model of the per-rate
       lookahead, which pass.
   * - The plan put ``A(3)`` at about 13 symbol periods, while its own
       definition (history plus the arming of 64 entries on one arm tick)
       gave 15 to 18 with the RRC's full span, and the 2 Msym/s figure of
       160 bin frames only fits the RRC's half span.
     - major
     - One history rule gives every lookahead: select's start history
       ``H(r)`` (the RRC's 15 samples before output 0 and the half-band
       delays, less the channelizer's delay) plus 64 cycles of arming,
       ``A(r) = 16 H(r) + 128`` = 2,688, 1,216, 512 and 176 ticks. At
       16 Msym/s a 128-symbol burst admits a guard of up to 1,260 ticks
       with the default max search, and 128 symbols fit on 32 carriers at
       every rate. Select checks at elaboration that the package's
       lookahead matches its history.
     - Unit ``select_lookahead`` (every rate armed at ``A(r)``, at
       ``A(r) - 135`` and at the least lead select needs, outputs equal to
       a model with 64 more frames of history). Top-level ``capacity_min``
       at 128 symbols with a 64-tick guard and with the largest guard the
       rule admits (``capacity_min_guard``), ``capacity_short`` one tick
       past it, and ``arm_shared_16m`` and ``arm_shared_2m`` (64 entries
       on one arm tick, the last one's fields against the signal model),
       against the control model of the per-rate lookahead, which pass.

Review of 8PSK and 16QAM
------------------------

The plan's part for 8PSK and 16QAM was reviewed in the same way before its
design work. The buffer size had already been fixed in the specification.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The plan's memory table still gave 32,768 soft-bit words. At that
       size 32 back-to-back 16 Msym/s carriers of 4,096-symbol 16QAM bursts
       (1,008 words each) hold 32,256 words, every next reservation fails,
       and every second burst is dropped with an idle sink.
     - critical
     - The plan gives 65,536 words of 128 bits, enough for 64
       reservations of 4,096 16QAM symbols, as the specification does.
     - Top-level ``buffer_16qam`` with real 16QAM bursts, and
       ``throughput_16qam_4096`` at the longest length with an always-ready
       sink and no drop (outside CI).
   * - The frequency target at 16QAM was set against the data-aided bound.
       At Es/N0 10 dB about 22% of 16QAM decisions are wrong, the
       decision-directed detector's slope falls to about 0.33 and even an
       ideal estimator lands near 2.3 times that bound in RMS. One gain set
       for every modulation also runs 16QAM at about 0.58 of its design
       bandwidth.
     - major
     - The model's bound is the Cramér-Rao bound of the actual observation
       (known preamble and equiprobable unknown data of the burst's
       modulation), computed numerically, and the factor of 2 is on RMS.
       Gains come per modulation, and the model shows its margin at every
       modulation before the RTL follows it.
     - The model's own check of its bound against the data-aided one for
       QPSK (``make test-model``), its design figures per modulation and
       length (``dv/model/gains_design.py``), and the accuracy cases per
       modulation (``make test-accuracy-qpsk``, ``-8psk`` and ``-16qam``).
       The model misses 2 times the bound for 8PSK and 16QAM from 240
       symbols on, which the known issues list.
   * - Three gain stages switched at fixed symbol counts give a frequency
       report whose variance stops falling once the burst outlasts the
       loop's memory, while the bound falls as the cube of the length, so
       one set of stages serves a band of lengths about 8 wide against the
       32 of the legal range.
     - major
     - Each burst's stages are set at arming from its modulation and
       length: switch points at fixed fractions of its data symbols, and
       stage 0 shifts from a host table by modulation and
       ``floor(log2(length))`` whose reset values the model designs with
       the same rule.
     - The accuracy cases at 128, 240, 512 and 4,096 symbols for every
       modulation (``accuracy_<modulation>_<length>``), and the loops unit
       case ``loops_classes``, which arms every length class and modulation
       and checks the switch symbols and shifts taken.
   * - The plan gave the 16QAM sign bit's LLR as proportional to the
       component. The max-log form is proportional to ``y`` only for
       ``abs(y)`` up to ``2d`` and to ``2 (y - d sgn(y))`` beyond, so an
       outer point came out 25% low.
     - minor
     - The specification gives the piecewise form, and the inner and outer
       bit's ``2d - abs(y)``, which was already exact.
     - The demapper unit test (``demap``) over the full input range of
       every modulation against an exact max-log reference, saturation
       included.

Findings from the corner cases
------------------------------

These rows were not found by a review. They come from measuring a failing
corner case stage by stage against an ideal receiver on the same samples
(``make stages STAGE_CASE=<case>``, which runs
``dv/tests/measure_stages.py`` on a run with the testbench's stage probe).

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The strong bursts of ``hop_strong_16m`` and ``hop_strong_2m``
       (Es/N0 35 dB, 10% off their plan) read 2.2 to 3.9 dB below the
       model. Bins, wideband samples and matched filter were within 1.1 dB
       of the ideal filter, but acquisition's frequency was off by 1.1e-4
       to 3.5e-4 cycles per symbol where the model's was within 5e-5. The
       offset pulse turns the preamble's segment sums by amounts that
       follow the delay, which biases the segment slope and the phase
       carried back to symbol 0. At 16 Msym/s the data started about
       0.08 rad off, the first 64 symbols came out at 26 to 27 dB and the
       carrier loop took hundreds of symbols to pull the frequency in.
     - major
     - Acquisition removes the estimators' noiseless frequency and phase
       error, from a generated table by ``|freq_cell|`` and ``tau``. The
       strong bursts' frequency error fell to at most 2.5e-5 and their
       readings rose by 1.0 to 2.3 dB.
     - Unit ``acq`` (group at Es/N0 35 dB and plus and minus 10%, phase and
       frequency against the truth), top-level ``hop_strong_16m`` and
       ``hop_strong_2m``.
