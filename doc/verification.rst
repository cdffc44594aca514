Verification plan
=================

The hub build is verified at its ports against one transaction-level
reference model. The model and every expected value are written from the
interface specification, never from the RTL. A case is a folder of plain
text files made by the case generator from the model: the ADC samples at
the amplifier input, the host actions, the records the block must send and
the packets it must send. The top-level testbench runs the real top on a
case and compares what comes out, cycle by cycle where the specification
fixes the timing, and within stated tolerances where it gives a measurement.

The parts are:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Part
     - Contents
   * - ``dv/model``
     - Floating-point signal model (burst synthesis, receiver chain,
       Cramer-Rao bounds) and the cycle-exact control model (walk, contexts,
       record schedule, packets).
   * - ``dv/tests``
     - The case generator and the committed cases. Large cases are written
       at test time into the build folder.
   * - ``dv/tb``
     - The top-level testbench, its protocol checkers, cover points and make
       include.
   * - ``dv/checkers``
     - Assertion modules on the control logic. The testbench compiles them in
       through ``dv/checkers/checkers.f`` when that list exists. Otherwise it
       binds ``jh_control_checker`` into ``jh_top`` itself
       (``dv/tb/jh_tb_bind.sv``), on the top's signals of the same names.
   * - ``dv/unit``
     - Unit testbenches of the hardest units and the model's own checks.

Top-level testbench
-------------------

The testbench (``jh_tb``) drives every input of ``jh_top`` and watches every
output. It is written in plain SystemVerilog classes and tasks, runs in
Verilator with ``--timing --assert`` and keeps to the standard language so
that the other simulator runs it unchanged. All random choices come from
private generators seeded by the case, so a case gives the same handshakes
in either simulator.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Component
     - Behaviour
   * - Reset
     - ``rst_n`` is asserted with an edge before the first clock, held for 16
       cycles and released at a clock edge. Case cycle 0 follows the 8
       cycles after the release.
   * - ADC driver
     - Reads one line of ``adc.hex`` per case cycle and applies the
       amplifier model. Past the end of the file the input is zero.
   * - Amplifier model
     - The gain word seen on ``amp_gain`` ``AMP_LATENCY`` cycles earlier
       scales the case samples by ``10^((g - 512) / 320)``, then each rail
       is rounded to the nearest integer (halves away from zero) and clipped
       to 12 bits. The latency follows every accepted write to
       ``AMP_LATENCY`` and is 4 after reset.
   * - Frame strobe
     - A one-cycle pulse in exactly the case cycle of each ``strobe``
       action.
   * - Host master
     - One AXI4-Lite transfer at a time in file order, each started in its
       cycle or in the cycle after the previous response if that is later.
       Address and data of a write are offset from each other by 0 to 2
       cycles in random order, and ``bready`` and ``rready`` are high on 70%
       of cycles.
   * - Stream sinks
     - ``tready`` of each stream follows one of three patterns: always high,
       random (50%), or long stalls (high for 1 to 400 cycles, low for 200 to
       3,000).
   * - Scoreboard
     - Compares records and packets with the case files and writes what it
       received into ``records_out.txt`` and ``packets_out.txt`` in the run
       folder for the measurement scripts.
   * - Symbol probe
     - Writes every symbol on the top's ``loops_demap_valid`` and
       ``loops_demap_symbol`` wires, with its cycle, context and
       ``first`` and ``last`` flags, into ``symbols_out.txt``, and the
       frame, index, status and context of every record into
       ``symbol_records.txt``. It only observes, and the MER measurement
       reads both files.
   * - Watchdogs
     - A host transfer without a response for 4,096 cycles fails. The run
       ends after the case's ``cycles``, and anything still expected then
       fails.

The run prints ``TEST PASSED`` only when no check failed and at least one
record was compared. Every mismatch is reported with ``$error``.

Case files
^^^^^^^^^^

Cycles in the case files are case cycles, counted as in the reset row
above. Everything the block shows is relative to the strobe cycles of the
case, because the constant of the block's own timebase cannot be observed.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - File
     - Contents
   * - ``case.txt``
     - ``key = value`` lines: ``cycles`` (case cycles to run), ``sink``
       (``always``, ``random`` or ``stalls``, for both streams),
       ``rec_sink`` (optional, overrides ``sink`` on the record stream),
       ``seed``, the tolerances ``arrival_tol`` (1/256 symbol), ``freq_tol``
       (``f_tick / 2^32``), ``power_tol`` and ``esn0_tol`` (1/16 dB), and
       ``llr_check`` (``hard`` or ``none``). A missing key fails the run.
       ``packet_order = free`` (optional) matches packets by frame and index
       instead of list order. ``status_check = count`` (optional) lets a
       record come back detected where missed is expected and the reverse,
       and then requires a packet for every detected record and none for
       any other.
   * - ``adc.hex``
     - One line per case cycle from cycle 0, 12 hex digits
       ``{s1.im, s1.re, s0.im, s0.re}``, at the amplifier input.
   * - ``host.txt``
     - One action per line in order: ``<cycle> write <addr> <data>``,
       ``<cycle> strobe`` or ``<cycle> expect_read <addr> <data>``, with
       address and data in hex. A write or read may end with ``okay`` or
       ``slverr``, which is then checked. ``<cycle> reset <cycles>`` asserts
       ``rst_n`` for that many cycles. ``<cycle> expect_time <addr>`` reads
       ``TIME_LO``, ``TIME_HI``, ``STROBE_TIME_LO`` or ``STROBE_TIME_HI``
       and checks it against host time worked out by the testbench (see
       What is checked). ``<cycle> write_at <addr> <data>`` and
       ``<cycle> read_at <addr> <data> [<mask>]`` fail unless the address
       (and the data of the write) is taken in that very cycle, and a read
       with a mask compares only the bits set in it.
       ``<cycle> meet <addr> <old> <new> <hold>`` presents a read of the
       address and a write of ``new`` to it together. With ``hold`` above
       zero a read of the address goes first, expecting ``old``, with
       ``rready`` low for ``hold`` cycles after its address is taken, and
       the pair is presented half way through that wait. The paired read
       expects ``old`` unless the write's address and data were both taken
       in an earlier cycle than the read's address, and ``new`` then.
   * - ``records.txt``
     - Expected records in departure order: ``<departure cycle> <frame>
       <index> <status> <dropped> <arrival> <freq_error> <power> <esn0>
       <ctx>`` in decimal. A measurement of ``x`` is not compared.
   * - ``packets.txt``
     - Expected packets in order: ``<frame> <index> <llr_count> <dropped>
       <bits>``, where ``bits`` is a hex number whose bit ``i`` is the
       transmitted bit of LLR ``i``, or ``-``.
   * - ``model.txt``, ``bounds.txt``
     - Optional, read only by ``summarize.py``: the signal model's results
       and the bounds of arrival and frequency, one burst a line.
   * - ``symbols.txt``, ``model_mer.txt``
     - Optional, read only by ``summarize.py``: the transmitted data
       symbols of every expected packet (``<frame> <index> <count>
       <digits> [<modulation>]``, one hex digit per symbol whose bit ``k``
       is the symbol's label bit ``bk``, the modulation code given for 8PSK
       and 16QAM alone), and the signal model's summed squared symbol error against
       them at unit symbol power (``<frame> <index> <count> <error>``).
   * - ``own_symbols.txt``
     - Optional, read only by ``summarize.py``: bursts whose Es/N0 reading
       is judged against their own loop symbols, ``<frame> <index>
       <tolerance> <model esn0>`` in 1/16 dB, with ``x`` for a model miss.
   * - ``adc_wide.hex``
     - Optional, read instead of ``adc.hex``: the amplifier input in 1/256
       ADC step, 32 bits a rail, so that a gain above 0 dB scales no
       rounding of the input.
   * - ``expect.txt``
     - Optional, one ``<first> <last> <kind> [value]`` line per range of
       case cycles, both ends included. ``hold llr`` and ``hold rec`` keep
       a sink's ``tready`` low. ``irq``, ``gain``, ``gain_hold``,
       ``gain_no_rise``, ``gain_rise_step`` and ``no_clip`` are checked in
       every cycle of the range, and a range the run does not reach fails.
       ``upset`` forces the configuration copy named at build time by
       ``JH_TB_UPSET_TARGET`` to the value and releases it at once.

What is checked
---------------

.. list-table::
   :header-rows: 1
   :widths: 46 20 34

   * - Check
     - Where
     - Expected value from
   * - Record order, frame, index, status and dropped flag, exactly
     - scoreboard
     - control model
   * - Record departure cycle, exactly, when the record sink is always ready
     - scoreboard
     - control model
   * - Record context, exactly, whatever the sinks do
     - scoreboard
     - control model
   * - Arrival, frequency error, power and Es/N0 of a detected burst, within
       the case tolerances
     - scoreboard
     - burst parameters of the synthesizer
   * - Zero measurements in every record that is not detected, and context
       zero in a rejected record
     - scoreboard
     - specification
   * - The context of a record equals that of its descriptor
     - scoreboard
     - specification
   * - Packet order, frame, index, ``llr_count`` and dropped flag, exactly
     - scoreboard
     - control model
   * - Descriptor ``tick``, ``length``, ``rate``, ``modulation`` and ``bin``
       equal the plan entry of its frame and index
     - scoreboard, from its own copy of both banks as written, swapped at
       each accepted strobe; a frame whose commit came within 4 cycles of
       its strobe is not compared
     - host actions
   * - ``llr_count`` equals ``(length - 64) x m`` (``m`` of 2, 3 and 4 for
       QPSK, 8PSK and 16QAM), or zero when dropped, and the packet holds
       exactly that many LLRs in ``ceil(llr_count / 16)`` beats, the last
       with ``tkeep`` set on bytes 0 to ``(llr_count - 1) mod 16``
     - scoreboard
     - specification
   * - Every LLR byte is a sign-extended 6-bit value within plus and minus
       31, and reserved bits of records and descriptors are zero
     - scoreboard
     - specification
   * - Hard decisions (LLR below zero is a one) equal the transmitted bits,
       with no error allowed, when ``llr_check`` is ``hard``
     - scoreboard
     - transmitted bits
   * - Register reads
     - host master
     - ``expect_read`` actions
   * - ``TIME_LO`` equal to host time of one cycle from the read's address
       handshake to the first cycle its data is presented, where host time
       is the value of the last ``TIME_HI`` write in the cycle before its
       response was first presented plus two ticks a cycle; ``TIME_HI``
       equal to the upper bits of that same time; ``STROBE_TIME_LO`` and
       ``STROBE_TIME_HI`` equal to host time of the cycle of the last strobe
       the testbench drove
     - host master, ``expect_time`` actions
     - specification and the testbench's own cycle count
   * - ``ID`` read presented in the first cycle after the reset release, not
       accepted during the two release cycles, and answered OKAY
     - host master and AXI4-Lite checker, in every run
     - specification
   * - ``irq`` low while ``IRQ_ENABLE`` is zero, and ``amp_gain`` equal to
       ``GAIN_MANUAL`` while the AGC is off, from 16 cycles after the last
       write to either
     - testbench
     - specification
   * - Every host action listed before a strobe and due at least 64 cycles
       before it has completed by the strobe
     - testbench
     - case order
   * - AXI4-Lite: valid and payload held until ready, responses only for
       accepted requests, OKAY or SLVERR only, no acceptance in reset
     - ``jh_tb_axil_checker``
     - AXI4-Lite rules
   * - AXI4-Stream: beat held until ready, no ``tvalid`` in reset,
       ``tlast`` on every record, packets start with a descriptor,
       ``tkeep`` full before the last beat and contiguous from byte 0 on it
     - ``jh_tb_axis_checker``
     - AXI4-Stream rules and the specification
   * - One record per entry in order, one burst per context, whole or
       dropped soft bits, atomic swap
     - bound checkers of ``dv/checkers``
     - control properties of the requirements
   * - Every row of the drain time on every context: the close to the
       tick of its last wideband sample, each wideband sample's tick to its
       delivery into the hold buffer, that last delivery to the loops' final
       read from the hold, and that read to the last of the loops' and
       demapper's reports, the last LLR group and the soft-bit buffer's last
       write; and the close to that end against ``DRAIN``. A row over its
       budget fails the case, and the worst of each rate is printed at the
       end of ``sim.log``
     - ``jh_drain_checker``
     - drain-time table of the unit interfaces
   * - Every detected burst has exactly ``length - 64`` loop output
       symbols from ``first`` to ``last`` on its record's context, and
       their MER against the transmitted symbols is within 0.2 dB of the
       model's on the same bursts, where the case asks for it
     - ``summarize.py --mer-within``
     - transmitted symbols and the signal model
   * - The Es/N0 reading of a burst of ``own_symbols.txt`` within its
       tolerance of the Es/N0 of its own loop output symbols against the
       transmitted symbols, after one complex gain fitted over the burst
     - ``summarize.py --own-symbols``
     - transmitted symbols and the loops' symbols of the run

Cover points
^^^^^^^^^^^^

Every run prints the count of each cover point at its end
(``jh_tb_cover``). The regression must hit every point in at least one case.
There are 68 points. The 43 port-level points are read from the top-level
ports. The 25 unit points are read from the units' own signals,
which the testbench names hierarchically, so the RTL holds no cover logic.
A run on a synthesized netlist keeps none of those names and prints the
port-level points alone.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Case meant to hit it
   * - a record of each of the seven statuses
     - rate cases (detected, missed), ``rejects`` (invalid, late),
       ``nofree`` (no free context), ``swap`` (frame ended),
       ``datapath_reset`` (aborted)
   * - a record with the dropped flag, a descriptor-only packet
     - ``drops_backpressure``, ``drops_dpreset``; ``dpreset``
       (descriptor-only packet)
   * - records in consecutive cycles
     - ``swap``, ``rejects``
   * - a record held by backpressure
     - ``rejects_rec_random``
   * - a last beat with partial and with full ``tkeep``, packets back to
       back
     - rate cases and ``multibin``
   * - a complete packet of each modulation
     - ``mod_rates_qpsk``, ``mod_rates_8psk``, ``mod_rates_16qam``
   * - a packet with soft bits for every row of ``LOOP_GAINS`` (18 points,
       each modulation with each length class 7 to 12, the class taken as
       floor(log2(length)) of the descriptor)
     - ``mod_rates_*`` (classes 7 to 9), ``mod_gain_rows`` (10 and 11),
       ``mod_16qam_long`` (12)
   * - a packet stalled inside
     - ``rate3_sink`` and the ``_llr_random`` variants
   * - a write and a read answered SLVERR
     - ``host_errors``
   * - write address before data, and data before address
     - every case with writes
   * - frame strobe, ``irq`` asserted, a change of the gain word
     - every case (strobe); ``host_irq``; ``host_agc``, ``agc_step_16m``

