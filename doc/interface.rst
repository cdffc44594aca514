Jinhua-MCDD interface specification
===================================

The hub build takes two complex 12-bit ADC samples per cycle at 333.33 MHz,
splits them into 32 bins and demodulates up to 64 scheduled bursts at a time.
It answers every plan entry with one record on the record stream and every
detected burst with one packet on the soft-bit stream. This document gives
what is seen at the ports and registers, and is the reference for the
testbench and the model. Figures in it are the specification's.

Clock and reset
---------------

There is one clock, ``clk`` (333.33 MHz, 3.0 ns). ``rst_n`` is active low,
asserted asynchronously and released synchronously inside the block. It
clears all control state. After ``rst_n`` both plan banks are empty and the
block arms nothing until a bank has been committed and a frame strobe has
come.

The host can hold the signal path in reset with the ``DATAPATH_RESET`` bit of
``CTRL``. Setting the bit takes effect in the cycle after the ``CTRL`` write
is performed, in which the units that keep running already ignore the signal
path, and the signal path is cleared on the clock edge that ends that cycle.
It covers the front, channelizer, select, start-of-burst search,
hold buffers, acquisition, loops, demapper and the writer side of the
soft-bit buffer. The register file, the plan banks, the timebase, the plan
walk, the report unit and the reader side of the soft-bit buffer keep
running. While it is asserted:

* arming stops, and every entry whose context is held when it was
  asserted is reported with status aborted at its normal due cycle and
  releases its context at its drain cycle as usual;
* an entry waiting in an arm queue is rejected as aborted when the arm
  stage takes it;
* entries of the current frame that are not examined by the end of the
  frame are reported as frame ended;
* the packet on the soft-bit stream completes, and each burst still being
  written leaves as a descriptor-only packet with the dropped flag;
* the gain word holds its last value;
* ``FRONT_POWER`` reads 0xFFFF and ``FRONT_EVENTS`` reads zero, and both
  start from these values when the signal path leaves reset.

The walk resumes at the first accepted frame strobe after
``DATAPATH_RESET`` is cleared. The signal path leaves reset in cycle ``d``,
two cycles after the first cycle in which the bit is clear, and has to
fill before select can start a context. With ``t(d)`` the timebase in
cycle ``d``, the front delivers samples from tick ``t(d) + 128`` on, and
the channelizer's first bin frame is the first whose 512 input samples
all lie at or after that tick. This frame, numbered
``ceil((t(d) + 624) / 16)``, leaves the channelizer 357 to 364 cycles
after ``d``, depending on where ``t(d)`` falls in its frame.

An entry still waiting in an arm queue when the bit is cleared is
therefore armed only if the arm stage takes it ``RESTART_CYCLES`` (344)
cycles after ``d`` or later. Every entry taken before that is rejected as
aborted, and its record carries context zero and no measurements (Arming).
This covers every entry whose burst falls before the first bin frame, or
too soon after it for select to give the context its filter history.
Select starts a context no earlier than two bin frames before the frame
of the timebase in the cycle the arm command reaches it, two cycles after
the take (Unit interfaces, Select outputs). So 344 is the smallest
multiple of 8 cycles at which every entry taken then or later, at any
rate and however late it is taken, starts at least one frame after the
first bin frame, whatever the phase of ``t(d)``.

No AXI4-Lite transfer is accepted while ``rst_n`` is asserted or
during the two cycles of its synchronous release; the first transfer may be
presented in the cycle after that and is accepted normally.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 10 58

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock, 333.33 MHz.
   * - ``rst_n``
     - in
     - 1
     - Reset, active low.
   * - ``adc_pair``
     - in
     - 48
     - Two complex samples, ``{s1.im, s1.re, s0.im, s0.re}``, 12-bit two's
       complement each. ``s0`` is the earlier sample.
   * - ``frame_strobe``
     - in
     - 1
     - One-cycle pulse announcing a frame, synchronous to ``clk``.
   * - ``amp_gain``
     - out
     - 10
     - Gain word to the external amplifier, 1/16 dB per step, 0 dB at 512.
   * - ``s_axil_*``
     - 
     - 
     - AXI4-Lite slave, 18-bit address, 32-bit data, ``wstrb`` and ``prot``
       accepted. Responses OKAY or SLVERR.
   * - ``irq``
     - out
     - 1
     - Level interrupt, ``IRQ_STATUS`` and ``IRQ_ENABLE``.
   * - ``m_axis_llr_*``
     - out
     - 128
     - Soft-bit stream: ``tdata``, ``tkeep`` (16), ``tlast``, ``tuser``
       (descriptor beat), ``tvalid``, ``tready`` in.
   * - ``m_axis_rec_*``
     - out
     - 128
     - Record stream, one beat per record: ``tdata``, ``tlast`` (always 1
       with ``tvalid``), ``tvalid``, ``tready`` in.

Both streams follow AXI4-Stream: once ``tvalid`` is high it stays high and
the beat stays unchanged until ``tready`` is high in the same cycle.

Time
----

A tick is one ADC sample period (1.5 ns), so a cycle holds two ticks. The
block counts ticks on a 48-bit free-running timebase that is never
loaded. It reads zero in the first cycle after ``rst_n`` in which an
AXI4-Lite transfer can be accepted. The ADC pair presented in a
cycle whose timebase reads ``t`` carries ticks ``t`` (``s0``) and ``t + 1``
(``s1``). Every comparison of two ticks uses the sign of their 48-bit
modular difference.

The host sees time as the timebase plus an offset. Writing ``TIME_LO`` and
then ``TIME_HI`` sets the offset so that host time reads the written value
in the cycle of the ``TIME_HI`` write, which is the cycle before its write
response is first presented. The new offset is in force from the third
cycle after that one, and a ``TIME_LO`` read whose address is accepted in
or before the cycle in which the write response is first presented may
still return time on the old offset. The next write, to any address, is
held off until the new offset is in force. The offset changes nothing that
is scheduled.

Frames and apertures
--------------------

A ``frame_strobe`` in the cycle whose timebase reads ``s`` announces a frame
that starts at tick ``F = s + FRAME_LEAD``. Plan ticks are relative to
``F``. A strobe that comes less than ``FRAME_LEAD`` ticks after the previous
accepted strobe is ignored and sets the sticky ``STROBE_EARLY`` status bit.
The frame number counts accepted strobes from zero after reset, so the
first frame is number 1.

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - ``FRAME_LEAD``
     - 16,384 ticks
     - Strobe to frame start.
   * - ``A(r)``
     - by rate, see below
     - Arming lookahead of rate code ``r`` before an aperture opens.
   * - ``A_max``
     - 2,688 ticks
     - ``A(0)``, the walk's lookahead.
   * - ``ARM_MIN_LEAD``
     - 64 ticks
     - Least time between examining an entry and its open tick.
   * - ``ARM_QUEUE``
     - 64 entries
     - Depth of the arm queue of each rate.
   * - ``ARM_MARGIN``
     - 64 cycles
     - Arming share of ``A(r)``, the longest an entry of a plan within
       capacity waits past its arm cycle.
   * - ``G``
     - register ``GUARD``, 0 to 16,383 ticks
     - Guard on each side of the scheduled tick.
   * - ``L``
     - 4,096 cycles
     - Aperture close to record due.
   * - ``DRAIN``
     - by rate and ``SOB_SEARCH``, see below
     - Aperture close to context release, in ticks.

For rate code ``r`` the symbol rate is ``2^(r+1)`` Msym/s and
``D = 8 / 2^r``. A symbol lasts ``125 D / 3`` ticks. For an entry with
plan tick ``T`` and length ``N`` symbols (preamble included):

* ``open = F + T - G``;
* ``close = F + T + G + ceil(N x 125 D / 3)``;
* the arm tick is ``open - A(r)``;
* the due tick is ``close + 2 L``, and the due cycle is the first cycle
  whose timebase reads at least the due tick;
* the drain tick is ``close + DRAIN(r, S)``, and the drain cycle is the
  first cycle whose timebase reads at least the drain tick.

An entry takes ``G`` from the value that ``GUARD`` holds in the cycle
before the one in which it is examined, and keeps it.

The drain time covers the processing of the burst's tail after the close,
so a context's measurements are complete and no unit holds anything of it
by its drain cycle. With ``S`` the max-search length of ``SOB_SEARCH`` in
half-symbol steps, it is

``DRAIN(r, S) = DRAIN_BASE(r) + max(0, 21 S - DRAIN_CREDIT(r))`` ticks.

.. list-table::
   :header-rows: 1

   * - Rate code
     - ``DRAIN_BASE`` (ticks)
     - ``DRAIN_CREDIT`` (ticks)
     - Drain at ``S`` = 8
     - Drain at ``S`` = 255
   * - 0 (2 Msym/s)
     - 5,888
     - 15,145
     - 2,944 cycles
     - 2,944 cycles
   * - 1 (4 Msym/s)
     - 3,216
     - 5,772
     - 1,608 cycles
     - 1,608 cycles
   * - 2 (8 Msym/s)
     - 1,880
     - 1,086
     - 940 cycles
     - 3,074.5 cycles
   * - 3 (16 Msym/s)
     - 1,212
     - -1,257
     - 1,318.5 cycles
     - 3,912 cycles

Each search step adds 21 ticks because a longer max search decides later,
and at 16 Msym/s the matched filter behind the search never gains on real
time. At the lower rates the filter reads faster than samples arrive and
works the delay off before the close, which ``DRAIN_CREDIT`` accounts for.
Each part of the drain is measured on every context of every top-level
case, and the worst figures with their margins (``make test-drain_worst_r0``
to ``test-drain_worst_r3``) stand beside the parts in Unit interfaces, Drain
time.
An entry armed 8 or more cycles after a write of ``SOB_SEARCH`` takes
its drain from the new value, and one armed fewer than 8 cycles after it
takes its drain from the old or the new value. The search of a context in
flight follows the register as it changes, so the host must change
``SOB_SEARCH`` only while no context is held (``CTX_BUSY_LO`` and
``CTX_BUSY_HI`` read zero).

The largest drain, 3,912 cycles at 16 Msym/s with ``S`` = 255, leaves 184
cycles of ``L`` for the release queue and the record's formation, which
take at most 72.

The lookahead of each rate comes from one history rule. Select starts a
context ``H(r)`` bin frames before the frame of its open tick, so that
output 0 has the full history of its filters: the 15 decimated samples of
the RRC before output 0 (``15 D`` bin frames) and the delays of the
half-bands in use (``7 (D - 1)`` bin frames), less the channelizer's delay
of 15 bin frames, which already lies inside the frame of the open tick. Over
every position of the open tick within its frame this needs 155, 67, 23
and 0 frames. Select rounds the figure up to a whole decimated sample and
keeps 3 frames at 16 Msym/s. The lookahead is then

``A(r) = 16 H(r) + 2 ARM_MARGIN`` ticks.

The ``2 ARM_MARGIN`` ticks cover up to 64 entries that become due in one
cycle and are armed one per cycle. Select's start margin of two frames
covers the arm pipeline and the rounding of the arm cycle (see Unit
interfaces, Select outputs).

.. list-table:: Arming lookahead
   :header-rows: 1

   * - Rate code
     - ``H(r)`` (bin frames)
     - ``A(r)`` (ticks)
     - Symbol periods
   * - 0 (2 Msym/s)
     - 160
     - 2,688
     - 8.1
   * - 1 (4 Msym/s)
     - 68
     - 1,216
     - 7.3
   * - 2 (8 Msym/s)
     - 24
     - 512
     - 6.1
   * - 3 (16 Msym/s)
     - 3
     - 176
     - 4.2

The burst's arrival is the tick at which the centre of preamble symbol 0
lies. The search accepts a burst by its half-symbol step, and only steps
whose candidate arrival lies within ``G`` of ``F + T`` are eligible. The
reported arrival is acquisition's finer estimate, so it can lie up to about
a quarter symbol beyond ``G``. The eligible range and the steps evaluated
around it are given in Unit interfaces (Start-of-burst search).

Plan entries and banks
----------------------

There are two banks of 4,096 entries. One is active and the engine walks
it, the other is the shadow, which the host writes through the plan window.
An entry takes four 32-bit words.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 31:0
     - ``tick``, plan tick ``T`` relative to the frame start, unsigned
   * - 1
     - 31:0
     - ``offset``, carrier offset from the bin centre, two's complement, in
       units of ``f_bin / 2^32`` with ``f_bin`` = 41.667 MHz
   * - 2
     - 12:0
     - ``length``, symbols including the 64-symbol preamble, 128 to 4,096
   * - 2
     - 17:16
     - ``rate``, 0 to 3 for 2, 4, 8 and 16 Msym/s
   * - 2
     - 21:20
     - ``modulation``, 0 QPSK, 1 8PSK, 2 16QAM, 3 reserved
   * - 2
     - 28:24
     - ``bin``, 0 to 31
   * - 3
     - 31:0
     - reserved, written as zero and read back as written

Bin ``k`` is centred at ``k x 20.833`` MHz for ``k < 16`` and at
``(k - 32) x 20.833`` MHz otherwise. The planned carrier frequency is the
bin centre plus the offset.

Commit and swap
^^^^^^^^^^^^^^^

The host writes the shadow bank and then writes ``PLAN_COMMIT`` with the
entry count (0 to 4,096). The shadow is then pending. A pending bank is
write protected: plan-window writes and a second commit answer SLVERR and
change nothing. Reads of the plan window answer OKAY and return the bank
that the walk is not on. That is the shadow, except while the old bank
drains, when it is the bank swapped in at the strobe.

At the next accepted strobe the pending bank becomes the next active bank.
The old active bank goes on being walked for the entries that open before
the new frame start, and only then does the engine move to the new bank
(the old bank is draining). The old bank stays write protected while it
drains, and becomes the shadow after. Entries of the old bank not examined
when it stops draining are reported as frame ended. Entries already
examined wait in the arm queues with their own frame start and are armed
after the swap like any other, so a burst that spans the frame boundary
keeps its context. If no bank is pending
at a strobe, the active bank is walked again for the new frame, and the
walk of the old frame drains in the same way. After
``rst_n`` neither bank is valid, and a strobe with nothing committed arms
nothing.

``STATUS`` bit 4 (draining) is set while the walk of a frame continues
after a later strobe has been accepted, whether or not the banks swapped
at that strobe.

A commit accepted in the same cycle as an accepted strobe, or later, is
swapped at the following strobe. A commit accepted in any earlier cycle is
swapped at this strobe.

The walk
^^^^^^^^

The engine walks the frames in the order of their strobes and examines
one entry per cycle in plan order. Entry ``e`` is examined in cycle
``w(e)``, the later of ``w(e-1) + 1`` and the first cycle whose timebase
reads at least ``open(e) - A_max``. The walk of a frame begins in the cycle
after its strobe if the walks of all earlier frames have ended or are held
by ``DATAPATH_RESET``, or else in the cycle after the walk of the frame
before it stops. The walk of a frame stops at the first entry
whose open tick is at or past the start of the next frame, or at its last
entry. Until the next strobe is accepted, only the last entry stops it.

A frame whose strobe is accepted while the walk is still on an earlier
frame waits, and up to two frames can wait. The entries that a frame's walk
examines open before the next frame start, so they are due within 6,848
cycles of the next strobe, and 4,096 entries take a cycle each. The walk
of a frame therefore stops within 10,945 cycles of the next strobe.
Accepted strobes are at least 8,192 cycles apart, so the walk may still
run at the second strobe after its own but has stopped by the third, and a
strobe never finds two frames waiting. If it did (at other values of
``FRAME_LEAD``, ``A_max`` or the bank size), the walk of the current frame
would stop in that cycle as if it had reached the next frame start, and
its entries not yet examined would be frame ended.