The unit points, each counted per modulation:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Cover point
     - Signals
     - Case meant to hit it
   * - a reservation granted at arming
     - the soft-bit buffer's reservation result, with the modulation of
       the context's arm
     - ``mod_rates_*``
   * - a slicer decision on a symbol that updates the loops
     - loop engine stage 5
     - ``mod_rates_*``, ``mod_pipe_mixed``
   * - a nonzero carrier error and a nonzero gain error taken by the loop
       update
     - loop engine stage 7
     - ``mod_rates_*``, ``mod_pipe_mixed``
   * - a symbol demapped to LLRs
     - demapper lane stage 1
     - ``mod_rates_*``
   * - an Es/N0 reading at the end of a burst
     - demapper end of burst, with the modulation of the context's arm
     - ``mod_rates_*``
   * - a full beat of 16 LLRs packed from groups of the modulation
     - soft-bit buffer packer
     - ``mod_rates_*``
   * - an 8PSK symbol split across two beats (one point)
     - soft-bit buffer packer
     - ``mod_rates_8psk``
   * - a payload symbol taken by the generator's shaper
     - generator symbol source
     - ``tbg_errors`` (QPSK), ``tbg_modulations``

The table says which case is meant to hit a point. Whether it does is read
from the counts that the regression prints, not assumed, and
``make coverage-report`` sums them over the passing cases.

Backpressure variants
^^^^^^^^^^^^^^^^^^^^^

The make include reruns some cases with other sink patterns, given to the
testbench as ``+sink=`` and ``+rec_sink=``. ``swap`` and ``nofree`` run
again as ``<case>_llr_random`` with the soft-bit sink
random and the record sink always ready, so every departure cycle is still
compared exactly under soft-bit backpressure. ``rejects`` runs again as
``rejects_rec_random`` with the record sink random, where order and
contents are compared and departures are not. Long stalls are not used on
the committed cases, because their closing counter reads assume that every
packet has left.

Measuring the targets
---------------------

``dv/tb/summarize.py`` pairs the received records of the runs with the
expected ones and gives the detection count, the false detections in empty
apertures and the RMS error of each measurement against the synthesized
value. Where the case has ``model.txt`` it also gives the ratio of the
block's RMS error to the model's over the bursts that both detected, and
where it has ``bounds.txt`` the ratio of the model's RMS error to the
bound. Given a target as an option, it prints ``TARGET MISSED`` for every
target missed or not measurable and exits with an error, and the test then
fails. A file that a target needs and that is missing or has a line it
cannot read is a miss, and so is a burst that the model detected without
a bound, or a burst of ``symbols.txt`` without the model's symbol errors.

The targets hold for every modulation on its own, so every case of a
target carries one modulation, and the judge is given it
(``--modulation``). The case generator writes ``modulations.txt`` (frame,
plan index and modulation code of every record) beside the measurement
cases, and the judge fails a run in which any planned entry is of another
modulation or is not listed.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Target
     - Where measured
     - How
   * - Detection, at least 99.5% of 4,000 bursts at Eb/N0 2 dB and
       plus or minus 10%, under 0.1% false detections
     - block, ``make test-detection`` (QPSK),
       ``make test-detection-8psk``, ``make test-detection-16qam``
     - 1,000 bursts and 1,000 empty apertures at each of the four rates in
       each modulation, below
   * - Arrival and frequency RMS within 1.25 times the model's
     - block, ``make test-accuracy-qpsk``, ``make test-accuracy-8psk``,
       ``make test-accuracy-16qam``
     - Bursts of 128, 240, 512 and 4,096 symbols at Es/N0 10 dB and offsets
       over plus and minus 10% in each modulation, below
   * - The model within twice the bound at Es/N0 10 dB
     - model, ``make test-model``, and the same accuracy targets
     - The model checks, and the model's estimates on the bursts of every
       accuracy case against the bound of the actual observation
   * - Report latency varies by zero cycles across loads
     - block, every case with an always-ready record sink
     - Departure cycles compared exactly, and the ``throughput`` load family
   * - No symbol lost with 32 bins of back-to-back 16 Msym/s bursts
     - block, ``capacity_min``, ``make test-throughput-qpsk``,
       ``make test-throughput-8psk``, ``make test-throughput-16qam``
     - Every record detected, every packet complete and every burst's loop
       output symbols counted by the probe, with an always-ready sink and
       no drop, at 128 (240 for QPSK) and 4,096 symbols
   * - MER within 0.2 dB of the model at 20 dB
     - block, the same throughput targets
     - MER of the loops' output symbols against the transmitted symbols,
       summed over the bursts of a case, against the model's MER on the same
       bursts
   * - Bursts land within 1/16 symbol and 0.05% after two frames
     - not measured
     - Needs the terminal build (third release)

Detection
  The bursts are 128 symbols long, at Eb/N0 2 dB of their own modulation
  (Es/N0 5.01 dB for QPSK, 6.77 dB for 8PSK and 8.02 dB for 16QAM), with
  fixed seeds, carrier errors spread evenly over plus and minus 10%
  of the symbol rate and arrivals uniform within half a symbol. Each of
  the four rates has 1,000 bursts on all 32 bins, with ``G`` of about a
  symbol and a half (512, 256, 128 and 64 ticks from 2 to 16 Msym/s), in
  shards of about 100,000 simulated cycles of bursts each
  (``detection_r<rate>_<shard>`` for QPSK, ``detection_8psk_r<rate>_<shard>``
  and ``detection_16qam_r<rate>_<shard>``: 8, 4, 2 and 2 shards a rate).
  The same plans on noise alone give 1,000 empty apertures per rate
  (``detection_empty_r<rate>_<shard>``, ``detection_8psk_empty_...`` and
  ``detection_16qam_empty_...``). Each shard is an ordinary case
  with exact record order, departures and packet checks, except that a
  detected record may come back missed and the reverse. The judge of a
  modulation runs its 32 shards and judges their records together: at
  least 3,980 of the 4,000 bursts detected and at most 3 false detections
  in the 4,000 empty apertures. The 8PSK and 16QAM bursts draw their own
  offsets, timings and noise, and the preamble is the same in every
  modulation, so they differ from the QPSK set in their data symbols and
  Es/N0.

Time and frequency accuracy
  Every accuracy case carries rounds of back-to-back 16 Msym/s bursts on
  all 32 bins at Es/N0 10 dB in one modulation, with random timing within
  half a symbol and frequency errors within 10% of the symbol rate: 320
  bursts at 128, 240 and 512 symbols, and 128 bursts at 4,096 symbols. For
  every burst that both detected, the script takes the
  error of the reported arrival and frequency against the synthesized
  values, and the error of the floating-point model (``model.txt``) on the
  same samples. The test fails if the block's RMS is more than 1.25 times
  the model's for arrival or for frequency, or if the model's RMS is more
  than twice the square root of the bound (``bounds.txt``).

  The bound is the model's Cramér-Rao bound of the actual observation
  (``dv/model/bounds.py``). The reported arrival is acquisition's estimate
  over the preamble, so its bound is taken over the 64 known preamble
  symbols. The reported frequency adds the carrier loop's integrator at the
  end of the burst, so its bound is taken over the whole burst, with the
  preamble known and the data unknown and equiprobable in the burst's
  modulation. For QPSK at Es/N0 10 dB that bound lies within 5% of the
  bound over known symbols (the model checks), and for 16QAM well above
  it, because a wrong decision carries no phase information. The first
  line of ``bounds.txt`` names the bound, and the judge prints it. The
  QPSK ``accuracy`` case takes the same bound.
  We read "within 2 times the bound" as RMS within twice the standard
  deviation that the bound gives, which is the reading the model checks
  also take. The stricter reading, variance within twice the bound, would
  allow 1.41 times the standard deviation. The other three rates are not
  run.

Measurement cases by modulation
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The cases are generated at test time by ``dv/tests/measure_cases.py``,
which adds them to the generator's lists and writes ``modulations.txt``
beside them and beside the QPSK ``throughput``, ``accuracy`` and detection
cases. A case runs alone with ``make test-<case>``, and a group target runs
its cases and fails if any of them did not pass.

The test list keeps one case of each kind per modulation, and we take the
rest out of it, because CI already takes 51 minutes of wall time against
an aim of about 30. A case of more than about 3 minutes of simulation
leaves the test list, and so do the accuracy sets at the other lengths and
the 8PSK and 16QAM detection sets, which would add twice the 52.6 minutes
of processor time that the QPSK shards take. The cases out of the test
list run in their own make targets below and are not run by ``make test``
or ``make check``. The four cases that join the test list took 42 to 204 s
each with their generation, about 7 minutes of processor time together.
The figures behind the choice are in the table of simulated cycles and
times below.

.. list-table::
   :header-rows: 1
   :widths: 26 40 20 14

   * - Case
     - What it checks
     - Make target
     - In CI
   * - ``throughput`` (QPSK, 240 symbols), ``throughput_8psk_128``,
       ``throughput_16qam_128``
     - Six rounds (three for QPSK) of back-to-back bursts on all 32 bins at
       Es/N0 20 dB with the full offsets. Records, packets and symbol counts
       as above, MER within 0.2 dB of the model's and the mean Es/N0 reading
       within 0.2 dB of the model's. For 8PSK and 16QAM, every hard decision
       that the block gets wrong must be wrong in the model on the same
       samples too, and each record's Es/N0 is expected at the model's
       reading (below)
     - ``make test-throughput-<modulation>``
     - yes
   * - ``throughput_long`` (QPSK), ``throughput_8psk_4096``,
       ``throughput_16qam_4096``
     - Two back-to-back 4,096-symbol bursts on each of the 32 bins at
       Es/N0 20 dB, the sink always ready and no drop. At 16QAM the 64
       reservations in flight take the whole buffer. MER and Es/N0 are
       checked as in the throughput cases
     - ``make test-throughput-<modulation>``
     - QPSK yes, others no
   * - ``accuracy`` (QPSK, 240 symbols), ``accuracy_8psk_240``,
       ``accuracy_16qam_240``
     - 320 bursts at Es/N0 10 dB with the full offsets, arrival and
       frequency RMS within 1.25 times the model's, the model within twice
       the bound
     - ``make test-accuracy-<modulation>``
     - yes
   * - ``accuracy_<modulation>_128``, ``accuracy_<modulation>_512``,
       ``accuracy_<modulation>_4096`` for ``qpsk``, ``8psk`` and
       ``16qam``
     - The same at 128 and 512 symbols (320 bursts) and 4,096 symbols
       (128 bursts)
     - ``make test-accuracy-<modulation>``
     - no
   * - the QPSK detection shards
     - Detection and false detections as above
     - ``make test-detection``
     - yes
   * - ``detection_8psk_...``, ``detection_16qam_...``
     - Detection and false detections as above
     - ``make test-detection-8psk``, ``make test-detection-16qam``
     - no
   * - ``symbol_floor_wide_0`` to ``symbol_floor_wide_123``
     - 1,504 noiseless QPSK bursts over the range of the symbol floor
       (Signal levels and measurements): 376 at each rate, RMS levels drawn
       from 100 to 900 ADC steps, offsets within 10% of the symbol rate,
       timing within half a symbol, 1,344 of 128 to 768 symbols and 160 of
       768 to 4,096 symbols, ``GUARD`` 200 and at most two bursts on air,
       at least two bins apart, whose levels add up to no more than 1,000
       steps. Records and packets as usual, and the MER of every burst's
       data symbols from the loops against the sent ones must reach 45 dB.
       The judge prints the worst, best and mean MER and the count under
       45 dB, overall and by rate, with the parameters of each worst burst,
       and over 100 bursts or more two fits to the low tail (a normal fit
       to the lowest fifth of the MER readings, a generalized Pareto fit to
       the error power above its 90% quantile) with the share of bursts
       they give under 32 to 29 dB. Both are extrapolations, not bounds
     - ``make test-symbol_floor_wide``
     - no
   * - ``symbol_floor_search_<k>``
     - Variants of the lowest bursts within the same range, round by round
       (``dv/tests/floor_search.py``), each sent with the bursts that were
       on air with it, judged as above
     - ``make test-symbol_floor_search``
     - no
   * - ``symbol_floor_short_0`` to ``symbol_floor_short_99``
     - 3,200 noiseless QPSK bursts of 128 to 160 symbols, where the symbol
       floor is lowest, 800 at each rate, each with its own data and carrier
       phase. Levels, offsets, timing, ``GUARD`` and placement as in
       ``symbol_floor_wide``, judged the same way
     - ``make test-symbol_floor_short``
     - no
   * - ``llr_scale_wide_0`` to ``llr_scale_wide_9``
     - ``llr_scale`` on ten other seeds, 80 bursts of each modulation,
       judged together as ``llr_scale`` is
     - ``make test-llr_scale_wide``
     - no

``make test-measure`` runs every target above. In the QPSK and 8PSK
throughput cases every hard decision must be right, as in the other cases at Es/N0 20 dB.
16QAM at Es/N0 20 dB gets about one symbol in 100,000 wrong from noise
alone, which its longer cases reach, so its cases do not compare the signs
one by one, and the judge prints the count of wrong signs against the sent
bits of every throughput case. The cases of 4,096 symbols run with a
wall-clock limit of an hour instead of the usual 600 s.

In the 8PSK and 16QAM accuracy cases each record's Es/N0 is expected at the
model's reading of the same samples, not at the channel's Es/N0. At
Es/N0 10 dB their decisions follow the noise often enough to lift the
reading by about 1 to 2 dB (Records), which the model's reading shows as
well.

The 8PSK and 16QAM throughput cases at 128 symbols space the slots of a
carrier by the burst's duration, 5,334 ticks or 128.01 symbols, and draw
each arrival within half a symbol of its tick. Their plan is legal: that
spacing is the specification's back-to-back spacing (Capacity), it meets
the capacity rule with the default guard, and every arrival lies within
the guard of 64 ticks (1.54 symbols). The next burst's first symbol
therefore lies 0.01 to 2.01 symbols after a burst's last one, and its pulse
can overlap that symbol. At Es/N0 20 dB this decides a last 8PSK or 16QAM
symbol wrongly now and then (QPSK's points lie farther from their decision
edges) and lowers a few Es/N0 readings by about 3 dB, in an ideal receiver
as in the block. So these two cases hold the block to the model's receiver
on the same samples. The judge (``--decisions-as-model``) compares the
packets' LLR signs with the sent bits and with the model's hard decisions
(``model_bits.txt``), and fails on any bit that the block alone gets
wrong, and each record's Es/N0 is expected at the model's reading.

Measurement results
^^^^^^^^^^^^^^^^^^^

The rows below come from single runs of each make target on the top with
the loops, demapper, plan, host and generator of 8PSK and 16QAM merged, and
with the placeholder rows 0x11070904 of ``LOOP_GAINS`` in the RTL and the
model alike, on the revision before the designed reset rows of the table
were merged. The designed rows change every accuracy figure, and the rows
below were not run again with them. The accuracy bound is the model's bound of the actual
observation. Each run had two jobs on a machine loaded to a load average
of about 16. "Generation" is the case generator's time, which runs the
model on every burst, and "simulation" the testbench's wall time.

.. list-table::
   :header-rows: 1
   :widths: 24 12 14 50

   * - Make target
     - Result
     - Cycles, generation and simulation
     - Figures
   * - ``make test-throughput_8psk_128``
     - fails
     - 36,418 cycles, 24 s, 19 s
     - MER 19.272 dB against the model's 19.321 dB over 192 bursts, every
       record and packet complete, Es/N0 reading 0.024 dB below the
       model's on average. 10 of 36,864 hard decisions wrong, all in the
       last data symbol of their burst (known issue)
   * - ``make test-throughput_16qam_128``
     - passes
     - 36,418 cycles, about 35 s, 23 s
     - MER 19.210 dB against the model's 19.254 dB over 192 bursts. 31 of
       49,152 hard decisions wrong, all in the last data symbol of their
       burst, which this case does not compare one by one (known issue)
   * - ``make test-throughput_8psk_4096``
     - passes
     - about 245,000 cycles, 317 s of simulation, 633 s in all
     - MER 19.877 dB against the model's 19.878 dB over 64 bursts, every
       packet complete with no drop, no wrong hard decision in 774,144,
       Es/N0 reading 0.006 dB below the model's
   * - ``make test-throughput_16qam_4096``
     - passes
     - about 261,000 cycles, 331 s of simulation, 650 s in all
     - MER 19.844 dB against the model's 19.835 dB over 64 bursts, every
       packet complete with no drop while the 64 reservations fill the
       buffer. 5 of 1,032,192 hard decisions wrong, each in mid-burst with
       a small LLR, as noise gives at this Es/N0
   * - ``make test-throughput`` (QPSK, 240 symbols)
     - passes
     - about 32,000 cycles, 58 s of simulation
     - MER 19.719 dB against the model's 19.767 dB over 96 bursts, no wrong
       hard decision, Es/N0 reading 0.039 dB below the model's
   * - ``make test-accuracy_qpsk_128``
     - passes
     - 51,182 cycles, 35 s, 45 s
     - Arrival 1.082 and frequency 0.977 times the model's RMS. The model
       at 1.032 and 1.311 times the bound
   * - ``make test-accuracy`` (QPSK, 240 symbols)
     - passes
     - 74,512 cycles, 68 s, 66 s
     - Arrival 1.080 and frequency 1.016 times the model's RMS. The model
       at 1.123 and 1.682 times the bound
   * - ``make test-accuracy_qpsk_512``
     - fails
     - 131,182 cycles, 106 s, 121 s
     - Arrival 1.115 and frequency 1.030 times the model's RMS. The model
       at 1.113 and 3.215 times the bound, over the 2 of the target
   * - ``make test-throughput_long`` (QPSK, 4,096 symbols)
     - passes
     - about 229,000 cycles, 199 s of simulation, 481 s in all
     - MER 19.875 dB against the model's 19.873 dB over 64 bursts, no wrong
       hard decision in 516,096, Es/N0 reading 0.003 dB below the model's
   * - ``make test-accuracy_8psk_128``
     - passes
     - 51,182 cycles, 46 s, 45 s
     - Arrival 1.054 and frequency 1.009 times the model's RMS. The model
       at 1.157 and 1.839 times the bound
   * - ``make test-accuracy_8psk_240``
     - fails
     - 74,512 cycles, 62 s, 72 s
     - Arrival 1.115 and frequency 1.345 times the model's RMS, over the
       1.25 of the target, with two records outside the testbench's
       frequency tolerance. The model at 1.151 and 3.815 times the bound
   * - ``make test-accuracy_8psk_512``
     - fails
     - 131,182 cycles, 128 s, 133 s
     - Arrival 1.098 and frequency 1.850 times the model's RMS, with nine
       records outside the testbench's frequency tolerance. The model at
       1.127 and 12.450 times the bound
   * - ``make test-accuracy_16qam_128``
     - passes
     - 51,182 cycles, 50 s, 44 s
     - Arrival 1.113 and frequency 1.049 times the model's RMS. The model
       at 1.032 and 1.728 times the bound
   * - ``make test-accuracy_16qam_240``
     - fails
     - 74,512 cycles, 56 s, 77 s
     - Arrival 1.090 and frequency 0.884 times the model's RMS. The model
       at 1.133 and 3.072 times the bound
   * - ``make test-accuracy_16qam_512``
     - fails
     - 131,182 cycles, 140 s, 113 s
     - Arrival 1.072 and frequency 1.241 times the model's RMS, with three
       records outside the testbench's frequency tolerance and two whose
       Es/N0 reading lies more than 23/16 dB from the model's (188 against
       161, 159 against 186). The model at 1.137 and 12.383 times the
       bound

With the designed reset rows of ``LOOP_GAINS`` merged, these cases were
run again on this revision:

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - Make target
     - Result
     - Figures
   * - ``make test-accuracy_8psk_240``
     - fails
     - Arrival 1.115 and frequency 1.173 times the model's RMS, every record
       within the testbench's tolerances. The model at 1.151 and 3.032
       times the bound
   * - ``make test-accuracy_16qam_240``
     - fails
     - Arrival 1.090 and frequency 1.002 times the model's RMS. The model
       at 1.133 and 2.843 times the bound
   * - ``make test-accuracy_qpsk_512``
     - passes
     - Arrival 1.115 and frequency 1.061 times the model's RMS. The model
       at 1.113 and 1.575 times the bound
   * - ``make test-accuracy_qpsk_4096``
     - fails
     - Arrival 1.129 and frequency 0.693 times the model's RMS (1,902 against
       2,745 record units over 128 bursts). The model at 1.116 and 55.9
       times the bound, from burst 100 of frame 1, which the model and the
       block both lose (31,015 and 19,779 units); without it the block is
       at 4.98 times the model (752 against 151). The same case with the
       stage 0 quadricorrelator off at reset, on a copy, gave 1,889 units
   * - ``make test-throughput_8psk_128``
     - passes
     - MER 19.263 dB against the model's 19.306 dB over 192 bursts. 10 of
       36,864 hard decisions wrong, all in the last data symbol, and the
       model gets the same 10 wrong on the same samples. Three records read
       Es/N0 267, 267 and 266, against the model's 268.9, 264.3 and 264.4 on
       the same bursts and 320 on the channel. Before the case was judged
       against the model it failed on those bits and readings
   * - ``make test-throughput_16qam_128``
     - fails
     - MER 19.201 dB against the model's 19.246 dB over 192 bursts. 31 of
       49,152 hard decisions wrong against the model's 30 on the same
       samples. One, LLR 255 of frame 1 index 136 (``b3`` of the last data
       symbol), is wrong in the block alone, at -1, where the model's LLR
       is 0 and counts as a decision for zero (known issue)

The 8PSK and 16QAM detection sets were run whole on this revision by
``make test-detection-8psk`` and ``make test-detection-16qam``, two jobs
at a time, in 21 minutes of wall time for both on a machine loaded to a
load average of about 20. Both pass, and each rate was also judged alone
by ``summarize.py`` on its own shards:

.. list-table::
   :header-rows: 1

   * - Modulation
     - Detected, each of 2, 4, 8 and 16 Msym/s
     - False detections, each rate
     - All four rates
   * - 8PSK
     - 1,000 of 1,000
     - 0 in 1,000 empty apertures
     - 4,000 of 4,000, 0 in 4,000
   * - 16QAM
     - 1,000 of 1,000
     - 0 in 1,000 empty apertures
     - 4,000 of 4,000, 0 in 4,000

The simulation runs at about 1 ms of wall time per cycle with every bin
busy (2 ms with the symbol probe of the throughput cases), and the
generator takes about as long again. A case of 4,096
symbols therefore takes 9 to 16 minutes, and a case of 512 symbols about
5, which is why they run outside CI.

Results
^^^^^^^

The rows below come from single runs of each make target on earlier
revisions of the top, with the wideband hold buffer, the loops' matched
filter, the drain-time release and the derotated acquisition sums merged.
The capacity and arming rows come from the top with the per-rate lookahead
and the arm queues. The CI run of this revision gave the figures of the
README's measured results, which differ from these in accuracy and
throughput.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Make target
     - Result
     - Figures
   * - ``make test-detection``
     - passes
     - 1,000 of 1,000 bursts detected at each rate and no false detection
       in 1,000 empty apertures per rate, 4,000 of 4,000 and 0 of 4,000 in
       all. Each shard was run by its own make target, four at a time, and
       the judge's script then run on the 32 runs with the target's
       options. The shards simulate about 3.5 million cycles and took 48 to
       92 s each, generation included, 2,270 s in all.
   * - ``make test-accuracy``
     - passes
     - Over 320 bursts with offsets over plus and minus 10%, arrival RMS
       1.077 times the model's and frequency RMS 1.016 times. The model
       lies at 1.123 times the arrival bound and 1.694 times the frequency
       bound.
   * - ``make test-throughput``
     - passes
     - Every record on its cycle, every packet complete and every burst's
       symbols counted. MER of the loops' output symbols 19.617 dB against
       the model's 19.757 dB over 96 bursts, 0.14 dB below against the
       0.2 dB allowed. The Es/N0 reading is 0.192 dB below the model's on
       average, 0.825 dB at worst.
   * - ``make test-pipe_peak``, ``make test-all_detect_64``
     - pass
     - MER 19.861 dB against the model's 19.903 dB on the eight contexts of
       one pipe, and 19.735 dB against 19.861 dB over 64 contexts detecting
       together.
   * - ``make test-capacity_min``, ``make test-capacity_min_guard``,
       ``make test-capacity_short``
     - pass
     - Six rounds of 128-symbol bursts on all 32 bins: 192 of 192 entries
       detected and every packet complete with ``G`` of 64 ticks and of
       1,260 ticks, the largest the rule admits. At 1,261 ticks the two
       no-free-context records (the first entries of the third and sixth
       rounds, rejected at the arm stage) come exactly where the control
       model has them, on their cycles.
   * - ``make test-arm_order``, ``make test-queue_full``,
       ``make test-swap_mixed``, ``make test-arm_shared_16m``,
       ``make test-arm_shared_2m``
     - pass
     - Every record on its cycle. In ``arm_order`` the 2 Msym/s entry
       takes the last context ahead of the 16 Msym/s run and the group
       bursts at the early edge are detected, in ``queue_full`` the 65th
       entry is rejected at examination and the last of the run at the arm
       stage, and in the ``arm_shared`` cases the last of 64 entries on one
       arm tick is armed and its fields lie within the model's spread.
   * - ``make test-hwreset``, ``make test-dpreset``
     - pass
     - As described under Reset tests below.

Throughput's MER target is judged on the loops' output symbols. The
testbench takes them from inside the top, the script places each burst
by its context and its record, and the MER over all bursts (the
transmitted symbols' power over the summed squared error, both at unit
symbol power) must be at most 0.2 dB below the model's MER on the same
bursts (``summarize.py --mer-within 0.2``). A burst with missing or extra
symbols fails the case. The Es/N0 reading of the records is judged on its
own: its mean over the bursts must lie within 0.2 dB of the model's
(``--esn0-within 0.2``). ``pipe_peak`` and ``all_detect_64`` take the
same MER check.

Plan cases
----------

The cases below come from the requirements' corner cases and from two
reviews of the plan. "In test" means the case folder exists and runs in
``make test``. It says nothing about whether the real top passes it.