An examined entry is rejected in this order of precedence:

* invalid: modulation code 3, length outside 128 to 4,096, bin over 31,
  or ``T - G`` before the frame start;
* late: fewer than ``ARM_MIN_LEAD`` ticks remain from the timebase in
  ``w(e)`` to ``open(e)``;
* no free context: the arm queue of its rate holds ``ARM_QUEUE`` entries,
  or all 512 slots of the record store are taken.

Otherwise the entry takes a record slot and joins the arm queue of its
rate in cycle ``w(e) + 1``.

Arming
^^^^^^

Each rate has a first-in first-out arm queue of ``ARM_QUEUE`` entries. The
arm cycle ``a(e)`` of a queued entry is the later of ``w(e) + 2`` and the
first cycle whose timebase reads at least its arm tick ``open(e) - A(r)``.
In every cycle the arm stage looks at the heads of the four queues, and of
those whose arm cycle has come it takes the one with the earliest arm
tick, ties going to the lower frame number and then the lower plan index.
It takes at most one entry per cycle. Because a plan is in tick order and
``A(r)`` is fixed per rate, each queue is in arm order, so the entry taken
is the earliest due. An entry whose tick is out of order waits behind the
head of its queue even if its own arm cycle has come.

An entry taken in cycle ``c`` is rejected in this order of precedence:

* aborted: ``DATAPATH_RESET`` is set in cycle ``c`` or in any of the
  ``RESTART_CYCLES + 2`` cycles before it (Clock and reset);
* late: fewer than ``ARM_MIN_LEAD / 2`` ticks remain from the timebase in
  ``c`` to ``open(e)``;
* no free context: all 64 contexts are held.

Otherwise it takes the lowest-numbered free context and is armed.

An entry of a plan within capacity is taken at most 63 cycles after its
arm cycle, or after the latest arm cycle of the entries ahead of it in its
queue if that is later (an entry out of tick order). While it waits the
arm stage takes an entry in every cycle, and each takes a context that it
holds for far longer than 64 cycles, so a wait of 64 cycles would need 65
contexts. ``A(r)`` keeps ``ARM_MARGIN`` for this
wait, so such an entry is armed with the full lookahead that select needs,
and even the last of 64 entries on one arm tick at 16 Msym/s is taken at
least 49 ticks before its open, clear of the late limit.
A queue is full only in a plan past capacity at that rate: the 64 entries
waiting are all armed within ``A_max - A(r)`` ticks of each other and are
then held together with the new one.

A rejected entry has an empty aperture at ``t(c) + A_max``, where ``c`` is
the cycle of its rejection (``w(e)`` for a rejection at examination) and
``t(c)`` the timebase in that cycle. That tick is never before ``open(e)``,
and the entry's due tick is that tick plus ``2 L``. Frame-ended entries are
due at ``F' + 2 L``, where ``F'`` is the start of the frame walked after
theirs. While ``DATAPATH_RESET`` is set the walk examines nothing, so every
entry of the frame that is not yet examined becomes frame ended.

A context is held from the cycle it is taken until the cycle before its
release, and is free in the release cycle. In every cycle, of the held
contexts whose drain cycle has come, the lowest-numbered is released, so
contexts that drain in the same cycle are released on consecutive cycles
in context order. An entry taken by the arm stage in the release cycle or
later may take the context. ``CTX_BUSY_LO`` and ``CTX_BUSY_HI`` show the
contexts held by this rule in the cycle in which a read samples them, so a
context taken again in its release cycle reads as held. A record slot is
taken in the cycle the entry is examined. It is returned in the cycle after its record departs, or in
the cycle after the arm stage rejects the entry, and an entry examined in
that cycle or later may take the slot. The store is sized so that plans within capacity never
find it full.

Records
-------

Every plan entry yields exactly one record, in order of due cycle. Records
due in the same cycle leave in order of frame number and then plan index.
A record departs in its due cycle or one cycle after the record before it,
whichever is later. A record therefore leaves exactly ``L`` cycles after
its aperture closes unless records due earlier or in the same cycle are
still leaving. Its departure cycle depends on the plan alone and never on
detection, backpressure or load, so software computes every departure from
the plan. With the record stream always
ready, a record appears on ``m_axis_rec`` with ``tvalid`` high in exactly
its departure cycle. Records pass through a 512-entry FIFO. A record that
departs while 512 records wait in the FIFO at the start of its departure
cycle is lost, whether or not a record leaves in that cycle. The sticky
``REC_OVERFLOW`` bit is then set and ``REC_LOST`` counts the record.

.. list-table:: Record beat
   :header-rows: 1

   * - Bits
     - Field
   * - 127
     - reserved, zero
   * - 126:111
     - ``frame``, frame number of the entry
   * - 110:99
     - ``index``, plan index
   * - 98:93
     - ``ctx``, context, zero for a rejected entry. An entry aborted
       while it holds a context carries that context
   * - 92:89
     - ``status``
   * - 88
     - ``dropped``, soft bits dropped
   * - 87:64
     - ``arrival``, signed, 1/256 symbol, relative to ``F + T``
   * - 63:32
     - ``freq_error``, signed, ``f_tick / 2^32`` with ``f_tick`` =
       666.67 MHz, measured minus planned carrier
   * - 31:16
     - ``power``, signed, 1/16 dB
   * - 15:0
     - ``esn0``, signed, 1/16 dB

.. list-table:: Status codes
   :header-rows: 1

   * - Code
     - Status
     - Measurements
   * - 0
     - detected
     - all fields valid, packet on the soft-bit stream
   * - 1
     - missed
     - zero
   * - 2
     - invalid
     - zero
   * - 3
     - late
     - zero
   * - 4
     - no free context
     - zero
   * - 5
     - frame ended
     - zero
   * - 6
     - aborted
     - zero

``dropped`` and the measurements are zero for every status but detected.

``power`` is the burst's mean power at the amplifier input in dB relative to
a complex tone of amplitude 2,048 ADC steps through a 0 dB amplifier. For
a burst without noise whose samples stay inside the ADC's range it is
within 0.5 dB of that power, and for a burst at Es/N0 20 dB within 1 dB.
These figures apply at every rate and modulation, over RMS levels of 100
to 900 steps both at the ADC and after the front (Signal levels and
measurements) without noise (make test-symbol_floor), and of 33 to 165
steps both at the ADC and after the front at Es/N0 20 dB (make
test-drain_worst_r0 to test-drain_worst_r3, make test-throughput). At
``GAIN_REF`` 512 these are -26.2 to -7.1 dB and -35.9 to -21.9 dB. The
tests named run at ``GAIN_REF`` 512 with the amplifier at 0 dB, where the
level at the ADC and the level after the front are the same.

``esn0`` is measured over the data symbols ``y`` with their decisions
``d``, the nearest points of the burst's modulation at unit mean energy.
With ``S = sum(y d*) / sum(|d|^2)`` it is
``|S|^2 mean(|d|^2) / mean(|y - S d|^2)``, which is
``|sum(y d*)|^2 / (sum(|d|^2) sum(|y|^2) - |sum(y d*)|^2)``, so a gain or
phase error common to the burst does not lower it. The field is ``10 log10`` of this ratio in steps of
1/16 dB, within one step of that ratio worked out exactly from the symbols
that leave the loops (12-bit rails, ``SYM_ONE`` = 512 at unit power) and
rounded to a step. The 8PSK decisions are taken at the angle
``atan(13860 / 33461)``, within 3e-10 rad of ``pi / 8``. The arithmetic sets
no ceiling of its own: a burst of 4,032 QPSK data symbols at unit power with
no error at all reads 129 dB (16QAM about 136 dB, and 8PSK symbols on the
12-bit grid always carry some error), so a reading is limited by the error
that the symbols carry. The field therefore estimates the Es/N0
of the symbols as the loops deliver them, which is the channel's Es/N0 with
the loops' own symbol error added as noise. A burst whose Es/N0 lies well
below the loops' error floor (Signal levels and measurements) reads its
channel's Es/N0, and one above the floor reads near the floor. Noise alone
reads about 2.4 dB for QPSK, because the decisions follow the noise, and
more for 8PSK and 16QAM, whose decisions follow it more closely.
Acquisition's timing, gain and bias tables are built for
the default ``PREAMBLE``, and another preamble biases the arrival, frequency
error and power of a record.