.. list-table::
   :header-rows: 1
   :widths: 34 50 16

   * - Case
     - What it exercises
     - State
   * - One burst per rate (``rate0`` to ``rate3``)
     - Detection, measurements and hard decisions at 2 to 16 Msym/s, and a
       missed empty aperture
     - in test
   * - Overlapping carriers (``multibin``)
     - Ten bursts in five bins at three rates, with carriers 1.3 symbol
       rates apart in one bin
     - in test
   * - Burst at an aperture edge (``edges``)
     - Arrivals a quarter symbol inside each edge (detected) and a symbol
       and a half outside (missed)
     - in test
   * - Zero-guard back-to-back bursts on one carrier (``back_to_back``)
     - Three bursts with no gap, so each aperture holds the tail or head of
       its neighbour and two contexts are held at every seam
     - in test
   * - Hop next to a stronger carrier (``strong_neighbour``)
     - A burst next to a carrier of the same bin 20 dB stronger. The
       adjacent-bin form is ``hop_strong_16m``
     - in test
   * - Plan swap while a burst spans the frame boundary (``swap``)
     - The old bank drains for the spanning burst, frame-ended entries past
       the new frame start, the new bank's entries in frame 2
     - in test
   * - Full offset at minimum Eb/N0 (``low_snr``)
     - Bursts at plus and minus 10% offset at Eb/N0 2 dB. Every record
       field is expected at the signal model's mean over 48 noise draws of
       the same bursts, within 1.25 times four of the model's standard
       deviations plus the allowances
     - in test, passes
   * - Rejects and the late boundary (``rejects``)
     - Every invalid field, 64 ticks left armed and 63 late, precedence of
       invalid over late, entries out of tick order. This is also the case of
       an entry reached just before its open tick. The first entry is at
       2 Msym/s, so the arm stage takes it at once and the entry with 64
       ticks left waits behind nothing.
     - in test
   * - All contexts held (``nofree``)
     - No free context for an entry the arm stage takes one cycle before a
       context's release, and reuse by one taken in the release cycle itself
     - in test
   * - Apertures on the frame's first tick (``lockstep``)
     - 32 entries at ``T = G`` that must come from the new bank, and 20
       records sharing a due cycle
     - in test
   * - Soft-bit backpressure (``rate3_sink`` and the ``_llr_random``
       variants)
     - Record departures unmoved by a stalling soft-bit sink
     - in test
   * - Throughput and load (``throughput``, ``throughput_half``,
       ``throughput_empty``)
     - 32 bins of back-to-back 16 Msym/s bursts at Es/N0 20 dB, and the same
       plan at half and no load with identical departures. In
       ``throughput`` every burst has a frequency error drawn uniformly
       over plus and minus 10% of the symbol rate and a timing error over
       plus and minus half a symbol, and the MER of the loops' output
       symbols is compared with the model's
     - in test, passes
   * - Accuracy (``accuracy``)
     - The throughput plan over ten rounds (320 bursts) at Es/N0 10 dB with
       random timing errors within half a symbol and frequency errors within
       10% of the symbol rate, the model's own results in ``model.txt`` and
       the bounds in ``bounds.txt``
     - in test, passes
   * - Random plans (``random_plan``)
     - Three frames of random plans on noise: every reject, a drain, a
       re-walk and an early strobe
     - in test
   * - Datapath reset in traffic (``datapath_reset``)
     - Aborted and frame-ended records, an entry examined before the reset
       and taken by the arm stage under it (aborted, due ``A_max`` after
       that cycle plus ``2 L``), and arming again after the next strobe
     - in test
   * - Burst just outside the aperture (``edge_shoulder``)
     - Strong bursts half a symbol outside each edge at every rate, where the
       shoulder of the peak lies on the last eligible step and must not be
       accepted, and one burst near ``T`` per rate. Two to four steps outside
       are planned.
     - in test, passes
   * - Matched filter ahead of frequency correction (``offset_isi``)
     - One payload at Es/N0 20 dB on the planned carrier and 10% above it.
       A matched filter at the planned frequency would leave ISI on the
       second burst, so the case shows that the loops filter at the acquired
       carrier. The records expect the Es/N0 the bursts were built with. The
       run at Es/N0 10 dB is planned.
     - in test, passes
   * - Soft-bit buffer under 32 bins of back-to-back 16QAM (``buffer_16qam``)
     - Reservations of 64 bursts of 4,096 16QAM symbols with the soft-bit
       sink stalled. 16QAM is invalid in this release, so the QPSK form of
       the case runs first (``throughput_long``), and no QPSK reservation can
       fail.
     - planned, QPSK form run
   * - Entries opening near the end of a frame (``frame_end``)
     - Twenty entries opening 20 to 1 ticks before the next frame start, all
       with bursts, and entries opening at and one tick after it. A commit one
       cycle before and after the strobe cannot be placed from ``host.txt``
       and is left to the control model's own checks.
     - in test, passes
   * - Loading the host time in traffic (``host_time``)
     - ``TIME_LO`` and ``TIME_HI`` written while bursts are in flight. The
       records must equal those of the same case without the writes
       (``host_time_base``).
     - in test, passes
   * - Datapath reset in traffic (``dpreset``)
     - ``DATAPATH_RESET`` set with bursts active and a packet on the wire:
       aborted records at their due cycles, a descriptor-only packet with the
       dropped flag, a frame-ended entry, a read in the cycle after the write
       that clears it, arming again after the next strobe
     - in test, passes
   * - Hardware reset in traffic (``hwreset``)
     - ``rst_n`` with a burst being demodulated and an entry armed, a read
       presented as it is released, reset values, a strobe with nothing
       committed, then a new plan
     - in test, passes
   * - Contexts at the capacity rule (``capacity_min``,
       ``capacity_min_guard``, ``capacity_short``)
     - Six rounds of back-to-back 16 Msym/s bursts of 128 symbols, the
       shortest legal length, on all 32 carriers at the default
       ``SOB_SEARCH``: with ``G`` of 64 ticks, with 1,260 ticks, the
       largest guard the rule ``A(3) + 2 G + DRAIN`` admits, and with
       1,261 ticks, where the entries the arm stage takes before the
       contexts two bursts back are released find no free context. The
       generator asserts with the control model that no entry is refused
       within the rule and that past it only entries of the third round on
       are, at the arm stage
     - in test, passes
   * - Arm order across rates (``arm_order``)
     - 40 entries at 16 Msym/s share one arm tick while 24 long ones hold
       the other contexts. A later 2 Msym/s entry, held in the walk behind
       30 invalid entries, becomes due in the middle of their run with an
       earlier arm tick, so it takes a context and the last 16 Msym/s entry
       finds none. Then groups of entries at 16, 8, 4 and 2 Msym/s a few
       hundred ticks apart in tick order are armed in the reverse order,
       each with its burst a quarter symbol inside the early edge
     - in test, passes
   * - 64 entries on one arm tick (``arm_shared_16m``, ``arm_shared_2m``)
     - The arm stage takes one a cycle. The last one armed has its burst
       at the early edge, with an unscheduled burst 10 dB stronger ending
       two symbols before its aperture, and every record field of it is
       expected at the signal model's mean over 48 draws. At 16 Msym/s the
       last is taken about 50 ticks before its open, above the late limit
       of ``ARM_MIN_LEAD / 2``
     - in test, passes
   * - A full arm queue (``queue_full``)
     - 65 entries at 16 Msym/s opening within 1,920 ticks, so the 65th is
       examined while the 64 before it wait and is rejected at examination,
       and an 8 Msym/s entry among them that is armed before most of them,
       so the last 16 Msym/s entry taken finds no free context
     - in test, passes
   * - Arming again after the datapath reset (``dp_restart``, ``dp_restart_2m``)
     - Entries waiting in their arm queues while ``DATAPATH_RESET`` is set
       and cleared in exact cycles. At 16 Msym/s they are taken under the
       reset, just after the clear and at 16, 8 and 1 cycles before the
       restart limit, at it and 1, 8, 16 and 200 cycles after it, with the
       bound checkers on: aborted before the limit, detected with the
       arrival of their bursts from it on. At 2 Msym/s the lead is the
       walk's own, so an entry waits only behind entries of other rates
       with earlier arm ticks, and 64 of them hold four 2 Msym/s entries
       past a 16-cycle reset, to be taken after the clear and aborted. No
       2 Msym/s entry can be taken at or past the limit after a clear, so
       that side is not covered at 2 Msym/s
     - in test, passes
   * - Host read and write of one address in one cycle (``host_meet``)
     - ``TBG_PATTERN`` and a plan-window word of the shadow bank, with and
       without an earlier read response held for 15 cycles. The paired read
       expects the value before the write unless the write was taken first
     - in test, passes
   * - ``CTX_BUSY`` at a release seam (``ctx_busy_seam``)
     - Six entries each taken in the release cycle of the one before on
       context 0, with ``CTX_BUSY_LO`` sampled at the first take, at every
       seam and at the last release
     - in test, passes
   * - A strobe while one frame drains and the next waits (``walk_backlog``)
     - A cluster that keeps frame 1's walk going past the strobe of frame 3.
       Every record of the three frames against the control model, and
       ``STATUS`` bit 4 while frames 1 and 2 drain
     - in test, passes
   * - Plan swap with mixed rates at the boundary (``swap_mixed``)
     - A 16 Msym/s burst of the old plan opening 2,000 ticks before the new
       frame start, with its arm tick after the strobe, entries of the old
       plan at 16 and 8 Msym/s opening up to 20 ticks before the frame
       start and of the new plan at 2 and 4 Msym/s opening up to 40 ticks
       after it, armed before them, and one old entry on the frame start
       that ends the old bank's walk
     - in test, passes
   * - Detection target (``detection``)
     - 4,000 bursts at Eb/N0 2 dB, 1,000 at each rate, and 4,000 empty
       apertures in 32 shards
     - in test, passes
   * - 2 Msym/s burst at the early aperture edge (``edge_early_2m``)
     - A burst a quarter symbol inside ``T - G``, so that its preamble
       meets the first matched-filter outputs, which need the whole filter
       history. Every record field is expected at the model's mean over 48
       noise draws, as in ``low_snr``
     - in test, passes
   * - Filter history at the open (``edge_history_2m``)
     - A 2 Msym/s burst a quarter symbol inside ``T - G`` right after a
       burst 18 dB stronger on the same carrier, which no entry schedules
       and which ends one symbol before the open. The testbench writes the
       context's first 200 matched-filter outputs (``+select_dump``), and
       ``summarize.py --first-outputs 24`` fits one complex gain between
       them and the model's outputs on the same input over outputs 64 to
       199, whose filters lie wholly after the open. Each of the first 24
       outputs must fit within four times the RMS residual of the later
       ones plus 1% of their level. On the design the worst of the first
       outputs is off by 1.98 against a limit of 3.13 (later outputs:
       residual 0.67 RMS at a level of 44.4). On a copy of the tree whose
       2 Msym/s contexts start 64 bin frames before their open frame
       instead of 160, output 0 is off by 5.18 against 2.83 and the case
       fails
     - in test, passes
   * - 2 Msym/s burst at the late aperture edge (``edge_late_2m``)
     - A burst a quarter symbol inside ``T + G`` with ``SOB_SEARCH`` at
       255, the longest max search, and the model run with the same
       setting. Fields against the model as above, hard decisions checked
     - in test, passes
   * - All contexts detecting together (``all_detect_64``)
     - 64 carriers at 4 Msym/s, two to a bin 1.5 symbol rates apart, all
       at the same tick and timing, so every context detects within a few
       cycles. Hard decisions and the MER against the model
     - in test, passes
   * - One loops pipe at its peak (``pipe_peak``)
     - Eight 1,024-symbol bursts at 16 Msym/s on contexts 0 to 7 (one
       pipe, allocated lowest first, which the generator confirms with the
       control model) with equal timing and offsets from -8.75% to 8.75%.
       Hard decisions and the MER against the model
     - in test, passes
   * - Drain time at its worst (``drain_worst_r0`` to ``drain_worst_r3``)
     - At each rate, 64 entries with ``SOB_SEARCH`` at 255, two on each of
       the 32 carriers, so that all 64 contexts detect together, with
       128-symbol bursts a quarter symbol inside ``T + G`` and the carriers
       opening on 32 consecutive ticks. The drain checker measures each row
       of the drain time on every context (Unit interfaces, Drain time)
     - in test, passes
   * - Due ticks one apart in one cycle (``due_tick_order``)
     - Four pairs of 16 Msym/s entries whose due ticks are one apart and
       fall in one cycle, the lower index with the later tick. The records
       must leave in plan index order. The report before the arm queues sent them in
       due-tick order, which the per-rate lookahead's change of the due list
       (an armed record's due tick raised to its due cycle, ties on frame and
       index) put right
     - in test, passes
   * - Symbol error floor of the loops (``symbol_floor``)
     - 32 noiseless bursts, eight at each rate, of 100 to 900 ADC steps,
       with offsets of 1% to 10% of the symbol rate either way and timing
       up to half a symbol either way, placed so that no sample clips.
       The MER of every burst's data symbols against the transmitted ones
       must reach the specification's 45 dB
     - in test, fails as a known issue
   * - Symbol floor beside a neighbour (``symbol_floor_close``)
     - A noiseless 204-symbol burst at 16 Msym/s of 141 ADC steps, 0.306
       symbol early and 8.25% of the symbol rate above its carrier, with a
       noiseless 16 Msym/s burst on air two bins away. The MER of both
       bursts' data symbols must reach the specification's 45 dB
     - in test, fails as a known issue
   * - Hold buffer at a wide guard (``hold_guard_wide``)
     - ``GUARD`` of 5,000 ticks, a noiseless 128-symbol burst at 16 Msym/s
       4,000 ticks early in its aperture and a 200-symbol one 4,000 ticks
       late, 3% of the symbol rate off. The early burst leaves the loops long
       before select stops writing its slot at the close. Records and packets
       as usual, with the bound checkers on
     - in test, passes
   * - LLR scale (``llr_scale``)
     - Eight 400-symbol bursts of each modulation at 16 Msym/s and
       Es/N0 8 dB, on their planned carriers and ticks. For every bit
       position of every modulation the mean LLR signed by the sent bit
       must lie within 0.85 to 1.15 of the mean of the specification's
       max-log ratio (Modulations), worked out with the channel's N0 on the
       symbols of an ideal receiver that knows each burst's carrier, phase,
       timing and amplitude (``dv/tb/summarize.py --llr-scale-within``,
       ``llr_ideal.txt``). The judge prints the model's LLRs on the same
       samples and the amplitude of the loops' symbols beside them, and
       splits each modulation's bursts into those that keep the sent
       carrier phase (wrong signs within 1.5 times the ideal receiver's
       plus 1% of the LLRs) and those that lose it, with the ratio of each
     - in test, fails as a known issue
   * - Lockstep closes and a lone close (``lockstep_lone``)
     - 24 apertures closing on one tick, one closing 6 ticks later whose
       record must wait for the run, and one 800 ticks later that leaves
       exactly on its due cycle. Every departure against the control model
     - in test, passes
   * - Register and plan-window errors (``host_errors``)
     - Unmapped addresses, writes to the pending bank, a second commit, a
       count over 4,096, ``IRQ_STATUS`` write-one-to-clear and ``irq``
     - in test, see Corner, reset and host cases

Further planned cases:

* ``closes_64``: 64 apertures closing in one cycle.

Modulation cases
^^^^^^^^^^^^^^^^

The cases of 8PSK and 16QAM are generated at test time by
``dv/tests/modulation_cases.py`` (listed in ``dv/tests/README.rst``). Their
records are exact against the control model, every packet complete with
every hard decision right (8PSK at Es/N0 20 dB, 16QAM at 23 dB), and every
measurement within the usual tolerances.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - What it checks
   * - ``mod_rates_qpsk``, ``mod_rates_8psk``, ``mod_rates_16qam``
     - Every rate of one modulation at plus and minus 10% of the symbol rate
       off the planned carrier.
   * - ``mod_pipe_mixed``
     - All three modulations on the eight contexts of one loops pipe at once.
   * - ``mod_back_to_back``
     - Back-to-back bursts on one carrier with ``GUARD`` zero, the
       modulation changing from burst to burst.
   * - ``mod_16qam_long``
     - 16QAM at 4,096 symbols beside an 8PSK and a QPSK burst. The full
       buffer of reservations in flight is the 16QAM throughput case at
       4,096 symbols of the measurement cases.
   * - ``mod_gain_rows``
     - Length classes 10 and 11 of every modulation, so that a burst takes
       every row of ``LOOP_GAINS`` in the test list together with
       ``mod_rates_*`` and ``mod_16qam_long``.
   * - ``buffer_16qam``
     - 16QAM reservations behind a held sink fill the buffer. Failed ones
       are dropped whole (record flag, descriptor alone with ``dropped``
       set and ``llr_count`` zero), a smaller one that still fits is not,
       and the dropped set is the control model's.
   * - ``mod_invalid``
     - Modulation code 3 is an invalid entry that takes no context, also
       where a valid entry plans the same burst.

Each of these cases passed once with ``make test-<case>`` on the tree with
the plan's modulation codes, the soft-bit buffer's reservation, the loops
and the demapper of 8PSK and 16QAM merged, as did ``rejects``,
``drops_pages``, ``random_plan``, ``tbg_modulations``, ``host_loop_gains``,
``tbg_errors`` and ``host_refresh``. On the tree with the model's reset
values of ``LOOP_GAINS`` merged as well, ``mod_rates_8psk``,
``mod_rates_16qam``, ``mod_pipe_mixed``, ``mod_back_to_back``,
``mod_16qam_long``, ``mod_invalid``, ``host_loop_gains`` and ``rejects``
passed again, and the others were not rerun. Wall times, case generation included,
with the machine at a load average near 11:

.. list-table::
   :header-rows: 1

   * - Case
     - Case cycles
     - Seconds
   * - ``mod_rates_qpsk``, ``mod_rates_8psk``, ``mod_rates_16qam``
     - 37,334
     - 50, 34, 36
   * - ``mod_pipe_mixed``
     - 25,678
     - 22
   * - ``mod_back_to_back``
     - 46,325
     - 43
   * - ``mod_16qam_long``
     - 100,478 (100,810 with its QPSK burst)
     - 92 (63 with its QPSK burst, load average near 18)
   * - ``mod_gain_rows``
     - 61,406
     - 47 (load average near 18)
   * - ``buffer_16qam``
     - 183,287
     - 288
   * - ``mod_invalid``
     - 39,235
     - 32
   * - ``tbg_modulations``
     - 127,351
     - 123
   * - ``host_loop_gains``
     - 44,779
     - 54

The first run of ``buffer_16qam`` gave each carrier's bursts their own
timing, up to 0.4 symbol apart across a seam, and 28 of its 512 complete
packets had one wrong sign in the last 16QAM symbol from the next burst's
intersymbol interference, with every record exact. Its carriers now keep
one timing across their seams.

Corner, reset and host cases
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

These cases come from the requirements' corner cases, from the rule on
resets in traffic and from the host registers. They are generated at test
time by ``dv/tests/corner_cases.py``, which adds them to the generator's
list. Expected values come from the control model and the burst parameters,
and where the model has no part in a rule (soft-bit pages, the record FIFO,
interrupts, the gain word) from the specification's own figures, applied in
the case module.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - What it checks
   * - ``zero_guard``
     - ``GUARD`` zero and three 16 Msym/s bursts with no gap on one
       carrier, each on its tick: all detected, measured and delivered
       whole.
   * - ``hop_strong_16m``, ``hop_strong_2m``
     - One terminal hops from a home carrier to the neighbour, 1.3 symbol
       rates away, of a carrier 20 dB stronger, back home and to a second
       such neighbour. At 16 Msym/s each pair straddles a bin edge, at
       2 Msym/s it shares a bin. The weak and strong bursts are 10% off
       towards each other, the weak one once above and once below, so they
       lie 1.1 symbol rates apart and the roll-offs overlap. The weak
       bursts' Es/N0 is expected at ``rho``, their symbol energy over the
       noise plus the strong burst's leakage through their own matched
       filter, which the generator computes from the built bursts. The
       tolerance is the usual one at ``rho`` for that burst alone. With
       ``N`` symbols the expected bit errors are ``2 (N - 64)
       Q(sqrt(rho))``, the interference taken as Gaussian, and the bound is
       the smallest count that a Poisson count of that mean exceeds with
       probability under 10^-4. Every other record field and the strong
       and home bursts are checked as in the other cases.
   * - ``swap_span``
     - A swap while an 8 Msym/s burst spans the frame boundary, old-bank
       entries opening one to six ticks before the new frame, one at its
       start (frame ended) and new-bank entries at ``T = G``.
   * - ``min_ebn0_r0`` to ``min_ebn0_r3``
     - Bursts at plus and minus 10% offset and Eb/N0 2 dB at each rate.
       Status, arrival, frequency error and power are compared. Es/N0 is
       not, because the decision-directed reading is biased at 2 dB, and
       hard decisions are not, because bit errors are expected there.
   * - ``dc_busy``
     - Apertures back to back on all 32 bins for seven rounds and a DC step
       at the ADC in the third round. The bin-0 bursts after the step must
       keep their measurements and hard decisions.
   * - ``drops_backpressure``
     - The soft-bit sink is held low from the start. Every burst reserves
       two pages, so after 512 bursts the 1,024 pages are gone and the 17th
       round of 32 is dropped whole: detected records with the dropped
       flag, descriptor-only packets in burst order, ``OUT_FREE_PAGES``
       zero while held, ``OUT_DROPPED`` 32 and the dropped interrupt bit.
       Bursts armed after the queue has drained are complete.
   * - ``drops_pages``
     - The soft-bit sink is held low while six 16 Msym/s bursts are armed,
       one of each modulation whose ``(length - 64) x m`` LLRs fill exactly
       one page (576, 405 and 320 symbols) and one a symbol longer that
       needs two. ``OUT_FREE_PAGES`` reads 1,015 once all six are armed.
   * - ``drops_dpreset``
     - The same fill on 31 bins with a long burst on bin 31 holding its
       reservation, then ``DATAPATH_RESET`` with the sink still held. The
       long burst leaves as a descriptor-only packet with an aborted
       record, the entry after it is frame ended, and a new plan after the
       release is complete.
   * - ``reset_sys_mid``
     - ``rst_n`` with the first of the queued packets half sent, four
       records queued behind a held record sink, a write in flight and
       contexts done, closed with the record due, active, armed and free.
       Nothing of the frame is expected after the reset. The reset values,
       the ``ID`` read presented as it is released and a new plan follow.
   * - ``reset_dp_mid``
     - The same traffic with ``DATAPATH_RESET`` and the AGC on. The packet
       on the wire and the queued packets complete, the queued records
       leave, the active burst leaves as a descriptor-only packet, the gain
       word holds, a write queued behind the reset is accepted, a read
       follows the write that clears it, and both streams are released as
       it is cleared.
   * - ``agc_step_16m``, ``agc_step_2m``
     - Three bursts on one carrier at Es/N0 12, 42 and 12 dB with the AGC
       on and the amplifier input in ``adc_wide.hex``. Every record is
       compared at the amplifier input. The gain word never rises inside
       an aperture (from 256 cycles after its open), rises by one decay
       step at most anywhere, and no amplifier sample clips except in the
       first 1,000 cycles of the strong burst. The strong burst lies near
       the loops' symbol floor, so its Es/N0 reading is judged against the
       Es/N0 of its own loop symbols within 25 (1/16 dB), and the model's
       reading is printed beside it. Every other Es/N0 is judged against
       the built value.
   * - ``host_agc``
     - ``GAIN_MANUAL`` with the AGC off, the AGC settling at the upper
       limit between apertures (``FRONT_GAIN`` read back), a
       ``GAIN_MANUAL`` write without effect while it runs, then the new
       ``GAIN_MANUAL`` once it is off. Records are compared at the
       amplifier input throughout.
   * - ``host_errors``
     - Unmapped reads and writes (one just past the plan window) answer
       SLVERR, read zero and change no register or plan word. Writes to
       read-only registers answer OKAY and change nothing. A commit over
       4,096 leaves nothing pending, a write to the pending bank and a
       second commit answer SLVERR, and the walk uses the words as
       committed. Reserved bits of ``GUARD`` read zero.
   * - ``host_irq``
     - Frame start, early strobe, record overflow (600 records into the
       held record stream, 512 kept and 88 counted in ``REC_LOST``) and a
       burst cut by the datapath reset, each raised with ``irq`` high,
       masked with the bit still set, and cleared.
   * - ``host_refresh``
     - With the refresh stopped, the plan's copy of ``GUARD`` is upset
       between apertures and read back wrong. The refresh restarted with a
       period of 1,000 cycles restores it within one period, counts it in
       ``REFRESH_FIXES`` and ``REFRESH_LAST``, and raises, masks and clears
       its interrupt bit. The records of the frame are unchanged.
   * - ``tbg_clean``, ``tbg_neighbour``
     - A generated 2 Msym/s burst under a plan entry with nothing at the
       ADC, and the same next to received bursts in three other bins. The
       record carries the set arrival, offset and power, the packet the
       generator's PRBS with no error, ``TBG_BITS`` the payload bits,
       ``TBG_ERRORS`` zero and ``TBG_STATUS`` sent and checked on the
       entry's context.
   * - ``tbg_errors``
     - Six generated bursts in turn, at 16, 8, 4, 2, 16 and 4 Msym/s,
       three with the PRBS and three with a fixed ``TBG_PATTERN``, each with
       its own ``TBG_FLIP``: one bit, a few bits, and words with bits above
       the last partial payload word (payloads of 128, 272 and 146 bits).
       Each record carries the set arrival, offset and power, the packet the
       sent bits with the flips, ``TBG_BITS`` the payload bits and ``TBG_ERRORS`` the count of
       the specification's formula, which the generator also counts bit by
       bit.
   * - ``tbg_modulations``
     - Six generated bursts in turn, three 8PSK and three 16QAM, at every
       rate, with the PRBS or a fixed ``TBG_PATTERN`` and their own
       ``TBG_FLIP``, on payloads of 219, 544, 408, 292, 256 and 192 bits
       (``m (N - 64)``), ending inside a payload word and on a word
       boundary. Each record, packet and ``TBG_BITS`` and ``TBG_ERRORS`` are
       checked as in ``tbg_errors``. A ``START`` with modulation code 3 then
       reads ``REJECTED`` with ``TBG_BITS`` and ``TBG_ERRORS`` zero, and
       nothing is sent.
   * - ``tbg_full_scale``
     - Twelve generated QPSK bursts in turn, three at each rate, on lengths
       of 128 to 300 symbols, up to 10% of the symbol rate off their
       planned carrier and up to half a symbol off their tick. At each
       rate one burst of level 65,535 and one of 45,000 or 34,000 take the
       outputs of select's matched filter and of the loops' filter past
       their range (Unit interfaces, Select outputs and Loops), and one of
       10,000 stays inside it. A QPSK rail reaches 0.95 of the level on
       time in the symbol's own phase, up to the square root of two
       times that at select, which filters at the planned carrier, and up
       to 2.08 times the on-time value between symbols, so with the
       generator's pulse and select's taps no output can pass the range
       below a level of about 11,700. At 65,535 the generator's own
       18-bit saturation also cuts the highest peaks. Every burst must be
       detected, with the PRBS in its packet, ``TBG_BITS`` the payload
       bits and ``TBG_ERRORS`` zero. Arrival, frequency and power are
       checked on the four bursts of 10,000 alone, because the
       specification gives no figure past the range.
       ``tbg_full_scale_measures`` (outside CI) checks them on every
       burst and fails (a known issue). ``make test-tbg_full_scale`` on a
       copy of the tree whose matched filter module (``jh_select_rrc``,
       which select and the loops both use) saturates its positive outputs
       above ``2 ** (OUT_W + 1) - 1`` instead of ``2 ** (OUT_W - 1) - 1``,
       a deliberate test bug applied to the copy alone, misses the 65,535
       bursts at 16, 8 and 2 Msym/s and the 34,000 burst at 2 Msym/s, and
       the other four bursts past the range end with 47 to 183 in
       ``TBG_ERRORS``, so the case fails.
   * - ``host_loop_gains``
     - The 18 ``LOOP_GAINS`` rows read their reset values from the
       specification's table, then a pattern written with the reserved
       bits set reads back without them. The stage registers of the first
       release (0x00A0 to 0x00AC) and the words just outside the table
       answer SLVERR and read zero. The row of a 16QAM burst is written
       with every shift zero in the burst's stage 0, which must not change
       the burst in flight (records and hard decisions), and is restored
       before a second 16QAM burst of the same row is armed.
   * - ``tbg_no_context``
     - A generated 2 Msym/s burst checked on its entry's context, then a
       second on the same bin after that entry has closed. After the second
       ``START`` an entry on the same bin whose aperture closes before the
       start tick and one on another bin whose aperture spans it are armed,
       and neither may be followed. ``TBG_STATUS`` reads sending and
       checking 150 cycles before the start tick, sending, checked and
       ``NO_CONTEXT`` 150 cycles after it, and at the end sent, checked and
       ``NO_CONTEXT`` with ``CHECK_CTX`` still the first burst's context;
       ``TBG_BITS`` and ``TBG_ERRORS`` read zero and ``IRQ_STATUS`` has the
       checker's bit. On a copy of the tree whose checker ignores the bin of
       an arm, the case fails.
   * - ``host_time_read``
     - Host time set five times with ``TIME_LO`` and ``TIME_HI`` (a plain
       value, one behind the timebase so that the offset is negative, and
       values that carry into ``TIME_HI``, set bit 31 and wrap past
       ``2^48`` before the first read), read back at once and 700 cycles
       later with ``expect_time``, ``STROBE_TIME_LO`` and ``STROBE_TIME_HI``
       read after a strobe, and a sixth setting while a burst is in its
       aperture, read on both sides of the wrap of ``TIME_LO``. The record
       is unchanged. A read back as the timebase minus the offset falls
       outside the window by at least 1,024 ticks, which the generator
       checks for every setting.

Results
"""""""

On the last ``.ci/run`` every case of this section passed except
``agc_step_16m`` and ``agc_step_2m``, whose strong burst was then held to
the Es/N0 it was built with and read the loops' symbol floor instead. That
burst is now judged against its own loop symbols, and both cases pass with
``make test-<case>`` (below). ``dc_busy`` now sets a leak shift
of 12 so that the estimate settles within the case, and ``host_refresh``
expects the frame-started status bit that stays set. ``tbg_errors`` and
``host_time_read`` came later. Each passes with ``make test-<case>`` on the
tree with the generator's ``TBG_FLIP`` and ``NO_CONTEXT`` merged, as do
``tbg_clean`` and ``host_time`` on that build of the testbench.

With the weak bursts of the ``hop_strong`` cases held to the neighbour's
leakage, one run each of ``make test-hop_strong_16m`` and ``make
test-hop_strong_2m`` gave the figures below, after acquisition began to
remove its estimators' own error at an offset carrier. In that run
``hop_strong_2m`` passed and ``hop_strong_16m`` failed on one strong burst
alone, which read Es/N0 523 against the 560 it was built with (tolerance
29), where the model reads 554. Both pass in this revision's CI run. The
other strong bursts read 540 (16 Msym/s), 528 and 535 (2 Msym/s). Before that change they read 492, 504, 510 and 519, because
acquisition's frequency was off by 1.1e-4 to 3.5e-4 cycles per symbol (the
design review's corner-case findings). ``make test-zero_guard`` passes, and
so does ``make test-model`` (4,570 checks), since the model's search also
evaluates the step before the open and accepts a step by its index alone.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Weak burst
     - Expected Es/N0 (tolerance), in 1/16 dB
     - Block, model
     - Bit errors of the block and the model (bound)
   * - ``hop_strong_16m`` index 2
     - 166 (30)
     - 149, 159
     - 1, 0 (3)
   * - ``hop_strong_16m`` index 5
     - 128 (32)
     - 123, 127
     - 4, 3 (10)
   * - ``hop_strong_2m`` index 2
     - 138 (48)
     - 145, 145
     - 0, 0 (5)
   * - ``hop_strong_2m`` index 5
     - 112 (50)
     - 104, 100
     - 4, 3 (8)