Soft-bit packets
----------------

Each detected burst leaves as one packet: a descriptor beat with ``tuser``
high, then its LLR beats. Packets leave in order of burst completion. An
LLR beat holds 16 LLRs, LLR ``i`` in bits ``8i+7:8i`` sign-extended from 6
bits. Each LLR is the max-log log-likelihood ratio ``ln P(b=0)/P(b=1)``
in steps of 0.5, saturated at plus and minus 31. The descriptor beat has
``tkeep`` all ones. On LLR beats ``tkeep`` is all ones except on the last,
where it marks the bytes that hold LLRs, from byte 0 up. ``tlast`` is high
on the last beat of the packet, which is the descriptor itself for a packet
without LLRs.

.. list-table:: Descriptor beat
   :header-rows: 1

   * - Bits
     - Field
   * - 127:104
     - reserved, zero
   * - 103:88
     - ``frame``
   * - 87:76
     - ``index``
   * - 75:70
     - ``ctx``
   * - 69:65
     - ``bin``
   * - 64:63
     - ``rate``
   * - 62:61
     - ``modulation``
   * - 60:48
     - ``length``
   * - 47:33
     - ``llr_count``, number of LLRs that follow
   * - 32
     - ``dropped``
   * - 31:0
     - ``tick``, plan tick ``T``

A burst carries ``(length - 64) x m`` LLRs in symbol order, ``m`` being
its bits per symbol (2 for QPSK, 3 for 8PSK, 4 for 16QAM), and the ``m``
LLRs of a symbol in the order of its bits ``b0`` to ``b(m-1)``
(Modulations). LLRs are packed 16 to a beat without regard to symbol
boundaries, so LLR ``i`` of the burst is LLR ``i mod 16`` of beat
``i div 16``, and an 8PSK symbol may straddle two beats.

Soft-bit space is reserved at arming for ``(length - 64) x m`` LLRs,
rounded up to 64-word pages of the 65,536-word buffer. A burst whose
reservation fails is still demodulated and measured, but its soft bits are
dropped whole: its packet is the descriptor alone with ``dropped`` set and
``llr_count`` zero, and its record carries the dropped flag. A missed burst
returns its reservation and produces no packet. With a sink that is always
ready no burst is dropped while the reservations in flight fit.

Modulations
-----------

Every modulation has unit mean symbol energy, and the preamble (Signal
levels and measurements) is sent at the same mean energy whatever the
modulation of the data. Bit labels are Gray, so neighbouring points differ
in one bit. A bit of zero gives a positive component where a bit sets a
sign. In every modulation ``b0`` is the sign of the in-phase component and
``b1`` that of the quadrature component.

.. list-table::
   :header-rows: 1

   * - Modulation
     - Points
     - Labels
   * - QPSK (0)
     - ``((1 - 2 b0) + j (1 - 2 b1)) / sqrt(2)``
     - ``b0``, ``b1``: signs of the in-phase and quadrature components
   * - 8PSK (1)
     - ``exp(j (pi / 8 + k pi / 4))``, ``k`` = 0 to 7
     - ``b0``, ``b1`` as for QPSK; ``b2`` is one where the quadrature
       component is the larger in magnitude (``k`` = 1, 2, 5, 6)
   * - 16QAM (2)
     - ``(a + j c) / sqrt(10)`` with ``a`` and ``c`` from -3, -1, 1, 3
     - ``b0``, ``b1`` as for QPSK; ``b2`` is one where ``abs(a)`` is 3,
       ``b3`` where ``abs(c)`` is 3

Going round the 8PSK circle from ``k`` = 0 the labels ``b0 b1 b2`` are
000, 001, 101, 100, 110, 111, 011 and 010.

Each LLR is the max-log ratio ``(min over S1 of |y - s|^2 - min over S0
of |y - s|^2) / N0``, where ``y`` is the symbol at unit mean energy,
``S0`` and ``S1`` are the points whose bit is 0 and 1, and ``N0`` is the
burst's noise estimate from acquisition (``noise``, noise variance over
unit symbol power). It is sent in steps of 0.5 and saturated at plus and
minus 31. Written out, with ``y = u + j v``:

* QPSK: ``b0`` is ``2 sqrt(2) u / N0`` and ``b1`` is ``2 sqrt(2) v / N0``.
* 16QAM, with ``d = 1 / sqrt(10)``: the sign bit ``b0`` is ``4 d u / N0``
  while ``abs(u) <= 2 d`` and ``8 d (u - d sgn(u)) / N0`` beyond, and
  ``b2`` is ``4 d (2 d - abs(u)) / N0``. ``b1`` and ``b3`` are the same
  forms in ``v``.
* 8PSK: ``2 (max over S0 of Re(y s*) - max over S1 of Re(y s*)) / N0``,
  because every point has unit magnitude.

The demapper's rounding of these values is given in Unit interfaces
(Demapper). Only the sign of an LLR is checked at the top level, with a
negative LLR read as a one.

Signal levels and measurements
------------------------------

The external amplifier applies gain word ``g`` as ``(g - 512) / 16`` dB.
The word on ``amp_gain`` in cycle ``c`` applies to the ``adc_pair`` of
cycle ``c + AMP_LATENCY``. The front applies the inverse of every gain
change at the same sample, so the level after the front equals the
amplifier input times ``10^((GAIN_REF - 512) / 320)`` in ADC steps,
whatever the gain word. Every later stage has unity passband gain.

``FRONT_POWER``, the power threshold of ``ATTACK`` and ``AGC_TARGET``
count the window power of the ADC samples in 1/16 dB below full scale.
Full scale is a complex tone of amplitude 2,048 ADC steps, as for the
record's power. With ``AGC_ENABLE`` set, decay is considered once per
decay interval of a free-running cycle count. It steps the word when a window power measured
since the last gain change reads above ``AGC_TARGET``, the hold after the
last attack has passed and no armed entry's aperture is open (open to
close tick). Attack still acts while an aperture is open. With a 32-cycle
interval and a 64-cycle window at the reset ``AMP_LATENCY``, for example,
the steps come every 96 cycles.

The front removes DC with a leaky average per rail, with a leak of
``2^-s`` per sample, where ``s`` is ``FRONT_FILTER`` bits 4:0. Values above
24 act as 24, and 1 acts as 2, because the lagged leak below would leave the
recursion without damping at a shift of 1. The estimate ``E`` is kept in ADC
steps with 24 fraction bits. With ``x0(k)`` and ``x1(k)`` the two samples of
the rail in cycle ``k``, it is updated every cycle by

``E(k+1) = E(k) + floor(2^24 (x0(k-2) + x1(k-2)) / 2^s) - floor(2 E(k-1) / 2^s)``

and the samples of cycle ``k`` leave as ``x - E(k)``, rounded down to 1/16
ADC step. Both terms are formed in registers ahead of the recursion, so the
input term lags the samples by two cycles and the leak acts on the estimate
of the cycle before. Both terms take the shift in force for the samples of
cycle ``k-2``. The lag changes the estimate's noise bandwidth and settling
by a few parts in ``2^s``. At a shift of 2 the poles are complex, so a step
of the input DC overshoots by a quarter and a full-scale input can take the
estimate to 5/3 of the ADC range. From a shift of 3 on the estimate stays
inside the ADC range.

A shift of zero holds the estimate and both terms at zero and passes the
samples unchanged. In detail, a shift of zero in cycle ``k`` makes ``E(k+1)``
zero, the whole update of ``E(k+2)`` zero, and both terms of ``E(k+3)``,
which take the shift of cycle ``k``, zero. After a datapath reset ``E`` is
zero up to the first cycle whose samples leave valid, and samples before
that cycle count as zero.