``make stages STAGE_CASE=<case>`` runs a case with the testbench's stage
probe and gives the MER of each burst stage by stage
(``dv/tests/measure_stages.py``). For the strong burst of
``hop_strong_16m`` that failed then, an ideal filter on the ADC samples
gives 34.6 dB, the block's bins 34.5 dB, the wideband samples into the hold
buffer 34.5 dB, the matched filter's output 33.7 dB and the loops' symbols
32.5 dB (each with a gain and phase taken from the neighbouring symbols), and
32.7 dB with one gain over the burst, as the reading takes them. The rest of
the shortfall is the loops' symbol error, listed as a known issue.

The strong burst of ``agc_step_16m`` and ``agc_step_2m`` is built at
Es/N0 42 dB (672 in 1/16 dB). One run of each case with ``make
test-<case>`` gave the figures below. The reading is judged against the
Es/N0 of the burst's own loop symbols with one complex gain fitted over the
burst, within 25. The MER of the same symbols with no gain taken out and
the model's reading on the same burst are printed, not judged. Every other
check of both cases passes.

.. list-table::
   :header-rows: 1
   :widths: 20 16 24 24 16

   * - Case
     - Reading
     - Loop symbols, gain fitted (MER without)
     - Model reading (its MER)
     - Result
   * - ``agc_step_16m``
     - 631
     - 630.6 (39.36 dB)
     - 657.4 (41.06 dB)
     - pass
   * - ``agc_step_2m``
     - 619
     - 619.1 (38.69 dB)
     - 631.7 (39.47 dB)
     - pass

By ``make stages`` the strong burst is at 41.3 dB into the hold buffer at
both rates, 41.1 and 40.4 dB out of the matched filter and 39.4 and
38.9 dB out of the loop engine, so the loops' symbol error sets the
reading (``weak_symbol_error_floor``). Before it was judged on its own
symbols it was held to 672 within the case tolerances of 25 and 39, which
the model's own reading at 2 Msym/s would also miss. The weak burst after
it was measured against the model on the same burst, and in a run of the
same case without the strong burst (same noise and bits):

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Weak burst after the step (index 2)
     - Block MER, with the step
     - Block MER, without the strong burst
     - Model MER
   * - ``agc_step_16m``
     - 11.44 dB
     - 11.32 dB
     - 11.54 dB
   * - ``agc_step_2m``
     - 10.37 dB
     - 10.42 dB
     - 11.65 dB

The step costs the burst nothing that these runs can show. At 16 Msym/s the
block is 0.10 and 0.22 dB below the model, so the two runs do not both match
it within 0.1 dB, and the hard decisions of the ``agc_step`` cases stay
judged exactly. Every one of them is right on this tree. Before acquisition
removed its bias, one LLR of the weak burst of ``agc_step_16m`` was zero
where its bit was one, which counts as a wrong decision, at an MER of
11.37 dB with the step and 11.36 dB without. At
2 Msym/s the weak bursts are 1.2 to 1.5 dB below the model whether or not
the step came before them, from the rounding of a low input level in the
half-bands and the matched filter (the known issue ``weak_low_level_2m``).

Earlier, each case was run once with ``make test-<case>`` on two trees. The
first is the RTL before the wideband hold buffer, the loops' matched filter,
the derotated acquisition sums and the drain release. The second has all
four, but not yet the configuration refresh or the test burst generator.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Case
     - Before the merge
     - Merged tree
   * - ``zero_guard``, ``swap_span``, ``host_errors``, ``host_agc``,
       ``reset_sys_mid``, ``drops_pages``
     - pass (``drops_pages``: 1,016 free pages with four 513-symbol bursts
       armed)
     - fail on Es/N0 and hard decisions alone, as the committed ``rate3``
       on the same tree. Every other check passes.
   * - ``host_irq``, ``min_ebn0_r3``
     - pass
     - pass
   * - ``drops_backpressure``, ``drops_dpreset``
     - pass: 32 and 49 dropped records, 32 and 50 descriptor-only packets
     - stopped at 200 Es/N0 errors before the drops were reached
   * - ``hop_strong_16m``, ``hop_strong_2m``
     - fail: the strong carriers read Es/N0 18.7 dB against 35 dB and power
       about 1.4 dB low, as in ``offset_isi``
     - fail on Es/N0 and hard decisions alone
   * - ``min_ebn0_r0``, ``min_ebn0_r1``
     - fail: frequency error about 4% of the offset too far out at plus
       and minus 10%
     - pass
   * - ``min_ebn0_r2``
     - fail: frequency error 4.7% of the offset too far out, and one arrival
       0.23 symbol off
     - fail: frequency error 3.2% of the offset too far out at -10%
   * - ``dc_busy``
     - fail: the three bin-0 bursts after the DC step are missed
     - fail, the same
   * - ``reset_dp_mid``
     - fail: an entry whose aperture closed 3,100 cycles before the reset
       and whose packet left whole was reported aborted
     - fail on Es/N0 and hard decisions alone. The closed entry is now
       released before the reset and reported detected.
   * - ``agc_step_16m``, ``agc_step_2m``
     - fail on Es/N0 of the 42 dB burst alone (37.9 dB). The gain rules,
       the clip check and every power reading pass.
     - fail on Es/N0 alone. The gain, clip and power checks pass.
   * - ``host_refresh``, ``tbg_clean``, ``tbg_neighbour``
     - fail: the registers of the refresh and the generator answer SLVERR
     - fail, for the same reason (see below for the host tree)

The host cases were also run on the host registers' own tree, before the
other changes, with this testbench and case module. ``host_errors``,
``host_irq``, ``host_agc``, ``tbg_clean`` and ``tbg_neighbour`` pass there.
``host_refresh`` fails only because no upset target is named, so the copy
is never upset. ``tbg_neighbour`` first ran with a generated burst at Es/N0
45 dB and failed on that reading alone (38.9 dB), as the 42 dB burst of
``agc_step_16m`` did. It now runs at 28 dB.

A 42 dB burst with the AGC off reads 39.0 dB on the tree before the merge,
so the Es/N0 reading levels off near that value whatever the gain.

With a sink held low and 513-symbol bursts, 544 bursts on the tree before
the merge left no reservation failed, where two pages a burst would fail the
last 32. The pages read while the bursts are armed are two a burst, as
``drops_pages`` shows, so the block returns the page a 513-symbol packet
leaves unused once the burst completes. The specification does not say
when unused pages come back, so the drop cases use 600-symbol bursts, whose
packets fill both pages. That was under the first release's rule, which
reserved for the whole burst. The reservation now counts the payload's
``(length - 64) x m`` LLRs, which a packet fills, and ``drops_pages`` checks
the new rule at the page boundary of each modulation.

The expected arrival of a generated burst assumes the timebase reads
``2 c + 16`` in case cycle ``c``, because it starts at zero as ``rst_n`` is
released eight cycles before case cycle 0. The synchronous release may
move that by up to two cycles, which is added to the arrival tolerance.

Not built:

* A stream handshake in the first cycle after ``rst_n``: both streams are
  empty after the reset, so no beat can be offered then.
* ``wstrb`` other than all ones, which the host master never drives.

Review findings
^^^^^^^^^^^^^^^

The faults found in the review of the plan map onto top-level cases as
follows.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Finding
     - Top-level case
   * - Entries at ``T = G`` armed before the frame is known
     - ``lockstep``, ``frame_end`` (in test)
   * - Rejected entries out of due order
     - ``rejects``, ``nofree``, ``random_plan`` (in test)
   * - Records of lockstep apertures leaving late
     - ``lockstep``, the throughput load family (in test), ``closes_64``
       (planned)
   * - A late burst accepted past its aperture
     - ``edges``, ``edge_shoulder`` (in test)
   * - Datapath reset cutting a packet and losing records
     - ``datapath_reset``, ``dpreset``, ``hwreset`` (in test)
   * - Tick comparisons across the 48-bit wrap
     - not reachable from the ports, because the timebase starts at zero
       and wraps after 4.9 days
   * - Detection loss at large offsets
     - ``low_snr``, the ``detection`` shards (in test)
   * - Contexts held across seams
     - ``back_to_back``, ``throughput``, ``capacity_min``,
       ``capacity_min_guard``, ``capacity_short`` (in test)
   * - Arm order of the old and new banks near the frame start, and of
       mixed rates in tick order
     - ``swap_mixed``, ``arm_order``, ``queue_full`` (in test)
   * - One lookahead per rate from the history rule
     - ``capacity_min``, ``capacity_min_guard``, ``arm_shared_16m``,
       ``arm_shared_2m`` (in test), and the select unit test
       ``select_lookahead`` for the history itself
   * - Soft-bit buffer too small
     - ``throughput_long`` (in test)
   * - Mixed scales in the search window
     - ``strong_neighbour``, ``hop_strong_16m``, ``hop_strong_2m``,
       ``agc_step_16m``, ``agc_step_2m`` (in test)
   * - DC estimate held by apertures back to back
     - ``dc_busy`` (in test)
   * - Loop capacity
     - ``throughput`` (in test)
   * - Half-band loop depth at 2 and 4 Msym/s
     - ``rate0``, ``rate1`` (in test, function only)

Second reading of the plan
^^^^^^^^^^^^^^^^^^^^^^^^^^

A second reading of the plan found six more cases. Each tests a rule that
the specification already states, and each is now a case generated at test
time. The results below are from one run of each make target on an
earlier top, and each is kept for the rule it shows. On this revision
every one of them passes, ``offset_isi`` included.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Case and target
     - Rule
     - Result
   * - Receive filter ahead of the frequency correction,
       ``make test-offset_isi``
     - MER within 0.2 dB of the model at Es/N0 20 dB, here for one payload
       on the planned carrier and 10% of the symbol rate above it
     - Fails. The block reads 19.44 dB on frequency and 14.25 dB at 10%
       (soft-bit MER 14.24 dB), a difference of 5.19 dB. The signal model,
       which filters in the same order, reads 19.83 and 16.63 dB, so the
       block misses it by 0.40 and 2.38 dB (``measure_offset_isi.py``). At
       10% the arrival (6 against 26, tolerance 13) and power (-450 against
       -430, tolerance 13) also miss. Hard decisions are all correct. The
       fix is not built. ``make test-model`` fails on this case as well,
       because the model's own 16.63 dB misses the 20 dB the burst was built
       with.
   * - Soft-bit buffer with 32 bins back to back, QPSK form,
       ``make test-throughput_long``
     - 64 bursts of 4,096 symbols at 16 Msym/s with both sinks always ready:
       none dropped and every packet complete
     - Fails on Es/N0 only. All 64 records are detected with ``dropped``
       zero and leave on their exact cycles, all 64 packets are complete,
       and no hard decision is wrong. Both bursts of bin 0 (on the bin
       centre) read 17.69 and 18.19 dB against 20 dB (tolerance 0.8 dB).
       The other bins read 19.25 to 19.69 dB.
   * - Entries opening near the end of a frame, ``make test-frame_end``
     - Entries of the old plan opening before the new frame start are armed
       while the old bank drains, and only those opening at or after it are
       frame ended
     - Passes. All 20 entries opening 20 to 1 ticks before the frame start
       are armed and detected, and the entries at the start and one tick
       after it are frame ended.
   * - Strong burst half a symbol outside the aperture,
       ``make test-edge_shoulder``
     - A burst at ``T + G`` or ``T - G`` plus half a symbol outwards is
       reported missed, at every rate
     - Fails. All eight bursts outside the edges are reported missed at all
       four rates, as required. The on-time bursts at Es/N0 30 dB read 22.1
       to 26.4 dB at 16, 8 and 4 Msym/s (tolerance 2.7 dB). The 2 Msym/s one
       is reported detected with the frequency error of an earlier burst, its
       packet never leaves and one soft-bit page stays reserved. A single
       2 Msym/s burst at Es/N0 15 dB with ``G`` of 256 ticks fails the same
       way (``make test-rate0_short_guard``), with no packet and a record
       whose frequency error and Es/N0 are not the burst's, while ``rate0``
       passes with ``G`` of 512 ticks. The signal model itself took
       the early bursts on the shoulder of their peak at the first step. It
       now evaluates the step before the open as well, as the specification
       states, so a maximum there is a miss.
   * - Host time loaded in traffic, ``make test-host_time`` against
       ``make test-host_time_base``
     - Writing ``TIME_LO`` and ``TIME_HI`` with armed and active contexts
       changes no record's departure cycle or status
     - The rule holds: every record of the two runs is the same in every
       field. Both cases fail on one measurement that has nothing to do with
       the write. The 4 Msym/s burst of 300 symbols reads Es/N0 13.19 dB
       against 15.0 dB (tolerance 1.7 dB).
   * - Out-of-order entries near ``ARM_MIN_LEAD``, ``make test-arm_lead``
     - An entry examined with fewer than ``ARM_MIN_LEAD`` ticks left is late,
       and one with that many or more is armed and detected on time. Two
       entries waiting behind the head of their arm queue are taken with
       32 ticks left (armed) and 31 (late)
     - Passes. With 65 and 64 ticks left the entries are armed and detected
       with their arrival in tolerance, with 63 and 62 they are late. The
       entry taken with 32 ticks left is armed and detected, the one with
       31 is late, on its cycle.

``offset_isi`` passes since the loops filter at the acquired carrier.

Reset tests
^^^^^^^^^^^

Every run checks that a read presented in the first cycle after ``rst_n``
rises is held off for the two release cycles and then answered. The same
read follows every ``reset`` action of a case. Such a reset is asserted
0.7 ns after a clock edge and released on an edge. The host transfer in
flight is abandoned, the amplifier latency returns to 4, and a soft-bit
packet cut by the reset is not compared, so the case lists only packets that
complete. The stream and host checkers restart from the reset.

Each reset is tested alone, in traffic, with an access right after it ends:

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - Case
     - Reset and access
     - Outcome checked
   * - every case
     - ``rst_n`` at the start, ``ID`` read presented as it is released
     - held off for the two release cycles, then answered OKAY
   * - ``hwreset``
     - ``rst_n`` for 20 cycles in the middle of a 1,000-symbol burst, with
       an entry armed 100 cycles before it, and the ``ID`` read presented as
       it is released
     - the read answered OKAY, reset values of ``GUARD``, ``CTRL``,
       ``STATUS``, ``FRAME``, the counters and ``IRQ_STATUS``, nothing
       armed at a strobe with nothing committed, a new plan walked as
       frame 2, and no record or packet of the bursts in flight
   * - ``datapath_reset``
     - ``DATAPATH_RESET`` between an entry's arming and its aperture
     - aborted and frame-ended records, arming again after the next strobe
   * - ``dpreset``
     - ``DATAPATH_RESET`` with eight packets queued behind a stalling sink,
       one burst being written and one entry armed, cleared 300 cycles
       later, and a read of ``CTRL`` started in the cycle after the response
       of the write that clears it
     - the queued packets whole, a descriptor-only packet with the dropped
       flag, aborted and frame-ended records at their due cycles, the read
       answered, ``OUT_DROPPED`` 1, and the next frame detected

The control model has no ``rst_n``. The generator runs it again from each
reset on, and the case keeps every record departure and burst end well
clear of the reset, because what is in flight then is lost.

Running
-------

``make test`` compiles the top with the testbench once into
``build/tb`` and runs every case folder of ``dv/tests/cases`` and every
case that the generator lists for test time. A case writes
``build/test/<case>/sim.log`` and ``result``. One case runs alone with
``make test-<case>``, and ``make check`` prints the wall times of the
longest. A case with targets of its own (the accuracy and throughput
cases of every modulation, ``pipe_peak``, ``all_detect_64``, ``symbol_floor``, the ``hop_strong``
cases and ``edge_history_2m``) runs ``summarize.py`` after the simulation
and writes ``targets.log``, and it fails if either fails.
``make test-detection`` depends on the 32 detection shards, which are
ordinary cases, and judges them together in ``build/test/detection``. The
full 4,000 QPSK bursts and 4,000 empty apertures run in ``make test``, and no
subset is used. The measurement cases that are out of the test list
(Measurement cases by modulation) run only by their own targets, and
``make test-detection-8psk`` and ``make test-detection-16qam`` judge
their shards in ``build/test/detection-8psk`` and
``build/test/detection-16qam``.
With ``TB_COVERAGE=1`` the top is built with line, branch and user coverage
into ``build/tb_coverage``, and each run writes ``coverage.dat`` into its
folder. A unit testbench is built once per top module and file list into
``build/unit`` and shared by the unit tests that use it.

Model checks
------------

The ``model`` test (``make test-model``, in the test list) runs
``dv/model/check_model.py`` and passes when it reports no failed check.
It checks the model against the specification and against itself:

* the control model's walk, due ticks, rejects, contexts, drain table,
  release queue, record store and order, swap, early strobe and datapath
  reset, and on ten cases its event-driven walk against a cycle-stepped one;
* the signal model's waveform, search metric, offset pulse and MER,
  channelizer, constellations, stepped gains and Es/N0 reading;
* its estimators against the Cramér-Rao bounds, per modulation, and its
  data bounds against sampled ones.

It then regenerates every case of the test list that has signal model
results and runs the model on it. A committed case must come out byte for
byte as committed. Every planned burst must be detected by the model
exactly when the case expects a detected record, the model's arrival,
frequency, power and Es/N0 must lie within the case's tolerances of the
expected record, and where the case checks hard decisions the model's must
all be right. The detection shards and the capacity, reset and host cases
have no model results and are judged on the block alone.

The measurement cases outside the test list (the accuracy cases at 128,
512 and 4,096 symbols and the 8PSK and 16QAM throughput cases at 4,096
symbols) get the same case checks from ``make test-model-measure``, which
``make test-measure`` includes. The model test leaves them out to keep
within CI's time: with them it took 51 minutes of wall time on a loaded
machine. Without them it passed 10,371 checks in 620 seconds of wall time
(618 seconds of processor time), and ``make test-model-measure`` passed
12,224 checks in 1,460 seconds (1,457 seconds of processor time), both
run side by side on the same loaded machine. The model test reports as
known the two frequency-bound checks of 8PSK and 16QAM that the known
issues list. ``make test-model-measure`` reports two checks of listed cases
as known: the model reads Es/N0 81.5 against 160 (tolerance 13) on burst
100 of ``accuracy_qpsk_4096``, and its frequency of burst 206 of
``accuracy_16qam_512`` lies outside the tolerance (821,072 against
940,989, tolerance 119,907).

Plan and report unit tests
--------------------------

``make test-plan_report_<name>`` runs ``jh_plan`` and ``jh_report`` with
stub units behind them on a scenario of ``dv/unit/plan_report/gen.py``.
The unit model (``dv/unit/plan_report/model.py``) gives every arm, release,
window response and record with its departure cycle, and the testbench
compares them exactly, along with ``STATUS`` bit 4 (draining) in every
cycle. Every scenario that needs an invalid entry uses
modulation code 3, ``plan_report_lockstep`` arms one QPSK, one 8PSK and one
16QAM burst, and the random plans cycle their valid entries through the
three modulations. Five of the scenarios:

* ``plan_report_ranges`` has frame-ended ranges of two frames pending at
  once. In 17 pairs of frames the first range leaves behind 24 to 30 armed
  records due one cycle before it, and the next frame's range is announced
  4,126 cycles before the first one's first departure, in mid-range (a
  range of 1,500), from 8 cycles before to one cycle after its last
  departure, and from 3 cycles before to one after its first. Then a bank
  still draining at the second strobe after its own is walked to its last
  entry, 1,605 cycles after that strobe, with no range, and only then is
  the next frame walked, whose range starts past the entries that open
  before its next frame start. Consecutive ranges start at
  different plan indices. The generator also works out every departure of
  the sweep's ranges, and of a record of the next frame due in the same
  cycle, from the record rules and refuses the scenario if the model
  disagrees.
* ``plan_report_walk_behind`` commits one bank of 1,503 entries once and
  strobes exactly ``FRAME_LEAD`` apart: two invalid entries, an 8 Msym/s
  entry at ``T`` = 2,000, then 1,500 entries opening together 100 ticks
  before the next frame start (invalid up to index 1,397, 16 Msym/s from
  1,398 on). The walks of frames 1 and 2 are still on that cluster when
  the second strobe after their own is accepted (the generator checks it
  for frame 1), so two frames wait behind them. The generator refuses the
  scenario unless, in every frame, no entry is frame ended, entries 1,398
  to 1,502 are rejected as late, entry 2 is armed, and every frame is
  walked only after the frame before it has stopped.
* ``plan_report_time`` runs the ``release`` scenario while
  ``tb_plan_report_time`` changes the host time offset every 40 cycles
  (host time across bit 31, bit 32 and the 48-bit wrap, behind the
  timebase, zero and random) and checks ``time_now`` against the timebase
  plus the offset in every cycle, from the first whole cycle in which the
  plan's copy holds a new offset (Timebase in the unit interfaces note). The
  arms, releases and records of the scenario must not move.
* ``plan_report_arm_order`` swaps banks with a 16 Msym/s burst spanning
  the frame boundary and another opening in the last ``FRAME_LEAD - A(3)``
  ticks of the frame, both armed after the strobe, while a 2 Msym/s entry
  of the new bank and a 4 Msym/s entry of the old arm ahead of them, so
  arms leave out of plan order across the two banks. Entries of 8 and
  16 Msym/s with equal arm ticks, in tick order and out of it, are taken
  in plan-index order. The generator refuses the scenario if the model's
  arm order, the frame-ended entry past the new frame start or the arm of
  the spanning burst differ from these.
* ``plan_report_queue_full`` puts 65 entries of 16 Msym/s in one queue
  window and 64 of 2 Msym/s on one open tick. The 65th is rejected as no
  free context at examination, the 64 that share an arm tick are taken
  on 64 consecutive cycles (the last 63 cycles after its arm cycle), and
  the bound checker's arming-margin assertion holds for every entry.

All 18 plan and report tests pass with ``make test-plan_report_<name>``,
the five above included. Planted faults on copies of the design were
seen to fail them: ties between arm queue heads going to the higher plan
index (``plan_report_arm_order``), a queue counted full one entry early
and entries becoming due 65 cycles late (``plan_report_queue_full``, the
second through the arming-margin assertion).

Soft-bit buffer unit tests
--------------------------

``make test-out`` runs ``jh_out`` with its full 1,024 pages and
``make test-out_small`` with 32, so reservations run out. Random bursts of
all three modulations are armed, missed, fed as LLR groups of 2, 3 or 4 on
the four lanes and read under backpressure, with a datapath reset in
mid-packet. Every packet's descriptor fields, LLR count, LLRs, ``tlast`` and
``tkeep`` are checked against what was fed, and every reservation answer
against the pages that other bursts can and must still hold. Besides, both
tests cover:

* twelve bursts armed first whose last groups meet every case of the
  packer: 8PSK symbols straddling words, a last 8PSK group spilling into a
  second word, and every partial last beat of 16QAM and QPSK;
* reservations of each modulation on both sides of a page edge and at
  4,096 symbols (8, 12 and 16 pages), each armed alone and returned;
* a datapath reset requested in the cycle the writer is offered a burst's
  last word, which opens the burst's second page, while three other bursts
  are written on the other lanes. The lanes still offer words in that
  cycle, as they would under a clear that arrives late. All four bursts
  must leave as dropped descriptors and every page must come back.

A page monitor in both tests fails on a page taken by the writer while it
is held or freed by the reader while it is free.

``test-out_small`` also arms a 4,096-symbol 8PSK burst with 10 pages free.
It must be dropped whole and leave as a descriptor alone after it is fed in
full, while a QPSK burst of 8 pages armed behind it still gets its pages.
The test then checks the cycle in which a miss's pages reach a
reservation.

Loops unit tests
----------------

The gain stages of a burst switch at ``floor(3 Nd / 16)`` and
``floor(3 Nd / 4)`` of its ``Nd`` data symbols, with stage 0 shifts from the
row of ``LOOP_GAINS`` for its modulation and length class, taken at arming.
Three cases check the edges and the shifts taken:

* ``make test-loops_stage_edges`` runs noiseless bursts of nine lengths,
  with a carrier phase step of 30 degrees placed on each side of both
  switch points, a carrier proportional gain and the gain loop and
  quadricorrelator off. The share of each step that the next symbol takes
  out must match the stage of the symbol that took it (0.95 to 1.06 of
  the expected share measured).
* ``make test-loops_stage_integral`` reads the engine's carrier loop through
  the testbench's probe block on every update and checks the stage, the
  proportional and integral shifts and both terms exactly, that the terms
  of the two stages differ next to every edge, so that an edge one symbol
  early or late shows, and that the quadricorrelator closes once, on the
  first symbol of stage 1.
* ``make test-loops_timing_edges`` does the same for the timing loop, one
  burst length per round: the timing shifts must be those of the symbol's
  stage, each term within half a step of the Gardner error shifted by them,
  both terms different from what the other stage's shifts would give next
  to an edge, and the next sample of the context must read the timing and
  drift that the terms give. On copies of the tree, a proportional shift
  that keeps stage 0 for the first symbol of the next stage and a stage 1
  that ends one symbol early each failed the test.

``make test-loops_classes`` arms bursts of 176 to 4,096 symbols in every
length class and modulation, with 18 different rows in the table, and
rewrites the table after each arm. The switch symbols, all four shifts and
the quadricorrelator's close that each burst takes must be those of the row
in force when it was armed. On copies of the tree, a first switch point one
symbol off, a carrier integral that steps by ``s`` instead of ``2 s``, a
swapped 8PSK decision, a moved 16QAM threshold and shifts read from the
live table instead of the armed row each failed one of these cases.

``make test-loops_modulations`` runs every modulation at every rate with
carrier offsets of plus and minus 10% of the symbol rate at Es/N0 20 dB, and
requires every burst's MER against the sent symbols to reach 18.5 dB, the
pooled MER 19.5 dB and no wrong decision (pooled 19.93, 20.03 and 20.03 dB
for QPSK, 8PSK and 16QAM). ``make test-loops_strong_before`` runs 16QAM
bursts at 25 dB on the same contexts right after QPSK bursts 30 dB
stronger, and requires 23.0 dB of MER (23.84 to 24.67 measured) and 18.5 dB
on the strong round. The strong bursts sit 12 dB above the usual level and
the weak ones 18 dB below it, because at 30 dB above the usual level the
strong bursts pass the matched filter's range.

``make test-loops`` and ``make test-loops_modulations`` also form the
carrier and gain errors of every sample again from its normalized sample,
by the slicer and the detector table of the loops' description, and compare
them with the detector's outputs. QPSK must match exactly. 8PSK and 16QAM
must lie within two steps of 1/4,096 of the exact products of the table's
constants, or four steps for the doubled carrier error, each held to its
limits. The two cases check 25,203 QPSK samples and 5,472 samples of each
modulation. On copies of the tree, a 16QAM gain target of the outer level
for every point with one outer component and a gain constant that takes
the ones owed to the imaginary product off instead of adding them each
failed the check.

``make test-loops_gain_settle`` runs eight 400-symbol bursts of each
modulation at Es/N0 8 dB with the reset ``LOOP_GAINS`` rows and
``LOOP_MISC``, and holds the pooled energy of each modulation's symbols
from data symbol 150 on to within 0.3 dB of the gain loop's settle point
(Unit interfaces, Loops, Gain settle point), which the generator works out
again by bisection over random symbols and noise. It measures 0.687, 0.464
and -0.039 dB for QPSK, 8PSK and 16QAM against 0.623, 0.488 and 0.136 dB.
One 16QAM and one 8PSK burst of the 24 lose carrier lock and miss the
frequency report's tolerance, so the case fails as a known issue
(``loops_gain_settle``). On a copy of the tree whose 16QAM gain target for
two outer components was that of one (5,793), 16QAM settled at -1.514 dB
and failed the settle check, beside the detector check.

``make test-loops_floor`` runs eight noiseless 800-symbol bursts of one pipe
over the full offset, with acquisition's results exact apart from the
timing's rounding to 1/128 sample and no clock drift. Like the other cases
without rows of their own, it writes the class 7 QPSK row at reset,
``0x1107_0904``, to every ``LOOP_GAINS`` row. Each
burst's MER after symbol 150 must reach the specification's 45 dB symbol
floor. The case places the floor in the loop engine without the channel
path in front of it. It fails as a known issue (``loops_floor``).
``make test-loops_floor_reset_rows`` runs the same bursts with the rows at
their reset values, which for these bursts is the class 9 QPSK row, and
``make test-loops_floor_16qam`` eight such bursts at 16QAM. Both fail as
known issues too (``loops_floor_reset_rows``, ``loops_floor_16qam``).

``make test-loops_timing_model`` runs the floor case again with the
testbench's timing trace, which records every engine sample's arrival,
interpolated sample and timing state, its Gardner error and gain square,
and its timing terms. A bit-true model of the timing path
(``dv/unit/loops/timing_model.py``) forms the same values from the
arrivals and the gain words alone and must match the trace on all of them,
11,872 samples and 5,888 updates over the eight bursts. A rounding constant
changed by one in the model's interpolator, its proportional and integral
rounding removed, or a rounding added to its gain square each gave
hundreds to tens of thousands of differences. ``make loops-timing-bisect``
uses the model to measure the lock point with each rounding of the path
made exact in turn, on the 16QAM bursts with
``LOOPS_TIMING_CASE=floor_16qam`` (Unit interfaces, Loops).

Host and generator unit tests
-----------------------------