The average is updated from every ADC pair and never holds, because a plan
with apertures back to back on every bin would otherwise never let it
update. Its notch at the centre of bin 0 is made harmless by a time
constant long against any burst: at the reset value of 20 the notch takes
about 0.013% of the power of a 2 Msym/s carrier centred on it (the
estimate's noise bandwidth is ``2^-s x 666.67 MHz / 2``, 318 Hz, against
the carrier's 2.4 MHz), and the estimate moves by well under an ADC step
during one burst. After a step of the input DC, or a datapath reset, it
needs about ``4 x 2^s`` samples to settle (6.3 ms at the reset value), so a
host that needs faster settling sets a smaller shift for a while.

The soft bits and Es/N0 of a burst must come from the matched filter
centred on the acquired carrier, while the search and acquisition use the
filter at the planned carrier.

The preamble is 64 BPSK symbols on the QPSK diagonal: symbol ``k`` is
``(1 + j) / sqrt(2)`` times ``+1`` when bit ``k`` of ``PREAMBLE`` is zero
and ``-1`` when it is one. The default is ``0xF63035966FCBD51F``. Transmit
and receive pulses are root raised cosine with roll-off 0.2.

The loops' data symbols have an error floor of their own. On a noiseless
QPSK burst at any rate, of RMS levels of 100 to 900 steps both at the ADC
and after the front, up to 10% of the symbol rate off its planned carrier
and up to half a symbol off its scheduled time, the MER of the data
symbols that leave the loops, against the transmitted symbols over the
whole burst, must be at least 45 dB (make test-symbol_floor). The same
error bounds the ``esn0`` field of a record (Records).

This revision misses the floor. It is listed at 29 dB over the same range
of 100 to 900 steps both at the ADC and after the front, a figure that
rests on measurement of noiseless bursts at ``GAIN_REF`` 512 with the
amplifier at 0 dB, where the two levels are the same, and not on a proof
(make test-symbol_floor_short, make test-symbol_floor_wide).

The floor holds with ``LOOP_MISC`` and ``LOOP_GAINS`` at their reset
values. The loops apply other values of these registers as described, but
no quality figure is given for them, and a burst at high Es/N0 is not
promised to be free of bit errors there. The arrival and power of a
record come from acquisition and do not depend on these registers.

The start-of-burst metric of a half-symbol step is ``|C|^2 / (32 E)``,
where ``C`` is the strongest of the 48 frequency cells of the coherent sum
over the 64 preamble symbols, picked by a magnitude estimate that is exact
to within 0.33 dB, and ``E`` is the energy of the 128 window samples (both
sample phases). A noiseless burst on time and on a cell
gives 1. ``SOB_THRESHOLD`` holds the two thresholds on this scale.

The frequency error is the acquisition estimate plus the carrier loop's
integrator at the end of the burst. The arrival is the acquisition estimate
of the tick of preamble symbol 0.

The loops count a burst's data symbols from 0. With ``Nd = length - 64``
data symbols, symbol ``n`` is in gain stage 0 while ``n`` is below
``floor(3 Nd / 16)``, in stage 2 once it reaches ``floor(3 Nd / 4)``, and
in stage 1 between the two. The shifts of stage 0 come from the row of
``LOOP_GAINS`` for the burst's modulation and length class
``floor(log2(length))`` (7 for 128 to 255 symbols up to 12 for 4,096),
taken at arming, so a later write to the table does not change a burst in
flight. Stage ``s`` adds ``s`` to both proportional shifts and to the
timing integral shift, and ``2 s`` to the carrier integral shift, so each
stage halves the loop bandwidths at the same damping. A shift that would
pass 31 is 31. The loop update on symbol ``n`` uses the shifts of that
symbol's stage and acts from the next sample on, so symbol ``n + 1`` is
the first output it moves.

The carrier detector is the modified Costas form for QPSK and
``Im(y a*)`` for 8PSK and 16QAM, ``a`` being the nearest point of the
burst's modulation, each scaled so that its slope at lock is the same at
unit mean energy. The gain detector is ``Re(y a*)`` against its value at
unit gain for every modulation. Its decisions follow the noise, so at low
Es/N0 the gain loop settles with the signal below unit amplitude, by 6%
for 16QAM at Es/N0 8 dB (Unit interfaces, Loops). Gardner and the
quadricorrelator do not depend on the modulation. The forms and their scaling are given in Unit
interfaces (Loops).

Capacity
--------

A context is held from its arming, at its arm tick ``open - A(r)`` or up
to ``ARM_MARGIN`` later, until its release at the drain tick, so for
``A(r) + 2 G + N`` symbol periods ``+ DRAIN(r, S)``. The record waits in
the record store after the release, and the store never limits a plan
within capacity.

Back-to-back bursts on one carrier are spaced by their duration
``ceil(N x 125 D / 3)`` ticks, so their apertures overlap by ``2 G`` and a
carrier needs two contexts at each seam. The context of burst ``k`` is
then free for burst ``k + 2`` when

``ceil(N x 125 D / 3) >= A(r) + 2 G + DRAIN(r, S)`` ticks,

and 64 contexts serve 32 such carriers. Carriers that share a seam are
released one per cycle in context order, and their next entries are armed
one per cycle in the same cycles or later, so the seams need no more than
this. The shortest back-to-back lengths for 32 carriers with the default
``GUARD`` of 64 ticks are:

.. list-table::
   :header-rows: 1

   * - Rate code
     - ``A(r) + 2 G + DRAIN`` at ``S`` = 8
     - Shortest length at ``S`` = 8 (default)
     - ``A(r) + 2 G + DRAIN`` at ``S`` = 255
     - Shortest length at ``S`` = 255
   * - 0 (2 Msym/s)
     - 8,704 ticks
     - 128 (the rule gives 27)
     - 8,704 ticks
     - 128 (27)
   * - 1 (4 Msym/s)
     - 4,560 ticks
     - 128 (28)
     - 4,560 ticks
     - 128 (28)
   * - 2 (8 Msym/s)
     - 2,520 ticks
     - 128 (31)
     - 6,789 ticks
     - 128 (82)
   * - 3 (16 Msym/s)
     - 2,941 ticks
     - 128 (71)
     - 8,128 ticks
     - 196

Every rate therefore admits the shortest legal length of 128 symbols on
all 32 carriers with the default configuration. A guard adds ``2 G`` ticks
to the need. At 16 Msym/s with ``S`` = 8 a 128-symbol burst lasts 5,334
ticks, so the rule admits a guard of up to 1,260 ticks (30.2 symbol
periods). At 1,261 ticks, entries taken before the contexts of the bursts
two back on their carriers have been released are rejected with status no
free context.

A longer max search raises the need of the two upper rates only. Once
``21 S`` passes ``DRAIN_CREDIT(r)`` (past 51 steps at 8 Msym/s, and from the
first step at 16 Msym/s) each step adds 21 ticks, about half a 16 Msym/s
symbol. At 16 Msym/s with the default guard, 128 symbols are admitted up
to ``S`` = 121, and
``S`` = 255 needs 196 symbols. At 8 Msym/s 128 symbols are admitted at
every ``S``. The lower rates do not depend on ``S``.

64 carriers get one context each, which needs a gap of at least
``A(r) + 2 G + DRAIN(r, S)`` ticks between the end of one burst and the
start of the next (2,941 ticks, 71 symbol periods, at 16 Msym/s with the
defaults). The arm queues never limit a plan within capacity. Soft-bit
reservations fit 64 bursts of 4,096 16QAM symbols.

Configuration readback and refresh
----------------------------------

The host holds the golden copy of every configuration register. The
front, the start-of-burst search, the loops and the plan each work from an
operational copy of their own fields, a register stage placed at the unit's
configuration input, and acquisition takes ``GAIN_REF`` from the front's
copy. A read of a configuration register returns the operational copy, not
the golden one, so a corrupted copy is seen by software. This follows the
configuration refresh of the multicarrier payload paper (section
Hardware), where configuration registers are refreshed in the running phase
for radiation tolerance.

.. list-table:: Configuration entries, in refresh order
   :header-rows: 1

   * - Entry
     - Copy
   * - ``CTRL`` bit 1 (``AGC_ENABLE``)
     - front
   * - ``GUARD``
     - plan
   * - ``GAIN_MANUAL`` to ``AGC_TARGET``
     - front
   * - ``PREAMBLE_LO`` to ``SOB_SEARCH``
     - search
   * - ``LOOP_MISC`` and ``LOOP_GAINS`` rows 0 to 17
     - loops
   * - host time offset
     - plan

Every other RW register (``CTRL`` bit 0, ``IRQ_ENABLE``, ``REFRESH_PERIOD``
and the generator's registers) exists in the host alone and reads back from
there. The operational copies are cleared to the reset values of the
register table by ``rst_n`` and are not touched by ``DATAPATH_RESET``.

A host write to a configuration register changes the golden and the
operational copy at the same clock edge, so a read accepted after the write
response returns the written value. A new time offset reaches the golden
copy one cycle before the plan's copy, which puts it in force from the third
cycle after the ``TIME_HI`` write (see Time); a refresh visit is held off
in the cycle in which the plan's copy takes it.

The refresh runs in passes. A pass visits the 35 entries in the order of the
table above (the registers in address order, then the time offset), one
entry per cycle. A visit compares the operational copy of the entry's
fields with the golden copy and then rewrites the operational copy from the
golden one at the end of the cycle. When they differed, ``REFRESH_FIXES``
counts one, ``REFRESH_LAST`` takes the entry's address, and bit 4 of
``IRQ_STATUS`` is set. ``REFRESH_PASSES`` counts each completed pass.

Passes are separated by ``REFRESH_PERIOD`` idle cycles, counted from the
cycle after the last visit of a pass, from the release of ``rst_n`` and from
a write to ``REFRESH_PERIOD``. A period of zero stops the refresh after the
pass in progress. A visit is held off for one cycle in every cycle in which
a host write changes an operational copy, so a pass lasts 35 cycles plus one
for every such write.

Test burst generator
--------------------

The generator builds one burst at a time, in any of the three modulations,
and adds it into one bin of the bin frame between the channelizer and
select, so the burst passes the search, acquisition, loops, demapper,
soft-bit buffer and report like a received one. A checker follows the
context that carries it and counts the bit errors of its soft-bit signs.
It follows the built-in test circuit of the 1997 burst modem (Burst Mode
ASIC-Based Modem, section 3.1), which makes test bursts of selectable
length and data pattern.

Writing ``START`` to ``TBG_CTRL`` takes a copy of ``TBG_START_LO/HI``,
``TBG_FORMAT``, ``TBG_OFFSET``, ``TBG_LEVEL``, ``TBG_PATTERN``,
``TBG_FLIP`` and ``PREAMBLE_LO/HI``, so later writes to them do not touch
the burst in hand. It clears ``TBG_BITS``, ``TBG_ERRORS`` and the status
bits 2 to 7, and restarts the checker. A format with modulation code 3 or a
length outside 128 to 4,096 is refused as the plan refuses such an entry: the write answers OKAY, ``REJECTED`` is set and
nothing is armed. A ``START`` while ``ARMED`` or ``SENDING`` is set answers
SLVERR and changes nothing.
``ABORT`` stops the burst and the checker at once, sets ``STOPPED`` if a
burst was armed or being sent, and leaves the counts as they are. A write
with both bits set aborts and starts nothing.

Symbols
^^^^^^^

Let ``N`` be ``LENGTH`` and ``m`` the bits per symbol of ``MODULATION``.
Each symbol is kept as two integer rails ``X``, in-phase and quadrature,
with ``X / 256`` the value, scaled so that a QPSK symbol has rails of plus
and minus 256 and every modulation the same mean energy. Symbols 0 to 63
are the preamble, symbol ``k`` having both rails ``256 (1 - 2 p_k)`` with
``p_k`` bit ``k`` of the preamble. Symbols 64 to ``N - 1`` carry the sent
payload bits ``d_0, d_1, ...``, ``m`` per symbol in the soft-bit mapping
(Modulations): symbol ``64 + i`` takes ``b0`` to ``b(m-1)`` from
``d_(m i)`` to ``d_(m i + m - 1)``. Its rails are ``(1 - 2 b0) A`` and
``(1 - 2 b1) C``, in-phase and quadrature, with:

* QPSK: ``A = C = 256``;
* 8PSK: ``A = 334`` and ``C = 139`` when ``b2`` is zero, and the two
  swapped when it is one (``256 sqrt(2)`` times the cosine and sine of
  ``pi / 8``, rounded);
* 16QAM: ``A`` is 114 when ``b2`` is zero and 343 when it is one, and
  ``C`` likewise from ``b3`` (``256 sqrt(2 / 10)`` times 1 and 3,
  rounded).

The sent bit is
``d_n = b_n XOR f_n``, with ``f_n`` bit ``n mod 32`` of ``TBG_FLIP``. With
``FIXED`` clear the payload ``b_n`` is the PRBS of polynomial
``x^15 + x^14 + 1``, ``b_n = b_(n-15) XOR b_(n-14)`` with ``b_-15`` to
``b_-1`` all one. With ``FIXED`` set, ``b_n`` is bit ``n mod 32`` of
``TBG_PATTERN``.

``TBG_FLIP`` inserts a known count of bit errors, because the checker keeps
comparing with ``b_n``. A burst carries ``B = m (N - 64)`` payload bits, of
which exactly

``E = (B div 32) x popcount(TBG_FLIP) + popcount(TBG_FLIP[(B mod 32) - 1 : 0])``

are flipped, the second term being zero when ``B mod 32`` is zero. The
preamble is never flipped. With ``TBG_FLIP`` zero, ``d_n = b_n``.

Timing
^^^^^^

The start tick ``S`` on the free timebase is the host time in
``TBG_START_LO/HI`` minus the time offset in force when ``START`` is
written, so a later ``TIME_HI`` write does not move the burst. Symbol ``k``
is centred on tick ``S + k T``, with ``T = 125 D / 3`` ticks and ``D`` from
``RATE`` as for a plan entry, so a plan entry with ``F + T`` equal to ``S``
sees the burst with arrival zero. A bin sample of frame ``f`` stands for
tick ``t_f = 16 f - 240.5`` (the channelizer's delay). The generator adds a
sample to bin ``BIN`` of every frame with ``S - 6 T <= t_f < S + (N + 5)
T`` and to no other, ``f_0`` being the first of them.

Shaping
^^^^^^^

For frame ``f``, with ``P = 6 (t_f - S) + 1500 D`` in sixths of a tick,
``k_0 = floor(P / (250 D)) - 6`` and ``a = P mod 250 D``, the generator
takes the phase ``p = floor((64 a + 125 D) / (250 D))`` (0 to 64) and
forms per rail

``s = sum over i = 0 to 11 of c(p, i) X(k_0 + 6 - i)``

where ``X(k)`` is the rail of symbol ``k`` for ``0 <= k < N`` and zero
otherwise, and
``c(p, i) = round(2048 g(i - 6 + p / 64))``. ``g`` is the root raised
cosine pulse of roll-off 0.2 and unit symbol period, scaled to
``g(0) = 1``. The sample is then scaled and turned to the carrier:

* ``v = (L s + 2^18) >> 19`` per rail, ``L`` from ``TBG_LEVEL``, not
  saturated (in 8PSK and 16QAM ``v`` can need 19 bits);
* the carrier phase is ``OFFSET x (f - f_0)`` modulo ``2^32``, and
  ``q`` is that phase plus ``2^21``, shifted right by 22, modulo 1,024;
* ``e = C_q + j S_q`` with ``C_q = round(32767 cos(2 pi q / 1024))`` and
  ``S_q = round(32767 sin(2 pi q / 1024))``;
* ``y = (v e + 2^14) >> 15`` per rail, saturated to 18 bits.

Shifts are arithmetic, and round takes the nearest integer with halves away
from zero. The channelizer's sample of bin ``BIN`` in frame ``f`` leaves to
select as its sum with ``y``, saturated to 18 bits. Every other sample, and
the bin and frame tags, pass unchanged and without delay. ``L`` is the
peak rail amplitude of a lone preamble or QPSK symbol in bin sample steps.

The burst ends after its last sample (``SENT``). When the channelizer
presents a frame of ``BIN`` later than the burst's next sample, because the
start tick had already passed or the datapath reset stopped the
channelizer, the burst stops there with ``STOPPED`` set and adds nothing
more. While ``DATAPATH_RESET`` is set the generator adds nothing, and a
burst armed or in progress when it is set stops with ``STOPPED``.

Checker
^^^^^^^

The checker follows the first context armed after ``START`` with bin
``BIN`` whose aperture (open to close tick) contains ``S``, and shows it
in ``CHECK_CTX``. A context armed before ``START`` is not followed.
``CHECKING`` is set from ``START`` until the checker finishes or is
aborted. The checker takes the LLRs of that context from
the demapper as one stream in order, however they are grouped, with a
negative LLR read as bit 1 and any other as bit 0. It compares LLR ``n``
with ``b_n``, counts the LLRs in ``TBG_BITS`` and the mismatches in
``TBG_ERRORS``, and counts every LLR with ``n >= B`` as an error. A
complete burst whose LLR signs all match the sent bits ``d_n`` therefore
ends with ``TBG_BITS`` equal to ``B`` and ``TBG_ERRORS`` equal to ``E``.
It finishes at the context's LLR flagged last or at the context's release,
and sets ``CHECKED`` and bit 5 of ``IRQ_STATUS``. A missed burst gives no
LLRs, so it is checked with ``TBG_BITS`` zero.

When no such context is armed, the checker gives up in the first cycle
after ``START`` in which the channelizer presents a frame ``f`` with
``16 f >= S``, that is with its newest input sample at or past the start
tick. It then sets ``CHECKED``, ``NO_CONTEXT`` and bit 5 of ``IRQ_STATUS``,
with ``TBG_BITS`` and ``TBG_ERRORS`` zero and ``CHECK_CTX`` unchanged. No
later arm can match, because an entry is armed at least ``ARM_MIN_LEAD``
ticks before its aperture opens, so an aperture that contains ``S`` is
armed before the timebase reaches ``S``. While the datapath reset holds the
channelizer, the checker waits for its next frame.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Plan-window write and commit in the same cycle
     - Not possible on AXI4-Lite, which handles one write at a time.
       Writes are served in the order their address and data complete.
   * - Commit and strobe in one cycle
     - The commit is swapped at the following strobe.
   * - AXI read and write to one register or plan-window word in one cycle
     - The read returns the value before the write.
   * - AXI read address while an earlier read response waits
     - Not taken (``arready`` low) until the cycle after that response is
       taken.
   * - Plan-window read and write ready in one cycle
     - The read goes to the plan first.
   * - Records due in one cycle
     - Leave on consecutive cycles in order of frame and plan index.
   * - Reservation and release of soft-bit space in one cycle
     - The release is counted first, so the reservation sees the freed
       pages.
   * - Context release and examination in one cycle
     - The examined entry may take the context released in that cycle.
   * - Arm queue full at an examination in a cycle in which the arm stage
       takes from that queue
     - The entry taken still counts, so the examined entry is rejected
       with status no free context.
   * - Record FIFO full at a departure in a cycle in which a record
       leaves it
     - The departing record is lost if 512 records wait in the FIFO at the
       start of its departure cycle. The record leaving in that cycle does
       not free a place for it.
   * - Contexts draining in one cycle
     - Released on consecutive cycles, lowest-numbered first.
   * - Host write and refresh visit in one cycle
     - The write changes both copies and the visit waits one cycle, so it
       then finds them equal and counts nothing.
   * - Refresh while ``DATAPATH_RESET`` is set
     - The refresh runs as usual, since the operational copies are outside
       the datapath reset.
   * - ``START`` while a burst is armed or being sent
     - SLVERR, nothing changes.
   * - Generator sample and channelizer sample of one bin and frame
     - Added and saturated to 18 bits.
   * - Two contexts armed on ``BIN`` with apertures containing ``S``
     - The checker follows the first armed.
   * - Matching arm and a frame with ``16 f >= S`` in one cycle
     - The checker finishes with ``NO_CONTEXT``. The hub never presents
       the two together, since the arm leads ``S`` by at least
       ``ARM_MIN_LEAD`` ticks.
   * - ``START`` and ``ABORT`` in one write
     - The burst in hand is aborted and nothing is started.
   * - ``ABORT`` and the generator's sample in one cycle
     - The sample is not added.

Registers
---------

All registers are 32 bits wide at word-aligned byte addresses, and the low
two address bits are ignored. Reserved bits read as zero and ignore writes.
An access to an address that is neither a register nor the plan window
answers SLVERR. A write there changes nothing and a read returns zero.
``wstrb`` is honoured on RW registers. A write with a partial ``wstrb`` to
``TIME_HI``, ``PLAN_COMMIT`` or ``TBG_CTRL`` acts on the bytes given, zero
elsewhere. In a partial write to ``TIME_LO`` the bytes not written keep the
value last written to ``TIME_LO``. WO registers read as zero with OKAY.

A write, ``PLAN_COMMIT`` and the plan window included, is performed in the
cycle after its address and data have both been taken, or later while an
earlier write response waits or a new time offset comes into force (Time).
A write to the plan window or ``PLAN_COMMIT`` also waits in a cycle in
which a plan-window read takes the window port. A commit is accepted in
the cycle in which its write is performed. A plan-window write with a
partial ``wstrb`` reads the old word in that cycle and is performed, with
the bytes merged, two cycles later, or later while a read takes the port.

A read returns the register's value in the cycle after its address is
taken. A plan-window read is sent to the plan in that cycle too, unless
the merged word of a partial window write takes the port, and then in the
next one, where it returns the merged word.
``arready`` is low while a read is held or its response is valid, and
rises in the cycle after that response is taken, so reads whose responses
are taken at once are accepted every third cycle. It depends on no input
of the port within the cycle.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 14 48

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x4A480001
     - block identifier and version
   * - 0x0004
     - ``CTRL``
     - RW
     - 0
     - 0 ``DATAPATH_RESET``, 1 ``AGC_ENABLE``
   * - 0x0008
     - ``STATUS``
     - RO
     - 0
     - 0 bank 0 valid, 1 bank 1 valid, 2 active bank, 3 commit pending,
       4 draining (see Commit and swap), 5 ``STROBE_EARLY`` (sticky),
       6 ``REC_OVERFLOW`` (sticky)
   * - 0x0010
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - 0 record overflow, 1 early strobe, 2 burst dropped, 3 frame
       strobe accepted, 4 configuration copy corrected, 5 test burst
       checked; each set on the event, cleared by writing one
   * - 0x0014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits; ``irq`` is high while any enabled bit is set
   * - 0x0018
     - ``FRAME``
     - RO
     - 0
     - 15:0 number of the current frame
   * - 0x0020
     - ``TIME_LO``
     - RW
     - 0
     - host time 31:0; a read latches bits 47:32 for ``TIME_HI``
   * - 0x0024
     - ``TIME_HI``
     - RW
     - 0
     - 15:0 host time 47:32; a write sets host time to the value written
       here and to ``TIME_LO``
   * - 0x0028
     - ``STROBE_TIME_LO``
     - RO
     - 0
     - host time of the last accepted strobe, latched at the strobe, 31:0
   * - 0x002C
     - ``STROBE_TIME_HI``
     - RO
     - 0
     - 15:0, bits 47:32 of the same
   * - 0x0030
     - ``GUARD``
     - RW
     - 64
     - 13:0 ``G`` in ticks
   * - 0x0034
     - ``PLAN_COMMIT``
     - WO
     - 
     - 12:0 entry count; SLVERR while the shadow is protected or for a
       count over 4,096
   * - 0x0040
     - ``GAIN_MANUAL``
     - RW
     - 512
     - 9:0 gain word while the AGC is disabled
   * - 0x0044
     - ``GAIN_LIMITS``
     - RW
     - 0x03FF0000
     - 9:0 minimum, 25:16 maximum gain word
   * - 0x0048
     - ``GAIN_REF``
     - RW
     - 512
     - 9:0 gain word at which the front's compensation is unity
   * - 0x004C
     - ``AMP_LATENCY``
     - RW
     - 4
     - 5:0 cycles from gain word to amplifier
   * - 0x0050
     - ``FRONT_FILTER``
     - RW
     - 0x00000614
     - 4:0 DC leak shift (0 turns DC removal off), 12:8 power window as
       log2 cycles (values above 24 act as 24)
   * - 0x0054
     - ``ATTACK``
     - RW
     - 0x00040060
     - 15:0 window power threshold in 1/16 dB below full scale, 23:16 clip
       count threshold
   * - 0x0058
     - ``AGC_STEPS``
     - RW
     - 0x00000160
     - 7:0 attack step, 11:8 decay step, in gain codes
   * - 0x005C
     - ``AGC_TIMES``
     - RW
     - 0x10000400
     - 15:0 decay interval, 31:16 hold after attack, in cycles
   * - 0x0060
     - ``AGC_TARGET``
     - RW
     - 320
     - 15:0 power above which decay stops, 1/16 dB below full scale
   * - 0x0064
     - ``FRONT_GAIN``
     - RO
     - 
     - 9:0 gain word now
   * - 0x0068
     - ``FRONT_POWER``
     - RO
     - 
     - 15:0 last window power, 1/16 dB below full scale
   * - 0x006C
     - ``FRONT_EVENTS``
     - RO
     - 0
     - 15:0 clips, 31:16 attacks, both saturating
   * - 0x0080
     - ``PREAMBLE_LO``
     - RW
     - 0x6FCBD51F
     - preamble bits 31:0
   * - 0x0084
     - ``PREAMBLE_HI``
     - RW
     - 0xF6303596
     - preamble bits 63:32
   * - 0x0088
     - ``SOB_THRESHOLD``
     - RW
     - 0x20001800
     - 15:0 lower, 31:16 upper threshold, normalized metric in 1.15
   * - 0x008C
     - ``SOB_SEARCH``
     - RW
     - 8
     - 7:0 max-search length in half-symbol steps
   * - 0x00B0
     - ``LOOP_MISC``
     - RW
     - 0x00060106
     - 4:0 quadricorrelator shift, 8 quadricorrelator enable, 20:16
       digital gain loop shift
   * - 0x00C0
     - ``REC_SENT``
     - RO
     - 0
     - records sent, wrapping
   * - 0x00C4
     - ``REC_LOST``
     - RO
     - 0
     - 15:0 records lost to overflow, saturating
   * - 0x00C8
     - ``OUT_PACKETS``
     - RO
     - 0
     - packets sent, wrapping
   * - 0x00CC
     - ``OUT_DROPPED``
     - RO
     - 0
     - bursts whose soft bits were dropped, wrapping
   * - 0x00D0
     - ``OUT_FREE_PAGES``
     - RO
     - 1024
     - 15:0 free soft-bit pages
   * - 0x00E0
     - ``CTX_BUSY_LO``
     - RO
     - 0
     - contexts 31 to 0 held
   * - 0x00E4
     - ``CTX_BUSY_HI``
     - RO
     - 0
     - contexts 63 to 32 held
   * - 0x0100
     - ``REFRESH_PERIOD``
     - RW
     - 0x00010000
     - 23:0 idle cycles between refresh passes, 0 stops the refresh
   * - 0x0104
     - ``REFRESH_FIXES``
     - RO
     - 0
     - operational copies found different and rewritten, wrapping
   * - 0x0108
     - ``REFRESH_PASSES``
     - RO
     - 0
     - refresh passes completed, wrapping
   * - 0x010C
     - ``REFRESH_LAST``
     - RO
     - 0
     - 11:0 address of the register last corrected (``TIME_HI`` for the
       time offset)
   * - 0x0140
     - ``TBG_CTRL``
     - WO
     - 
     - 0 ``START``, 1 ``ABORT``
   * - 0x0144
     - ``TBG_STATUS``
     - RO
     - 0
     - 0 ``ARMED``, 1 ``SENDING``, 2 ``SENT``, 3 ``REJECTED``, 4 ``STOPPED``,
       5 ``CHECKING``, 6 ``CHECKED``, 7 ``NO_CONTEXT``, 13:8 ``CHECK_CTX``
   * - 0x0148
     - ``TBG_START_LO``
     - RW
     - 0
     - host time of the centre of preamble symbol 0, 31:0
   * - 0x014C
     - ``TBG_START_HI``
     - RW
     - 0
     - 15:0, bits 47:32 of the same
   * - 0x0150
     - ``TBG_FORMAT``
     - RW
     - 0x00030080
     - 12:0 ``LENGTH``, 17:16 ``RATE``, 21:20 ``MODULATION``, 28:24 ``BIN``,
       31 ``FIXED``
   * - 0x0154
     - ``TBG_OFFSET``
     - RW
     - 0
     - carrier offset from the bin centre, ``f_bin / 2^32``, two's complement
   * - 0x0158
     - ``TBG_LEVEL``
     - RW
     - 512
     - 15:0 level ``L``
   * - 0x015C
     - ``TBG_PATTERN``
     - RW
     - 0
     - fixed payload pattern, bit 0 first
   * - 0x0160
     - ``TBG_BITS``
     - RO
     - 0
     - bits compared by the checker
   * - 0x0164
     - ``TBG_ERRORS``
     - RO
     - 0
     - bit errors found by the checker
   * - 0x0168
     - ``TBG_FLIP``
     - RW
     - 0
     - payload bits inverted by the generator, bit ``n mod 32`` for payload
       bit ``n``
   * - 0x0180 + 4 r
     - ``LOOP_GAINS`` row ``r``
     - RW
     - see below
     - 4:0 ``CARRIER_KP``, 12:8 ``CARRIER_KI``, 20:16 ``TIMING_KP``, 28:24
       ``TIMING_KI``, stage 0 shifts of the carrier and timing loops
   * - 0x10000
     - plan window
     - RW
     - 
     - entry ``e`` word ``w`` at ``0x10000 + 16 e + 4 w`` of the bank that
       the walk is not on (Commit and swap)

A plan-window write to the protected shadow answers SLVERR and changes
nothing. RO registers ignore writes and answer OKAY.

``LOOP_GAINS`` has 18 rows. Row ``r`` holds the stage 0 shifts of
modulation ``r div 6`` and length class ``7 + r mod 6``. The reset values
come from the reference model's design of the stepped loops for each
modulation and length class:

.. list-table::
   :header-rows: 1

   * - Length class
     - QPSK (rows 0 to 5)
     - 8PSK (rows 6 to 11)
     - 16QAM (rows 12 to 17)
   * - 7 (128 to 255)
     - 0x11070904
     - 0x11070A04
     - 0x11070A04
   * - 8 (256 to 511)
     - 0x12070A04
     - 0x12070A05
     - 0x160B0903
   * - 9 (512 to 1,023)
     - 0x12090B05
     - 0x160C0A04
     - 0x13080A04
   * - 10 (1,024 to 2,047)
     - 0x12080D06
     - 0x11090C04
     - 0x140C0B04
   * - 11 (2,048 to 4,095)
     - 0x160B0E06
     - 0x11080B04
     - 0x12070A03
   * - 12 (4,096)
     - 0x150C1007
     - 0x13070C04
     - 0x13080A03