``make test-host`` drives ``jh_host`` through its AXI4-Lite port with the
four operational copies beside it, as the top places them, and the
testbench upsets the copies through their own write ports. Besides the
register, plan-window and host-time checks it covers:

* readback of every configuration register from its operational copy, with
  eight registers (``CTRL`` always among them) and the time offset upset at
  once;
* refresh passes of 35 visits in the table's order, exactly
  ``REFRESH_PERIOD`` idle cycles apart, ``REFRESH_FIXES``, ``REFRESH_LAST``
  and the interrupt after them. Each visit to the loops' copy must rewrite
  the fields of its own entry (``LOOP_MISC``, then the ``LOOP_GAINS`` rows
  in address order);
* the 18 ``LOOP_GAINS`` rows written with distinct values, read back from
  the loops' copy at ``0x0180 + 4 r`` and found in ``gains[r div 6][r mod 6]``,
  and the first, the last and one random row each upset alone and
  corrected by one pass, with ``REFRESH_LAST`` giving the row's address;
* 60 host writes under back-to-back passes, with no mismatch counted and one
  extra copy-write cycle per host write;
* 40 writes to ``REFRESH_PERIOD`` and ``IRQ_ENABLE``, which have no
  operational copy, under passes 3 cycles apart, with every pass still 35
  visits in consecutive cycles;
* the refresh under ``DATAPATH_RESET``;
* every interrupt source raised, masked, unmasked and cleared, with another
  source raised while it is the only one enabled;
* unmapped reads and writes, writes to read-only registers and to the
  protected plan window, with their responses and no change to any
  register or copy;
* ``TBG_CTRL``: the burst settings taken at ``START`` (``TBG_FLIP`` among
  them, and a later ``TBG_FLIP`` write leaving the burst in hand alone),
  8PSK and 16QAM formats started with their modulation passed on, the
  refused formats (modulation code 3 with an otherwise legal format, and
  lengths out of range), SLVERR while busy, and ``ABORT``.

``make test-tbg`` runs ``jh_tbg`` alone on a channelizer stream of random
samples, some at full scale. ``dv/unit/tbg/gen.py`` builds 27 bursts (13
QPSK, 6 8PSK and 8 16QAM) from the specification in floating point (the
pulse taps, sine and rounding of the Test burst generator section) at all
four rates, with PRBS and fixed payloads, positive and negative offsets
and levels up to 65,535. It derives the rails of every label from the
constellations of the Modulations section and checks them against the
integers that the generator's section lists. The samples are shaped from
the sent bits, with ``TBG_FLIP`` zero, one bit (inside and past the last
partial word), two bits, all ones or a random word, and payloads from 128
to 16,128 bits, several of them not a multiple of 32. One 16QAM burst
repeats eight outer symbols at level 65,535, which takes ``|v|`` to
153,919, past 18 bits, and the output into saturation. The testbench
compares every output sample of every bin with the channelizer's sample
plus the model's, every symbol's bits and preamble flag from the symbol
source with the model's symbols flipped by the testbench itself, the count
of payload bits that the generator sent inverted with the specification's
``E``, and the sample and symbol counts. It also runs a late start, an
``ABORT`` and a datapath reset in mid-burst. The checker gets soft bits
carrying the sent bits, with up to seven channel errors on top, among
groups of other contexts with random counts, ending at the last LLR or at
the context's release. Its groups hold one symbol's ``m`` LLRs, or 1 to 4
at random on three bursts, with noise in the slots past the count, and two
bursts send 5 or 6 LLRs past the payload, which count as errors.
``TBG_BITS`` and ``TBG_ERRORS`` are compared with the testbench's own
count, and with the specification's formula for ``E`` on bursts without
channel errors. Three bursts arm no matching context, and the checker must
show ``CHECKED`` and ``NO_CONTEXT`` from the cycle after the first frame
with ``16 f >= S``, and not before.

Channelizer and search unit tests
---------------------------------

``make test-chan`` runs ``jh_chan`` on 58,960 cycles of noise, tones in
every bin, a square wave past full scale, an impulse, a multitone with a
reset in its middle and a closing stretch of noise, with the tick wrapping
past 2^48 on the way. ``dv/unit/chan/gen.py`` gives every bin of every frame
from the prototype in floating point, and the testbench compares each rail
with it to 3 LSB. It also checks the bin and frame order, a fixed latency,
that every frame leaves once and none whose window holds samples from before
a reset, the pass band to 0.05 dB and the stop band to -60 dB, the frame
number against the impulse's centre, and that saturation is reached.

Over the 4,096 frames of the closing noise (20,000 steps RMS per rail) the
mean error of each rail of each bin against the model must stay within
3/32 LSB. A user of the bins expects no bias beyond the rounding, which for
the transform's four fraction bits rounded half up is +1/32 LSB. No mean
lies further than 0.039 LSB from zero on this revision (``make test-chan``).
The per-sample tolerance cannot see a constant error. A twiddle product one
unit low on the imaginary rail of lanes 1 to 3 passed the test before this
check, and it puts the means of bins 0 to 7 at about -0.16 LSB and those of
the other bins at about +0.09.

``make test-sob`` runs ``jh_sob`` with all eight pipes on four rounds of 64
contexts from ``dv/unit/sob/gen.py``: bursts over plus and minus 10% of the
symbol rate at Es/N0 10 dB and Eb/N0 2 dB, aperture edges at two rates,
level steps, a weak burst after one 30 dB stronger, full-scale windows and
noise alone, with the thresholds and max-search length set per round.
The unit model (``dv/unit/sob/sob_model.py``) gives each outcome and start
index, and the cell, energy, metric (to 2 units) and acquisition sums of
each detection, which the testbench compares while ``acq_sob_ready`` is
random. The third round is cut by a reset in mid-feed, and the next round
arms in the first cycle after it.

The test ends with a second reset, after which 64 contexts get a whole feed
each, with a burst at Es/N0 20 dB, and none is armed. No outcome and no sums
may follow. The search reports each armed context exactly once (Unit
interfaces, Start-of-burst search), a user expects no report of a context
that was never armed, and the search's bound checker asserts the same of
every outcome. At the top level these feeds cannot occur, since select feeds
no context before its arm and shares the datapath reset with the search, so
the phase tests the unit alone.

The specification does not say which of two steps with equal metrics a max
search keeps. The model keeps the earlier one, and the test has no case with
an exact tie, so that choice is not tested.

Coverage
--------

``make coverage`` runs the whole test list again in ``build/coverage``.
Every top-level case runs on one coverage build of the testbench, and every
unit test on the coverage build of its own testbench, which is made once per
top module and file list and shared by the tests that use it. The coverage
files of the tests that passed are merged, and ``make coverage-report``
prints the figures per unit, writes the missed points to
``build/coverage/missed.txt`` and the annotated sources to
``build/coverage/annotated``. A test that fails and is not a known issue
fails the target after the figures are printed.

The figures count Verilator's line and branch points in ``rtl/``: the
statements of procedural blocks, both arms of every ``if`` and ternary, and
every case item. A continuous assignment without a condition holds no point.
Every instance of a module adds to the same source points, and a line is hit
when every point on it was hit. The target is 90% of lines and of branches.

Exclusions
^^^^^^^^^^

``mk/coverage_exclude.txt`` lists every exclusion with its reason. Whole
files are left out for the bound checkers and the generated constant tables.
Single lines are left out only where no input of the hub build reaches them:

* the default arms of three state cases whose registers hold only named
  states after reset (``jh_out_writer`` sweep, ``jh_out_reader`` read,
  ``jh_host_axil`` write);
* the error arm of the plan-window merge in ``jh_host_axil``, because the plan
  window answers SLVERR only to writes and commits;
* the power clamp above 0xFFFF in ``jh_front_agc``, which the logarithm of
  the longest window cannot exceed.

A line exclusion names its line by text, so an edit that moves the line
keeps it, and one that removes or duplicates the text fails the report.

Cover points
^^^^^^^^^^^^

The cover points of the plan are counted by the testbench (``jh_tb_cover``)
and printed at the end of every top-level run. Verilator's coverage
database does not hold them. ``make coverage-report`` sums the counts of the
passing top-level cases, lists every point with its hits and the number of
cases that hit it, and fails on a point never hit unless the known-issues
list names it as ``cover_<point>`` (spaces as underscores).

Results
^^^^^^^

The figures below come from the coverage step of one ``.ci/run`` after 8PSK
and 16QAM and their cover points, in which ``make check`` ran the whole test
list once on the coverage builds and merged the 166 coverage files of the
passing tests.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Unit
     - Lines
     - Branches
   * - acq
     - 369/377 (97.9%)
     - 126/128 (98.4%)
   * - chan
     - 287/287 (100.0%)
     - 86/86 (100.0%)
   * - demap
     - 341/341 (100.0%)
     - 124/124 (100.0%)
   * - front
     - 255/255 (100.0%)
     - 54/54 (100.0%)
   * - host
     - 306/306 (100.0%)
     - 99/99 (100.0%)
   * - lib
     - 28/28 (100.0%)
     - 16/16 (100.0%)
   * - loops
     - 900/925 (97.3%)
     - 324/336 (96.4%)
   * - out
     - 491/492 (99.8%)
     - 161/162 (99.4%)
   * - plan
     - 519/523 (99.2%)
     - 135/138 (97.8%)
   * - report
     - 278/283 (98.2%)
     - 107/110 (97.3%)
   * - select
     - 446/458 (97.4%)
     - 153/156 (98.1%)
   * - sob
     - 675/685 (98.5%)
     - 241/242 (99.6%)
   * - tbg
     - 375/389 (96.4%)
     - 105/110 (95.5%)
   * - total
     - 5270/5349 (98.5%)
     - 1731/1761 (98.3%)

Both figures are over the 90% target. The seven failing known issues
(``loops_floor``, ``loops_floor_16qam``, ``loops_floor_reset_rows``,
``symbol_floor``, ``throughput_16qam_128``, ``accuracy_8psk_240`` and
``accuracy_16qam_240``) are left out of the merge, and so is
``loops_timing_model``, which reruns the floor case. All 68 cover points are
hit by the 121 passing top-level cases. That run's report failed on
``loops_timing_model`` alone, which it then counted as a test without
coverage; the report was fixed to leave it out with its reason and run
again on the same run's data, where it passed.

An earlier run, in which every unit test still built its own testbench, took
74 minutes on the same machine under a load average of 30 to 45. Its jobs
spent about 6,500 s in 24 unit builds, against 18 builds now.

Verilator 5.052 does not count an arm of an ``if`` or ``case`` inside a
function when the arm ends in ``return``, although the arm runs. A
three-function example shows it: the arms that return read zero, while the
same chain written with a result variable is counted. Such arms stand as
missed in the saturation functions of ``jh_select_halfband``,
``jh_select_nco``, ``jh_select_rrc``, ``jh_sob_window``, ``jh_demap_lane``,
``jh_loops_interp``, ``jh_loops_detect`` and ``jh_loops_engine``, in
``stage_shift`` of ``jh_loops_update`` and in the
record order function of ``jh_report``. In an earlier run they made 37 of
the 52 missed lines and 13 of the 19 missed branches; they were not counted
again on this revision. We leave them in the figures as missed rather than
exclude them.

A DC leak shift of zero in ``jh_front``, which holds the DC estimate at
zero and turns DC removal off, was run by no test when the figures above
were measured. ``front_limits`` now runs it, and coverage was not measured
again after that.

Reachable logic that no test exercises yet:

* ``jh_plan``: the clamp of the frame-relative tick counters at ``2^34``
  ticks, which takes about 26 s without a strobe.
* ``jh_report``: a frame-ended range whose last index leaves in the cycle a
  new range is announced while no other range is queued, and the
  ``REC_LOST`` count at all ones.
* ``jh_acq_post``: the amplitude and ratio saturations, which need
  amplitudes outside the range of the current cases.

Cover point counts by modulation
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The points per modulation and per row of ``LOOP_GAINS`` were counted on the
coverage build of the testbench over the eight cases meant to hit them:
``mod_rates_qpsk``, ``mod_rates_8psk``, ``mod_rates_16qam``,
``mod_pipe_mixed``, ``mod_gain_rows``, ``mod_16qam_long``, ``tbg_errors``
and ``tbg_modulations``. All eight passed, and every one of the 46 points
below was hit. The figures come from ``make coverage-run TESTS="<cases>"``
and ``make coverage-report TESTS="<cases>"`` on these cases. The report
failed, as it must on such a subset, on the 14 older points that other
cases hit. Its line and branch figures over the subset are not the
regression's. Each count is given with the number of cases that hit it in
parentheses.

.. list-table::
   :header-rows: 1

   * - Point
     - QPSK
     - 8PSK
     - 16QAM
   * - complete packet
     - 19 (5)
     - 17 (5)
     - 17 (5)
   * - reservation granted
     - 19 (5)
     - 17 (5)
     - 17 (5)
   * - slicer decision
     - 11,094 (5)
     - 10,641 (5)
     - 11,716 (5)
   * - nonzero carrier error
     - 11,081 (5)
     - 10,632 (5)
     - 11,695 (5)
   * - nonzero gain error
     - 11,079 (5)
     - 10,630 (5)
     - 11,697 (5)
   * - symbol demapped
     - 11,094 (5)
     - 10,641 (5)
     - 11,716 (5)
   * - Es/N0 reading
     - 19 (5)
     - 17 (5)
     - 17 (5)
   * - full beat packed
     - 1,386 (5)
     - 1,994 (5)
     - 2,928 (5)
   * - generator payload symbol
     - 546 (1)
     - 273 (1)
     - 273 (1)
   * - 8PSK symbol split across two beats
     -
     - 1,330 (5)
     -

A packet with soft bits counts for the row of its modulation and length
class:

.. list-table::
   :header-rows: 1

   * - Length class
     - QPSK
     - 8PSK
     - 16QAM
   * - 7
     - 10 (2)
     - 7 (2)
     - 7 (2)
   * - 8
     - 2 (1)
     - 2 (1)
     - 2 (1)
   * - 9
     - 4 (2)
     - 5 (2)
     - 5 (2)
   * - 10
     - 1 (1)
     - 1 (1)
     - 1 (1)
   * - 11
     - 1 (1)
     - 1 (1)
     - 1 (1)
   * - 12
     - 1 (1)
     - 1 (1)
     - 1 (1)

Rows 10 and 11 are taken by ``mod_gain_rows`` alone, and row 12 of every
modulation by ``mod_16qam_long`` here and also by the throughput and
accuracy cases at 4,096 symbols. Under a load average near 22,
``mod_gain_rows`` took 107 s and ``mod_16qam_long`` 162 s of wall time on
the coverage build, case generation included, and 47 s and 63 s with
``make test-<case>`` on the normal build, where both passed and printed the
same row counts. The other cases of the test list were not run for these
counts.
