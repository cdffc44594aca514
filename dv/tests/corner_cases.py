import math
import os
import sys

import numpy as np

# The generator runs as a script or is imported by the model checks; its tables are in whichever
# of the two is loading this module.
generate = sys.modules.get("generate") or sys.modules["__main__"]
bounds = generate.bounds
control = generate.control
receiver = generate.receiver
waveform = generate.waveform
entry = generate.entry
offset_word = generate.offset_word
AXI_SPACING = generate.AXI_SPACING
COMMIT_MARGIN = generate.COMMIT_MARGIN

# HOST ADDRESSES
REG_ID = generate.REG_ID
REG_CTRL = generate.REG_CTRL
REG_STATUS = generate.REG_STATUS
REG_IRQ_STATUS = generate.REG_IRQ_STATUS
REG_IRQ_ENABLE = 0x0014
REG_FRAME = generate.REG_FRAME
REG_GUARD = generate.REG_GUARD
REG_PLAN_COMMIT = generate.REG_PLAN_COMMIT
REG_GAIN_MANUAL = 0x0040
REG_FRONT_FILTER = 0x0050
REG_GAIN_LIMITS = 0x0044
REG_ATTACK = 0x0054
REG_AGC_TIMES = 0x005C
REG_FRONT_GAIN = 0x0064
REG_REC_SENT = generate.REG_REC_SENT
REG_REC_LOST = 0x00C4
REG_OUT_PACKETS = generate.REG_OUT_PACKETS
REG_OUT_DROPPED = generate.REG_OUT_DROPPED
REG_OUT_FREE_PAGES = generate.REG_OUT_FREE_PAGES
REG_CTX_BUSY_LO = generate.REG_CTX_BUSY_LO
CTRL_DATAPATH_RESET = 1 << 0
CTRL_AGC_ENABLE = 1 << 1
IRQ_OVERFLOW = 1 << 0
IRQ_EARLY = generate.IRQ_EARLY
IRQ_DROPPED = generate.IRQ_DROPPED
IRQ_FRAME = generate.IRQ_FRAME
GAIN_UNITY = 512
GAIN_CODES_PER_DB = 16

# SOFT-BIT BUFFER
LLRS_PER_WORD = 16
WORDS_PER_PAGE = 64
REC_FIFO = 512

WIDE_FRAC = 8  # fraction bits of adc_wide.hex


def pages_of(length, modulation=0):
    return control.pages_of(entry(0, 0, length, 0, modulation=modulation))


def beats_of(length, modulation=0):
    return control.beats_of(entry(0, 0, length, 0, modulation=modulation))


def walk_cycle(case, frame_start, tick):
    """First cycle in which an entry opening G before frame_start + tick can be examined."""
    return control.ceil_div(frame_start + tick - case.guard - control.A_MAX, 2)


def arm_cycle(case, frame_start, e):
    """First cycle in which the arm stage can take entry e."""
    return control.ceil_div(frame_start + e.tick - case.guard - control.arm_lead(e.rate), 2)


class CornerCase(generate.Case):
    """A case with host responses, port expectations, a shaped input or soft-bit drops of its own."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.extra_actions = []  # host lines the control model never sees, (cycle, text)
        self.expect_lines = []  # expect.txt lines, (first, last, text)
        self.closing_reads = {}  # address: value replacing the last expected read of it
        self.dc_steps = []  # (case cycle, complex DC) added to the input from that cycle on
        self.wide_input = False
        self.hold_release = None  # soft-bit sink held low from cycle 0 up to this cycle
        self.drop_after = None  # (first, last) cycles between which no entry may be armed
        self.lost_keys = set()  # (frame, index) of records lost to a full record FIFO
        self.neighbour_keys = []  # (frame, index) of bursts judged against their neighbours' leakage
        self.neighbour = {}  # their expectations, by (frame, index)
        self.own_symbol_keys = []  # (frame, index) of bursts whose Es/N0 is judged on their own loop symbols

    # HOST ACTIONS OUTSIDE THE CONTROL MODEL
    def response_write(self, addr, data, response, cycle=None):
        cycle = max(self.cursor, cycle or 0)
        self.extra_actions.append((cycle, "%d write %x %x %s" % (cycle, addr, data & 0xFFFFFFFF, response)))
        self.cursor = cycle + AXI_SPACING
        return cycle

    def response_read(self, addr, data, response, cycle=None):
        cycle = max(self.cursor, cycle or 0)
        self.extra_actions.append((cycle, "%d expect_read %x %x %s" % (cycle, addr, data & 0xFFFFFFFF, response)))
        self.cursor = cycle + AXI_SPACING
        return cycle

    def expect(self, first, last, text):
        assert last >= first, "empty expectation %s" % text
        self.expect_lines.append((int(first), int(last), text))

    # SOFT-BIT RESERVATIONS
    def check_reservations(self, model):
        if self.hold_release is None:
            super().check_reservations(model)
            return
        model.hold_reservations(*self.drop_after)

    def run_phases(self):
        model, records, packets, all_bursts = super().run_phases()
        dropped = {(r.frame, r.index) for r in model.records if r.dropped}
        for record in model.records:
            if (record.frame, record.index) in dropped and record.status == control.DETECTED:
                self.cut_packets.append((record.measurement["end_tick"] / 2, record.frame, record.index))
        packets = [p for p in packets if (p.frame, p.index) not in dropped]
        return model, records, packets, all_bursts

    # STIMULUS
    def shape(self, signal):
        for cycle, dc in self.dc_steps:
            signal[2 * cycle:] += dc
        return signal

    def finish(self, out_dir):
        self.neighbour = {key: leakage_expectation(self, key) for key in self.neighbour_keys}
        original = waveform.synthesize
        captured = {}

        def synthesize(*args):
            captured["signal"] = self.shape(original(*args))
            return captured["signal"]

        waveform.synthesize = synthesize
        try:
            result = super().finish(out_dir)
        finally:
            waveform.synthesize = original
        self.write_extra(out_dir, captured["signal"])
        if self.own_symbol_keys:
            self.write_own_symbols(out_dir, result[0], result[1])
        return result

    def write_extra(self, out_dir, signal):
        if self.neighbour:
            self.write_neighbour(out_dir)
        if self.lost_keys:
            path = os.path.join(out_dir, "records.txt")
            with open(path) as f:
                lines = [line for line in f if tuple(int(v) for v in line.split()[1:3]) not in self.lost_keys]
            with open(path, "w") as f:
                f.writelines(lines)

        path = os.path.join(out_dir, "host.txt")
        with open(path) as f:
            lines = [line.rstrip("\n") for line in f if line.strip()]
        for addr, value in self.closing_reads.items():
            marker = " expect_read %x " % addr
            last = max(k for k, line in enumerate(lines) if marker in line)
            lines[last] = lines[last].split(marker)[0] + marker + "%x" % value
        merged = [(int(line.split()[0]), 0, k, line) for k, line in enumerate(lines)]
        merged += [(cycle, 1, k, text) for k, (cycle, text) in enumerate(self.extra_actions)]
        with open(path, "w") as f:
            for _, _, _, line in sorted(merged):
                f.write(line + "\n")

        expect = list(self.expect_lines)
        if self.hold_release is not None:
            expect.append((0, self.hold_release - 1, "hold llr"))
        if expect:
            with open(os.path.join(out_dir, "expect.txt"), "w") as f:
                for first, last, text in sorted(expect):
                    f.write("%d %d %s\n" % (first, last, text))

        # The testbench amplifies the unrounded input, so the gain never scales rounding noise.
        if self.wide_input:
            scale = 1 << WIDE_FRAC
            re = np.round(signal.real * scale).astype(np.int64) & 0xFFFFFFFF
            im = np.round(signal.imag * scale).astype(np.int64) & 0xFFFFFFFF
            with open(os.path.join(out_dir, "adc_wide.hex"), "w") as f:
                for k in range(0, len(signal) - 1, 2):
                    f.write("%08x%08x%08x%08x\n" % (im[k + 1], re[k + 1], im[k], re[k]))
            os.remove(os.path.join(out_dir, "adc.hex"))

    def write_neighbour(self, out_dir):
        """Moves the Es/N0 and hard decisions of the neighbour-judged bursts into neighbour.txt.

        The testbench takes one tolerance per case and exact hard decisions, so those bursts'
        Es/N0 is written as x in records.txt and their bits as - in packets.txt, and the
        run's own records and packets are judged against neighbour.txt afterwards.
        """
        bits = {}
        for name, column, blank in (("records.txt", 8, "x"), ("packets.txt", 4, "-")):
            path = os.path.join(out_dir, name)
            with open(path) as f:
                lines = [line.split() for line in f if line.strip()]
            for fields in lines:
                key = tuple(int(v) for v in fields[1:3]) if name == "records.txt" else \
                    tuple(int(v) for v in fields[0:2])
                if key in self.neighbour:
                    if name == "packets.txt":
                        bits[key] = (fields[2], fields[column])
                    fields[column] = blank
            with open(path, "w") as f:
                f.writelines(" ".join(fields) + "\n" for fields in lines)
        with open(os.path.join(out_dir, "neighbour.txt"), "w") as f:
            for key, expected in sorted(self.neighbour.items()):
                count, value = bits[key]
                f.write("%d %d %d %d %d %s %s\n" % (key[0], key[1], expected["esn0"], expected["esn0_tol"],
                                                   expected["error_bound"], count, value))

    def write_own_symbols(self, out_dir, model, samples):
        """Moves the Es/N0 of the bursts in own_symbol_keys into own_symbols.txt.

        Their reading is judged against the Es/N0 of the loops' symbols of the run, which only the
        run gives, so their Es/N0 is written as x in records.txt. symbols.txt carries their sent
        symbols, and own_symbols.txt the tolerance and the model's reading, which is printed only.
        """
        judged = [r for r in model.records
                  if (r.frame, r.index) in self.own_symbol_keys and r.status == control.DETECTED]
        assert len(judged) == len(self.own_symbol_keys), "a burst judged on its symbols is not detected"
        estimates = {(r.frame, r.index): receiver.demodulate(samples, r.entry, r.frame_start, self.guard,
                                                             self.model_settings, path="channel")
                     for r in judged}
        self.write_symbols(out_dir, judged, estimates)

        path = os.path.join(out_dir, "records.txt")
        with open(path) as f:
            lines = [line.split() for line in f if line.strip()]
        for fields in lines:
            if tuple(int(v) for v in fields[1:3]) in estimates:
                fields[8] = "x"
        with open(path, "w") as f:
            f.writelines(" ".join(fields) + "\n" for fields in lines)
        with open(os.path.join(out_dir, "own_symbols.txt"), "w") as f:
            for key, result in sorted(estimates.items()):
                reading = "x" if result is None else "%.1f" % result["esn0"]
                f.write("%d %d %d %s\n" % (key[0], key[1], OWN_SYMBOL_ESN0_TOLERANCE, reading))


# LEAKAGE OF A STRONGER NEIGHBOUR
NEIGHBOUR_TAIL = 1e-4  # chance that a receiver with exact timing and carrier exceeds the error bound


def own_matched_filter(signal, burst, ticks):
    """RRC of unity DC gain on the burst's own carrier and phase, evaluated at the given ticks."""
    period = waveform.symbol_ticks(burst.rate)
    half = int(math.ceil(waveform.PULSE_SPAN * period)) + 1
    out = np.empty(len(ticks), dtype=complex)
    for k, tick in enumerate(ticks):
        n = np.arange(max(0, int(tick) - half), min(len(signal), int(tick) + half + 2))
        carrier = np.exp(-1j * (2 * np.pi * burst.carrier() / waveform.F_TICK * n + burst.phase))
        out[k] = np.sum(signal[n] * carrier * waveform.rrc((tick - n) / period)) / period
    return out


def poisson_bound(mean, tail):
    """Smallest count that a Poisson count of the given mean exceeds with probability under tail."""
    count = 0
    term = math.exp(-mean)
    below = term
    while 1 - below >= tail:
        count += 1
        term *= mean / count
        below += term
    return count


def leakage_expectation(case, key):
    """Es/N0 of a burst with every other burst's leakage through its matched filter counted as noise.

    The built bursts are filtered noiseless, each on its own, by the root raised cosine on the
    burst's own carrier at its data symbols' centres. The symbol energy is the mean square of
    the burst's own output and the interference that of the others' outputs. The bit-error
    bound takes the interference as Gaussian and adds the margin of a Poisson count.
    """
    burst = case.bursts[key]
    period = waveform.symbol_ticks(burst.rate)
    ticks = burst.arrival + period * np.arange(control.PREAMBLE_LEN, burst.length)
    size = int(math.ceil(ticks[-1] + (waveform.PULSE_SPAN + 2) * period))
    own = np.zeros(size, dtype=complex)
    waveform.add_burst(own, burst)
    others = np.zeros(size, dtype=complex)
    for other in case.bursts.values():
        if other is not burst:
            waveform.add_burst(others, other)
    symbol_energy = float(np.mean(np.abs(own_matched_filter(own, burst, ticks)) ** 2))
    interference = float(np.mean(np.abs(own_matched_filter(others, burst, ticks)) ** 2))
    noise = (case.noise_rms ** 2 + 2.0 / 12) / period
    sinr = symbol_energy / (noise + interference)

    spread = bounds.esn0_estimate_db_std(sinr, len(ticks))
    errors = 2 * len(ticks) * 0.5 * math.erfc(math.sqrt(sinr / 2))
    expected = {
        "esn0": int(round(16 * 10 * math.log10(sinr))),
        "esn0_tol": math.ceil(16 * (generate.SIGMAS * spread + generate.ESN0_ALLOWANCE)),
        "errors": errors,
        "error_bound": poisson_bound(errors, NEIGHBOUR_TAIL),
    }
    print("%s %s: interference %.2f dB over the noise, Es/N0 with it %.2f dB (tolerance %d), "
          "expected bit errors %.2f, bound %d" % (case.name, key, 10 * math.log10(interference / noise),
                                                 10 * math.log10(sinr), expected["esn0_tol"], errors,
                                                 expected["error_bound"]))
    return expected


def eb_n0_to_es_n0(ebn0, bits=2):
    return ebn0 + 10 * math.log10(bits)


# CORNER CASES OF THE REQUIREMENTS
def case_zero_guard():
    """GUARD zero and three bursts with no gap on one carrier, each exactly on its tick."""
    case = CornerCase("zero_guard", seed=3000, guard=0, noise_rms=60.0)
    case.write(REG_GUARD, case.guard)
    rate = 3
    period = waveform.symbol_ticks(rate)
    entries = []
    tick = 3000
    for length in (300, 240, 360):
        entries.append(entry(tick, rate, length, 9, offset_word(0.6e6)))
        tick += int(round(length * period))
    case.load_plan(entries)
    case.strobe()

    # A zero guard leaves only the tick itself, so every burst arrives on it.
    for k, e in enumerate(entries):
        case.burst(1, k, e, esn0=20.0, timing=0.0, freq=0.01 * (k - 1))
    return case


def case_min_ebn0(rate):
    """Plus and minus 10% of the symbol rate at Eb/N0 2 dB, one burst each, at one rate."""
    case = CornerCase("min_ebn0_r%d" % rate, seed=3100 + rate)
    case.write(REG_GUARD, case.guard)
    length = 256 if rate < 2 else 512
    entries = [entry(2000, rate, length, 6, offset_word(-0.5e6)),
               entry(22000, rate, length, 23, offset_word(0.8e6))]
    case.load_plan(entries)
    case.strobe()
    case.burst(1, 0, entries[0], esn0=eb_n0_to_es_n0(2.0), timing=0.3, freq=0.1)
    case.burst(1, 1, entries[1], esn0=eb_n0_to_es_n0(2.0), timing=-0.3, freq=-0.1)

    # At 2 dB the decision-directed Es/N0 reads high and hard decisions carry errors by design.
    case.llr_check = "none"
    case.unchecked = {"esn0"}
    return case


def case_hop_strong(rate):
    """A terminal hopping between carriers lands twice beside a carrier 20 dB stronger.

    At 16 Msym/s the pair straddles a bin edge, at 2 Msym/s it shares a bin. The carriers sit
    1.3 symbol rates apart and both bursts of a pair are 10% off towards each other, the weak one
    once above and once below the strong one.
    """
    name = "hop_strong_16m" if rate == 3 else "hop_strong_2m"
    case = CornerCase(name, seed=3200 + rate, noise_rms=60.0)
    case.write(REG_GUARD, case.guard)
    period = waveform.symbol_ticks(rate)
    symbol_rate = waveform.symbol_rate(rate)
    spacing = 1.3 * symbol_rate
    bin_spacing = waveform.F_TICK / 32
    length = 256 if rate == 3 else 128
    strong_length = 600 if rate == 3 else 280
    span = int(length * period)

    # (strong bin, strong offset, weak bin, weak offset, strong error, weak error)
    if rate == 3:
        half = (bin_spacing - spacing) / 2
        pairs = [(12, half, 13, -half, 0.1, -0.1),
                 (20, -half, 19, half, -0.1, 0.1)]
    else:
        pairs = [(21, -spacing / 2, 21, spacing / 2, 0.1, -0.1),
                 (8, spacing / 2, 8, -spacing / 2, -0.1, 0.1)]

    # terminal: home carrier, weak side of pair 0, home carrier, weak side of pair 1
    gap = 4 * case.guard + 8000
    entries, bursts, weak = [], [], []
    tick = 2000
    home = [(3, offset_word(0.2 * symbol_rate)), (27, offset_word(-0.3 * symbol_rate))]
    for k, (strong_bin, strong_offset, weak_bin, weak_offset, strong_error, weak_error) in enumerate(pairs):
        entries.append(entry(tick, rate, length, home[k][0], home[k][1]))
        bursts.append(dict(esn0=15.0, timing=0.2, freq=0.02))
        tick += span + gap
        strong_tick = tick - int(100 * period)
        entries.append(entry(strong_tick, rate, strong_length, strong_bin, offset_word(strong_offset)))
        bursts.append(dict(esn0=35.0, timing=-0.1, freq=strong_error))
        entries.append(entry(tick, rate, length, weak_bin, offset_word(weak_offset)))
        bursts.append(dict(esn0=15.0, timing=0.25 * (1 - 2 * k), freq=weak_error))
        weak.append(entries[-1])
        tick = strong_tick + int(strong_length * period) + gap
    order = sorted(range(len(entries)), key=lambda k: entries[k].tick)
    entries = [entries[k] for k in order]
    bursts = [bursts[k] for k in order]
    case.load_plan(entries)
    case.strobe()
    for k, e in enumerate(entries):
        case.burst(1, k, e, **bursts[k])

    # Part of the strong neighbour's spectrum lies inside the weak burst's matched filter, so the
    # weak bursts' Es/N0 and bit errors are judged against the leakage computed from the bursts.
    case.neighbour_keys = [(1, k) for k, e in enumerate(entries) if any(e is w for w in weak)]
    return case


def case_swap_span():
    """A plan swap with a burst across the frame boundary and entries on both sides of it.

    The old bank's last entries open one to six ticks before the new frame, the new bank's
    first entries open on its first tick.
    """
    case = CornerCase("swap_span", seed=3300, guard=128, noise_rms=60.0)
    case.write(REG_GUARD, case.guard)
    frame_ticks = 2 * control.FRAME_LEAD
    guard = case.guard

    spanning = entry(frame_ticks - 20000, 2, 800, 17, offset_word(-0.4e6))
    last = [entry(frame_ticks - k + guard, 3, 128 + 150 * (6 - k), 2 + k, offset_word(0.2e6 * k))
            for k in range(6, 0, -1)]
    ended = entry(frame_ticks + guard, 3, 128, 30)
    old = [entry(2000, 3, 256, 4, offset_word(0.3e6)), spanning] + last + [ended]
    case.load_plan(old)
    first = case.strobe()
    new = [entry(guard, 3, 200 + 160 * k, 10 + k, offset_word(-0.3e6 * k)) for k in range(4)]
    new.append(entry(12000, 1, 300, 24, offset_word(0.5e6)))
    case.load_plan(new, cycle=first + 16)
    case.strobe(first + control.FRAME_LEAD)

    case.burst(1, 0, old[0], timing=0.1, freq=0.01)
    case.burst(1, 1, spanning, timing=-0.2, freq=-0.02)
    for k in range(2, 2 + len(last)):
        case.burst(1, k, old[k], timing=0.05 * (k - 4), freq=0.01 * ((k % 3) - 1))
    for k, e in enumerate(new):
        case.burst(2, k, e, timing=0.1 - 0.05 * k, freq=0.015 * ((k % 3) - 1))
    return case


def case_dc_busy():
    """Apertures back to back on every bin, a DC step at the ADC, and bin-0 bursts after it.

    The DC estimate has the quiet time before the first aperture to settle on the first level.
    The step comes while apertures are open everywhere, and the estimate must follow it.
    """
    case = CornerCase("dc_busy", seed=3400, guard=64, noise_rms=55.0)
    case.write(REG_GUARD, case.guard)
    # A leak shift of 12 (the power window stays at its reset value of 6) lets the estimate
    # settle within the case; the reset value of 20 takes milliseconds, as the specification says.
    case.write(REG_FRONT_FILTER, 0x0000060C)
    rate = 3
    length = 300
    duration = int(round(length * waveform.symbol_ticks(rate)))
    rounds = 7
    entries = [entry(case.guard + 64 * bin + r * duration, rate, length, bin)
               for r in range(rounds) for bin in range(32)]
    case.load_plan(entries)
    strobe = case.strobe()
    frame_start = case.frame_start(1)

    # bin-0 bursts in the round before the step and in the last three rounds
    step_round = 2
    for r in [1, 4, 5, 6]:
        case.burst(1, 32 * r, entries[32 * r], esn0=20.0, timing=0.1 * (r - 3), freq=0.004 * (r - 3))
    case.burst(1, 32 * 3 + 9, entries[32 * 3 + 9], esn0=20.0, timing=0.1, freq=-0.01)
    case.dc_steps.append((0, 180 - 120j))
    step_cycle = (frame_start + step_round * duration + duration // 2) // 2
    case.dc_steps.append((step_cycle, -420 + 330j))
    assert step_cycle > strobe
    case.packet_order = "free"
    case.model_results = False
    return case


# DROPS UNDER BACKPRESSURE
def backpressure_rounds(case, rounds, bins, length, first_tick=None):
    rate = 3
    duration = int(round(length * waveform.symbol_ticks(rate)))
    start = case.guard if first_tick is None else first_tick
    return [entry(start + 64 * bin + r * duration, rate, length, bin) for r in range(rounds) for bin in bins]


# Two pages whether the whole burst or the payload alone is counted
DROP_LENGTH = 600


def case_drops_backpressure():
    """The soft-bit sink held low until reservations fail, then released.

    Every burst reserves two pages, so the 1,024 pages last 512 bursts and the 17th round of
    32 is dropped whole. Entries armed once the queued packets have left must be complete.
    """
    case = CornerCase("drops_backpressure", seed=3500, guard=64, noise_rms=55.0)
    case.rec_sink = "always"
    case.write(REG_GUARD, case.guard)
    length = DROP_LENGTH
    filled = backpressure_rounds(case, 17, range(32), length)
    strobe = case.cursor + (4 * (len(filled) + 32) + 1) * AXI_SPACING + COMMIT_MARGIN
    frame_start = 2 * strobe + control.FRAME_LEAD

    # release after the last failed reservation, and arm again once every queued beat can have left
    release = arm_cycle(case, frame_start, filled[-1]) + 200
    queued_beats = 512 * beats_of(length) + 32
    resume = release + queued_beats + 4000
    resume_tick = 2 * resume + control.arm_lead(3) + case.guard - frame_start
    later = backpressure_rounds(case, 1, range(32), 300, first_tick=resume_tick)
    entries = filled + later
    case.load_plan(entries)
    case.strobe(strobe)
    for index, e in enumerate(entries):
        case.burst(1, index, e, esn0=20.0, timing=0.1 * ((index % 5) - 2), freq=0.004 * ((index % 7) - 3))
    case.hold_release = release
    case.drop_after = (release, arm_cycle(case, frame_start, later[0]))
    case.read(REG_OUT_FREE_PAGES, 0, cycle=release - 100)
    case.packet_drain = True
    case.drain_cycles_per_beat = 1
    case.model_results = False
    return case


def case_drops_pages():
    """Pages reserved at arming for the payload's LLRs, read while the sink is held.

    Each modulation has a burst whose LLRs fill exactly one page and one a symbol longer that
    needs two. The read comes once all six are armed and before the first ends, while no packet
    can leave.
    """
    case = CornerCase("drops_pages", seed=3700, guard=64, noise_rms=55.0)
    case.write(REG_GUARD, case.guard)
    one_page = {0: 576, 1: 405, 2: 320}  # 1,024, 1,023 and 1,024 LLRs
    layout = [(modulation, length + extra) for modulation, length in one_page.items() for extra in (0, 1)]
    entries = [entry(3000 + 200 * k, 3, length, 4 + 5 * k, offset_word(0.2e6 * (k - 2)), modulation=modulation)
               for k, (modulation, length) in enumerate(layout)]
    assert [control.pages_of(e) for e in entries] == [1, 2] * 3, "drops_pages: page boundaries"
    case.load_plan(entries)
    case.strobe()
    frame_start = case.frame_start(1)
    for k, e in enumerate(entries):
        case.burst(1, k, e, esn0=18.0, timing=0.1 * (k - 2), freq=0.01 * (k - 2))
    armed = arm_cycle(case, frame_start, entries[-1]) + 100
    assert 2 * armed + 2000 < min(b.end_tick() for b in case.bursts.values())
    release = armed + 400
    case.read(REG_OUT_FREE_PAGES, control.OUT_PAGES - sum(control.pages_of(e) for e in entries), cycle=armed)
    case.hold_release = release
    case.drop_after = (release, release)
    case.packet_order = "free"
    case.model_results = False
    return case


def case_drops_dpreset():
    """Reservations failing behind a held sink, then a datapath reset with the sink still held.

    Bins 0 to 30 fill the buffer. A long burst on bin 31 holds a reservation and is being written
    when the reset comes, so it leaves as a descriptor-only packet and its record is aborted.
    """
    case = CornerCase("drops_dpreset", seed=3600, guard=64, noise_rms=55.0)
    case.rec_sink = "always"
    case.write(REG_GUARD, case.guard)
    length = DROP_LENGTH
    period = waveform.symbol_ticks(3)
    duration = int(round(length * period))
    filled = backpressure_rounds(case, 18, range(31), length)
    long_tick = case.guard + 64 * 31 + 15 * duration
    written = entry(long_tick, 3, 2400, 31, offset_word(0.2e6))
    entries = sorted(filled + [written], key=lambda e: e.tick)
    strobe = case.cursor + (4 * (len(entries) + 2) + 1) * AXI_SPACING + COMMIT_MARGIN
    frame_start = 2 * strobe + control.FRAME_LEAD

    # the reset falls once the records of the last full round have left, inside the long burst
    last_close = frame_start + filled[-1].tick + case.guard + control.burst_ticks_ceil(length, 3)
    assert_cycle = control.ceil_div(last_close + 2 * control.REPORT_LATENCY, 2) + 200
    clear_cycle = assert_cycle + 400
    assert frame_start + written.tick + 300 * period < 2 * assert_cycle
    assert 2 * assert_cycle < frame_start + written.tick + (written.length - 150) * period

    # An entry armed now would find no pages, and whether an aborted burst's record then carries
    # the dropped flag is left open, so the next entry is one the reset stops from being examined.
    unexamined_open = 2 * (assert_cycle + 1000) + control.A_MAX
    unexamined = entry(unexamined_open - frame_start + case.guard, 3, 200, 1)
    entries.append(unexamined)
    case.load_plan(entries)
    case.strobe(strobe)
    for index, e in enumerate(entries):
        if e is unexamined:
            continue
        case.burst(1, index, e, esn0=20.0, timing=0.1 * ((index % 5) - 2), freq=0.004 * ((index % 7) - 3))
    case.cut_packets.append((assert_cycle, 1, entries.index(written)))
    case.write(REG_CTRL, CTRL_DATAPATH_RESET, cycle=assert_cycle)
    case.write(REG_CTRL, 0, cycle=clear_cycle)
    case.actions.append((clear_cycle, "expect_read", REG_CTRL, 0))

    # the sink is released after the reset is cleared, and a new plan arms once the queue has left
    release = clear_cycle + 40
    queued_beats = 31 * 16 * beats_of(length) + 64
    case.write(REG_GUARD, case.guard)
    new = backpressure_rounds(case, 1, range(0, 32, 2), 300, first_tick=2000)
    case.load_plan(new)
    new_strobe = max(case.cursor + COMMIT_MARGIN, release + queued_beats + 4000 - control.FRAME_LEAD // 2)
    case.strobe(new_strobe)
    for index, e in enumerate(new):
        case.burst(2, index, e, esn0=20.0, timing=0.05 * ((index % 5) - 2), freq=0.004 * ((index % 5) - 2))
    case.hold_release = release
    case.drop_after = (assert_cycle, new_strobe + 1)
    case.packet_drain = True
    case.drain_cycles_per_beat = 1
    case.model_results = False
    return case


# AUTOMATIC GAIN CONTROL
def agc_registers(case, limits, decay_interval, hold, attack_power=192, clips=1):
    """AGC settings shared by the gain cases; levels in gain codes, 1/16 dB below full scale."""
    case.write(REG_GAIN_LIMITS, (limits[1] << 16) | limits[0])
    case.write(REG_AGC_TIMES, (hold << 16) | decay_interval)
    case.write(REG_ATTACK, (clips << 16) | attack_power)


def aperture_cycles(case, frame, e):
    open_tick = case.frame_start(frame) + e.tick - case.guard
    close_tick = open_tick + 2 * case.guard + control.burst_ticks_ceil(e.length, e.rate)
    return open_tick // 2, control.ceil_div(close_tick, 2)


# Cycles the front may take to see an aperture open, for the gain rules
APERTURE_SETTLE = 256
ATTACK_TIME = 1000  # cycles from the first strong samples to the last attack
DECAY_STEP = 1  # AGC_STEPS reset value
OWN_SYMBOL_ESN0_TOLERANCE = 25  # 1/16 dB, a reading against the Es/N0 of its own loop symbols


def case_agc_step(rate):
    """A burst, one 30 dB stronger and one 30 dB weaker again on one carrier, with the AGC on.

    The AGC settles the noise near its target before the first burst. The strong burst clips
    until the attacks bring the gain down, and the gain climbs back between apertures.
    """
    name = "agc_step_16m" if rate == 3 else "agc_step_2m"
    case = CornerCase(name, seed=3800 + rate, guard=128, noise_rms=20.0)
    case.wide_input = True
    case.write(REG_GUARD, case.guard)
    agc_registers(case, limits=(32, 992), decay_interval=4, hold=1024)
    case.write(REG_CTRL, CTRL_AGC_ENABLE)
    period = waveform.symbol_ticks(rate)
    length = 400 if rate == 3 else 160
    gap = 12000  # ticks between one aperture's close and the next one's open
    entries = []
    tick = 6000
    for k in range(3):
        entries.append(entry(tick, rate, length, 14, offset_word(-0.7e6)))
        tick += int(length * period) + 2 * case.guard + gap
    case.load_plan(entries)
    case.strobe()
    levels = [12.0, 42.0, 12.0]
    for k, e in enumerate(entries):
        case.burst(1, k, e, esn0=levels[k], timing=0.2 - 0.2 * k, freq=0.01 * (k - 1))

    # gain rules: no rise inside an aperture, single decay steps anywhere, no clip after the attack
    for e in entries:
        first, last = aperture_cycles(case, 1, e)
        case.expect(first + APERTURE_SETTLE, last, "gain_no_rise")
    end = aperture_cycles(case, 1, entries[-1])[1] + 2000
    case.expect(case.strobes[0], end, "gain_rise_step %d" % DECAY_STEP)
    strong = case.bursts[(1, 1)]
    first_strong = int(strong.arrival - waveform.PULSE_SPAN * period) // 2
    case.expect(first_strong + ATTACK_TIME, end, "no_clip")
    case.expect(0, first_strong - 1, "no_clip")

    # The strong burst lies near the loops' own symbol floor, which its reading estimates along with
    # the channel, so it is judged against the Es/N0 of its own loop symbols.
    case.own_symbol_keys = [(1, 1)]
    case.model_results = False
    return case


def case_host_agc():
    """GAIN_MANUAL with the AGC off, the AGC settling at its upper limit, then GAIN_MANUAL again."""
    case = CornerCase("host_agc", seed=3900, guard=128, noise_rms=30.0)
    case.wide_input = True
    case.write(REG_GUARD, case.guard)
    upper = GAIN_UNITY + 10 * GAIN_CODES_PER_DB
    agc_registers(case, limits=(352, upper), decay_interval=8, hold=256)
    manual = [GAIN_UNITY + 5 * GAIN_CODES_PER_DB, GAIN_UNITY - 7 * GAIN_CODES_PER_DB]
    case.write(REG_GAIN_MANUAL, manual[0])
    rate = 3
    entries = [entry(4000 + 50000 * k, rate, 300, 5 + 9 * k, offset_word(0.3e6 * (k - 1))) for k in range(3)]
    case.load_plan(entries)
    strobe = case.strobe()
    case.expect(strobe - 400, strobe, "gain %d" % manual[0])

    # the AGC runs between the first and second burst's apertures and rises to its limit
    frame_start = case.frame_start(1)
    enable = (frame_start + entries[0].tick + 16000) // 2
    disable = (frame_start + entries[2].tick - 12000) // 2
    case.write(REG_CTRL, CTRL_AGC_ENABLE, cycle=enable)
    case.write(REG_GAIN_MANUAL, manual[1], cycle=enable + 2000)
    case.read(REG_FRONT_GAIN, upper, cycle=disable - 400)
    case.expect(enable + 8000, disable - 16, "gain %d" % upper)
    case.write(REG_CTRL, 0, cycle=disable)
    case.expect(disable + 32, disable + 8000, "gain %d" % manual[1])
    for k, e in enumerate(entries):
        case.burst(1, k, e, esn0=20.0, timing=0.1 * (k - 1), freq=0.01 * (1 - k))
    case.model_results = False
    return case


# HOST REGISTERS
UNMAPPED = [0x0000C, 0x0001C, 0x00038, 0x000F0, 0x20000, 0x3FFFC]


def case_host_errors():
    """Unmapped accesses, writes to read-only registers and to the protected plan window."""
    case = CornerCase("host_errors", seed=4000, guard=128)

    # reserved bits ignored, read-only registers unchanged by writes, IRQ_STATUS clear of nothing
    case.write(REG_GUARD, 0xFFFFC000 | case.guard)
    case.read(REG_GUARD, case.guard)
    for addr, value in [(REG_ID, generate.ID_VALUE), (REG_STATUS, 0), (REG_FRAME, 0), (REG_REC_SENT, 0),
                        (REG_OUT_DROPPED, 0), (REG_OUT_FREE_PAGES, control.OUT_PAGES), (REG_CTX_BUSY_LO, 0)]:
        case.response_write(addr, ~value, "okay")
        case.response_read(addr, value, "okay")
    case.response_write(REG_IRQ_STATUS, 0xF, "okay")
    case.response_read(REG_IRQ_STATUS, 0, "okay")

    # a commit over 4,096 entries is refused and leaves nothing pending
    case.response_write(REG_PLAN_COMMIT, control.PLAN_ENTRIES + 1, "slverr")
    case.response_read(REG_STATUS, 0, "okay")

    rate = 3
    entries = [entry(3000, rate, 200, 7, offset_word(0.4e6)), entry(16000, rate, 300, 21, offset_word(-0.2e6))]
    for index, e in enumerate(entries):
        for word, value in enumerate(e.words()):
            case.write(control.PLAN_WINDOW + 16 * index + 4 * word, value)

    # unmapped addresses, the first past the plan window, answer SLVERR, change nothing, read zero
    for addr in UNMAPPED:
        case.response_write(addr, 0xA5A5A5A5, "slverr")
        case.response_read(addr, 0, "slverr")
    for word, value in enumerate(entries[0].words()):
        case.response_read(control.PLAN_WINDOW + 4 * word, value, "okay")
    case.response_read(REG_GUARD, case.guard, "okay")
    case.response_read(REG_GAIN_MANUAL, GAIN_UNITY, "okay")
    case.write(REG_PLAN_COMMIT, len(entries))

    # the pending bank is protected until the strobe, and a second commit is refused
    changed = entries[1].words()
    changed[2] = entry(16000, rate, 500, 9).words()[2]
    case.response_write(control.PLAN_WINDOW + 16 + 8, changed[2], "slverr")
    case.response_read(control.PLAN_WINDOW + 16 + 8, entries[1].words()[2], "okay")
    case.response_write(REG_PLAN_COMMIT, 1, "slverr")
    case.strobe()
    case.burst(1, 0, entries[0], timing=0.2, freq=0.01)
    case.burst(1, 1, entries[1], timing=-0.1, freq=-0.02)
    return case


def raise_mask_clear(case, event, bit, enable_others, enabled_bits=0xF, pending=0):
    """irq high after the event, low once the bit is masked while it stays set, then cleared.

    pending holds status bits that are already set and stay set, unmasked or not.
    """
    case.expect(event + 50, event + 300, "irq 1")
    case.read(REG_IRQ_STATUS, bit | pending, cycle=event + 100)
    masked = case.write(REG_IRQ_ENABLE, enabled_bits & ~bit, cycle=event + 400)
    case.expect(masked + 50, masked + 300, "irq 0")
    case.read(REG_IRQ_STATUS, bit | pending, cycle=masked + 100)
    cleared = case.write(REG_IRQ_STATUS, bit, cycle=masked + 400)
    case.read(REG_IRQ_STATUS, pending, cycle=cleared + 8)
    enabled = case.write(REG_IRQ_ENABLE, enabled_bits if enable_others else 0, cycle=cleared + 16)
    case.expect(enabled + 50, enabled + 300, "irq 0")
    return enabled + 300


def case_host_irq():
    """Every interrupt source enabled, raised, masked and cleared, with irq watched throughout.

    Six hundred invalid entries leave their records into a held record stream, which overflows
    the record FIFO. An early strobe, a burst cut by the datapath reset and the frame strobe
    raise the other three bits.
    """
    case = CornerCase("host_irq", seed=4100, guard=128, noise_rms=60.0)
    case.rec_sink = "random"
    case.write(REG_GUARD, case.guard)
    case.write(REG_IRQ_ENABLE, 0xF)
    rate = 3
    period = waveform.symbol_ticks(rate)
    invalid_count = REC_FIFO + 88
    invalid = [entry(4000, rate, control.LEN_MIN - 1, k % 32) for k in range(invalid_count)]
    cut = entry(40000, rate, 1500, 5, offset_word(0.3e6))
    entries = invalid + [cut]
    strobe = case.cursor + (4 * len(entries) + 1) * AXI_SPACING + COMMIT_MARGIN
    case.load_plan(entries)
    case.strobe(strobe)
    frame_start = case.frame_start(1)

    case.expect(strobe - 300, strobe - 1, "irq 0")
    after = raise_mask_clear(case, strobe, IRQ_FRAME, True)
    early = case.strobe(after + 100, early=True)
    after = raise_mask_clear(case, early, IRQ_EARLY, True)

    # records of the invalid entries depart one a cycle; the held stream keeps 512 and loses the rest
    walk = walk_cycle(case, frame_start, invalid[0].tick)
    first_due = control.ceil_div(2 * walk + control.A_MAX
                                 + 2 * control.REPORT_LATENCY, 2)
    assert first_due > after + 500
    case.expect(first_due - 200, first_due + invalid_count + 1500, "hold rec")
    overflow = first_due + invalid_count
    after = raise_mask_clear(case, overflow + 1500, IRQ_OVERFLOW, True)
    case.expect(first_due + REC_FIFO + 16, overflow + 1400, "irq 1")
    case.lost_keys = {(1, k) for k in range(REC_FIFO, invalid_count)}
    case.read(REG_REC_LOST, len(case.lost_keys), cycle=after)

    # the datapath reset cuts the long burst while it is written
    reset = (frame_start + cut.tick + int(700 * period)) // 2
    assert reset > case.cursor + 100
    case.write(REG_CTRL, CTRL_DATAPATH_RESET, cycle=reset)
    case.write(REG_CTRL, 0, cycle=reset + 300)
    case.cut_packets.append((reset, 1, len(invalid)))
    case.burst(1, len(invalid), cut, timing=0.1, freq=0.01)
    after = raise_mask_clear(case, reset + 2000, IRQ_DROPPED, False)
    case.expect(reset + 1000, reset + 2300, "irq 1")
    case.closing_reads[REG_IRQ_STATUS] = 0
    case.closing_reads[REG_REC_SENT] = len(entries) - len(case.lost_keys)
    case.model_results = False
    return case



# RESETS IN TRAFFIC
class ResetCase(CornerCase):
    """A reset with a packet half sent behind a released sink and records queued behind a held one.

    Packets and records still inside the block when rst_n falls are lost, so only what has left
    by then, and what follows the reset, is expected.
    """

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.held_records = None  # (first, last) cycles the record stream is held
        self.llr_hold = None  # (first, last) cycles the soft-bit stream is held

    def run_phases(self):
        records, packets, all_bursts = [], [], []
        stretches = self.phases + [(self.actions, self.bursts, None)]
        for actions, bursts, reset_cycle in stretches:
            model = control.run([a for a in actions if a[1] != "reset"],
                                lambda record, bursts=bursts: self.detector(record, bursts))
            assert not model.slverr, "host writes refused: %s" % model.slverr
            stretch_records = model.departures()
            stretch_packets = model.packets()
            all_bursts += list(bursts.values())
            if reset_cycle is not None:
                first, last = self.held_records
                for r in stretch_records:
                    assert abs(r.departure - reset_cycle) > 64 or first <= r.departure, "record next to the reset"
                stretch_records = [r for r in stretch_records if r.departure < first]
                # The first packet is still on the wire at the reset, so no later one has left.
                first_packet = stretch_packets[0]
                assert len(first_packet.measurement["burst"].bits) // 16 > 2 * (reset_cycle - self.llr_hold[1])
                stretch_packets = []
            records += stretch_records
            packets += stretch_packets
        return model, records, packets, all_bursts


def traffic_before_reset(case, frame_start, reset_cycle, rate=3):
    """Entries for a reset in reset_cycle: done, closed with its record due, active, armed, free.

    Returns the entries with the index of each state.
    """
    period = waveform.symbol_ticks(rate)
    guard = case.guard
    reset_tick = 2 * reset_cycle - frame_start
    long_done = entry(2000, rate, 1000, 3, offset_word(0.4e6))
    closed = entry(reset_tick - 2 * control.REPORT_LATENCY + 2000 - guard - int(200 * period), rate, 200, 8)
    active = entry(reset_tick - int(500 * period), rate, 1000, 12, offset_word(-0.5e6))
    armed_open = 2 * (reset_cycle - 40) + control.arm_lead(rate)
    armed = entry(armed_open - frame_start + guard, rate, 160, 20)
    rejected = [entry(reset_tick - 2 * control.REPORT_LATENCY - 600 + guard + 2 * k, rate, control.LEN_MIN - 1, 25)
                for k in range(4)]
    entries = sorted([long_done, closed, active, armed] + rejected, key=lambda e: e.tick)
    return entries, dict(done=entries.index(long_done), closed=entries.index(closed),
                         active=entries.index(active), armed=entries.index(armed))


def case_reset_sys_mid():
    """rst_n with a packet half sent, records queued, a host write in flight and every context state."""
    case = ResetCase("reset_sys_mid", seed=4200, guard=128, noise_rms=60.0)
    case.rec_sink = "always"
    case.write(REG_GUARD, case.guard)
    strobe = case.cursor + (4 * 8 + 1) * AXI_SPACING + COMMIT_MARGIN
    frame_start = 2 * strobe + control.FRAME_LEAD
    reset_cycle = (frame_start + 60000) // 2
    entries, index = traffic_before_reset(case, frame_start, reset_cycle)
    case.load_plan(entries)
    case.strobe(strobe)
    for name in ("done", "closed", "active", "armed"):
        k = index[name]
        case.burst(1, k, entries[k], timing=0.1, freq=0.01)

    # Packets wait behind the held sink. Released 50 cycles before the reset, the first packet of
    # 118 beats is half sent when rst_n falls.
    case.llr_hold = (0, reset_cycle - 51)
    case.expect(0, reset_cycle - 51, "hold llr")
    case.held_records = (reset_cycle - 400, reset_cycle + 40)
    case.expect(reset_cycle - 400, reset_cycle + 40, "hold rec")
    case.extra_actions.append((reset_cycle - 1, "%d write %x %x" % (reset_cycle - 1, REG_GAIN_MANUAL, 700)))
    case.reset(reset_cycle, 20)

    # reset values, then a new plan whose records and packets are all compared
    case.read(REG_GUARD, 64)
    case.read(REG_GAIN_MANUAL, GAIN_UNITY)
    case.read(REG_CTRL, 0)
    case.read(REG_REC_SENT, 0)
    case.read(REG_OUT_PACKETS, 0)
    case.read(REG_OUT_FREE_PAGES, control.OUT_PAGES)
    case.read(REG_IRQ_STATUS, 0)
    case.write(REG_GUARD, case.guard)
    after = [entry(2000, 3, 200, 5, offset_word(0.2e6)), entry(9000, 2, 256, 28, offset_word(-0.3e6))]
    case.load_plan(after)
    case.strobe()
    case.burst(1, 0, after[0], timing=-0.2, freq=0.01)
    case.burst(1, 1, after[1], timing=0.3, freq=-0.02)
    case.model_results = False
    return case


def case_reset_dp_mid():
    """DATAPATH_RESET with a packet half sent, records queued, the AGC running and every context state.

    The soft-bit and record streams are held across the reset and released as it is cleared, so
    both hand over a beat right after it ends.
    """
    case = CornerCase("reset_dp_mid", seed=4300, guard=128, noise_rms=60.0)
    case.rec_sink = "random"
    case.write(REG_GUARD, case.guard)
    agc_registers(case, limits=(32, 1023), decay_interval=8, hold=256)
    case.write(REG_CTRL, CTRL_AGC_ENABLE)
    strobe = case.cursor + (4 * 8 + 1) * AXI_SPACING + COMMIT_MARGIN
    frame_start = 2 * strobe + control.FRAME_LEAD
    assert_cycle = (frame_start + 60000) // 2
    clear_cycle = assert_cycle + 400
    entries, index = traffic_before_reset(case, frame_start, assert_cycle)
    case.load_plan(entries)
    case.strobe(strobe)
    for name in ("done", "closed", "active", "armed"):
        k = index[name]
        case.burst(1, k, entries[k], timing=0.1, freq=0.01)
    case.cut_packets.append((assert_cycle, 1, index["active"]))

    # packets wait until 50 cycles before the reset, then both streams wait out the reset
    case.expect(0, assert_cycle - 51, "hold llr")
    case.expect(assert_cycle + 50, clear_cycle + 1, "hold llr")
    case.expect(assert_cycle - 400, clear_cycle + 1, "hold rec")
    case.expect(assert_cycle + 16, clear_cycle, "gain_hold")

    # a write queued behind the one that sets the reset, and a read right after the one clearing it
    case.write(REG_CTRL, CTRL_DATAPATH_RESET | CTRL_AGC_ENABLE, cycle=assert_cycle)
    case.actions.append((assert_cycle, "write", REG_GAIN_MANUAL, 600))
    case.write(REG_CTRL, CTRL_AGC_ENABLE, cycle=clear_cycle)
    case.actions.append((clear_cycle, "expect_read", REG_CTRL, CTRL_AGC_ENABLE))
    case.write(REG_GUARD, case.guard)
    after = [entry(2000, 3, 200, 5, offset_word(0.2e6)), entry(9000, 2, 256, 28, offset_word(-0.3e6))]
    case.load_plan(after)
    second = case.strobe(max(case.cursor + COMMIT_MARGIN, strobe + control.FRAME_LEAD))
    case.burst(2, 0, after[0], timing=-0.2, freq=0.01)
    case.burst(2, 1, after[1], timing=0.3, freq=-0.02)
    case.read(REG_GAIN_MANUAL, 600, cycle=second + 16)
    case.model_results = False
    return case


# TEST BURST GENERATOR
REG_TBG_CTRL = 0x0140
REG_TBG_STATUS = 0x0144
REG_TBG_START_LO = 0x0148
REG_TBG_START_HI = 0x014C
REG_TBG_FORMAT = 0x0150
REG_TBG_OFFSET = 0x0154
REG_TBG_LEVEL = 0x0158
REG_TBG_BITS = 0x0160
REG_TBG_ERRORS = 0x0164
TBG_START = 1 << 0
TBG_REJECTED = 1 << 3
TBG_FIXED = 1 << 31
TBG_SENT = 1 << 2
TBG_CHECKED = 1 << 6
IRQ_TBG_CHECKED = 1 << 5
TBG_PULSE_PEAK = float(waveform.rrc(np.array([0.0]))[0])  # unit-energy pulse at its centre

# The timebase starts at zero as rst_n is released, eight cycles before case cycle 0, so it reads
# 2 c + 16 in case cycle c. The synchronous release may shift it by up to two cycles.
TIMEBASE_AT_CYCLE_0 = 16
TIMEBASE_SLACK_TICKS = 4


def prbs_bits(count):
    """Payload of x^15 + x^14 + 1 from an all-ones state."""
    state = [1] * 15  # b_-15 to b_-1
    bits = []
    for _ in range(count):
        bit = state[-15] ^ state[-14]
        bits.append(bit)
        state.append(bit)
    return np.array(bits)


class TbgCase(CornerCase):
    """Generated bursts are added after the channelizer, so they never reach adc.hex."""

    def finish(self, out_dir):
        original = waveform.synthesize

        def received_only(cycles, bursts, noise_rms, rng):
            return original(cycles, [b for b in bursts if not b.tags.get("generated")], noise_rms, rng)

        waveform.synthesize = received_only
        try:
            return super().finish(out_dir)
        finally:
            waveform.synthesize = original

    def tolerances(self, detected):
        arrival, freq, power, esn0 = super().tolerances(detected)
        slack = max(256 * TIMEBASE_SLACK_TICKS / waveform.symbol_ticks(r.measurement["burst"].rate)
                    for r in detected if r.measurement["burst"].tags.get("generated"))
        return [arrival + math.ceil(slack), freq, power, esn0]

    def generated_burst(self, frame, index, plan_entry, timing, offset, level, start_cycle):
        """The generator's burst for a plan entry in its modulation, started from the host."""
        period = waveform.symbol_ticks(plan_entry.rate)
        arrival = self.frame_start(frame) + plan_entry.tick + timing * period
        start = int(round(arrival)) + TIMEBASE_AT_CYCLE_0
        burst = waveform.Burst(bin=plan_entry.bin, offset=offset, rate=plan_entry.rate, length=plan_entry.length,
                               arrival=int(round(arrival)), amplitude=level * math.sqrt(2) / TBG_PULSE_PEAK,
                               freq_error=(offset - plan_entry.offset) * waveform.F_BIN / 2 ** 32,
                               bits=prbs_bits(control.llr_count(plan_entry)), tags={"generated": True},
                               modulation=plan_entry.modulation)
        self.bursts[(frame, index)] = burst
        fmt = tbg_format(plan_entry)
        self.write(REG_TBG_FORMAT, fmt, cycle=start_cycle)
        self.write(REG_TBG_OFFSET, offset)
        self.write(REG_TBG_LEVEL, level)
        self.write(REG_TBG_START_LO, start & 0xFFFFFFFF)
        self.write(REG_TBG_START_HI, start >> 32)
        self.write(REG_TBG_CTRL, TBG_START)
        assert 2 * self.cursor + TIMEBASE_AT_CYCLE_0 < start - 6 * period - 4000, "generator started too late"
        return burst


def tbg_format(plan_entry, fixed=False):
    return (plan_entry.length | (plan_entry.rate << 16) | (plan_entry.modulation << 20) | (plan_entry.bin << 24)
            | (TBG_FIXED if fixed else 0))


def tbg_status_after(record_ctx):
    return TBG_SENT | TBG_CHECKED | (record_ctx << 8)


def case_tbg_clean(neighbours=False):
    """A generated burst under a plan entry with nothing at the ADC, or beside real traffic."""
    name = "tbg_neighbour" if neighbours else "tbg_clean"
    case = TbgCase(name, seed=4400 + neighbours, guard=256, noise_rms=40.0 if neighbours else 0.0)
    case.write(REG_GUARD, case.guard)
    rate = 0
    generated = entry(6000, rate, 200, 11, offset_word(0.3e6))
    entries = [generated]
    if neighbours:
        entries = [entry(3000, 3, 600, 10, offset_word(0.5e6)), generated,
                   entry(9000, 2, 800, 12, offset_word(-0.6e6)), entry(14000, 0, 160, 3)]
    case.load_plan(entries)
    case.strobe()
    index = entries.index(generated)
    # Beside received bursts the level gives an Es/N0 near 28 dB, like the traffic around it.
    case.generated_burst(1, index, generated, timing=0.25, offset=offset_word(0.3e6 + 0.02 * 2e6),
                         level=40 if neighbours else 300, start_cycle=case.strobes[0] + 16)
    for k, e in enumerate(entries):
        if e is not generated:
            case.burst(1, k, e, esn0=18.0, timing=0.1 * (k - 1), freq=0.01 * (2 - k))

    # Es/N0 of a burst on a silent input is set by the arithmetic alone.
    if not neighbours:
        case.unchecked = {"esn0"}

    # the checker's counts once the generated burst's record has left
    model = control.run(case.actions, case.detector)
    record = next(r for r in model.departures() if r.index == index)
    case.read(REG_TBG_BITS, control.llr_count(generated), cycle=record.departure + 500)
    case.read(REG_TBG_ERRORS, 0)
    case.read(REG_TBG_STATUS, tbg_status_after(record.ctx))
    case.closing_reads[REG_IRQ_STATUS] = IRQ_FRAME | IRQ_TBG_CHECKED
    case.model_results = False
    return case


# CONFIGURATION REFRESH
REG_REFRESH_PERIOD = 0x0100
REG_REFRESH_FIXES = 0x0104
REG_REFRESH_LAST = 0x010C
IRQ_REFRESH = 1 << 4
REFRESH_ENTRIES = 35  # visits of a refresh pass


def case_host_refresh():
    """An operational copy of GUARD upset between apertures in traffic and restored by the refresh.

    The refresh is stopped first, so the wrong value is certain to be read back, then started with
    a period whose first pass must restore the copy before the next entry is walked.
    """
    case = CornerCase("host_refresh", seed=4500, guard=128, noise_rms=60.0)
    case.write(REG_GUARD, case.guard)
    case.write(REG_REFRESH_PERIOD, 0)
    case.write(REG_IRQ_ENABLE, IRQ_REFRESH)
    rate = 3
    entries = [entry(3000, rate, 300, 6, offset_word(0.4e6)), entry(60000, rate, 300, 22, offset_word(-0.3e6)),
               entry(64000, 2, 400, 14)]
    case.load_plan(entries)
    strobe = case.strobe()
    frame_start = case.frame_start(1)
    for k, e in enumerate(entries):
        case.burst(1, k, e, timing=0.1 * (k - 1), freq=0.01 * (1 - k))

    # upset after the first burst's record has left and well before the second entry is walked
    model = control.run(case.actions, case.detector)
    first_departure = model.departures()[0].departure
    upset = first_departure + 200
    period = 1000
    restart = upset + 400
    assert restart + 2 * period < walk_cycle(case, frame_start, entries[1].tick)
    wrong = 0x40
    case.expect(upset, upset, "upset %x" % wrong)
    case.read(REG_GUARD, wrong, cycle=upset + 100)
    case.write(REG_REFRESH_PERIOD, period, cycle=restart)
    restored = restart + period + 2 * REFRESH_ENTRIES + 64
    case.read(REG_GUARD, case.guard, cycle=restored)
    case.read(REG_REFRESH_FIXES, 1)
    case.read(REG_REFRESH_LAST, REG_GUARD)
    # the frame-started bit, set at the frame start and never cleared here, stays in the status
    raise_mask_clear(case, restored + 100, IRQ_REFRESH, True, enabled_bits=IRQ_REFRESH, pending=IRQ_FRAME)
    case.expect(strobe + 200, restart + period - 1, "irq 0")
    case.closing_reads[REG_IRQ_STATUS] = IRQ_FRAME
    case.model_results = False
    return case


CORNER_CASES = {
    "zero_guard": case_zero_guard,
    "hop_strong_16m": lambda: case_hop_strong(3),
    "hop_strong_2m": lambda: case_hop_strong(0),
    "swap_span": case_swap_span,
    "dc_busy": case_dc_busy,
    "drops_backpressure": case_drops_backpressure,
    "drops_dpreset": case_drops_dpreset,
    "drops_pages": case_drops_pages,
    "agc_step_16m": lambda: case_agc_step(3),
    "agc_step_2m": lambda: case_agc_step(0),
    "host_agc": case_host_agc,
    "host_errors": case_host_errors,
    "host_irq": case_host_irq,
    "reset_sys_mid": case_reset_sys_mid,
    "reset_dp_mid": case_reset_dp_mid,
    "host_refresh": case_host_refresh,
    "tbg_clean": case_tbg_clean,
    "tbg_neighbour": lambda: case_tbg_clean(neighbours=True),
}
for rate in range(4):
    CORNER_CASES["min_ebn0_r%d" % rate] = lambda rate=rate: case_min_ebn0(rate)

generate.CASES.update(CORNER_CASES)
generate.GENERATED.extend(CORNER_CASES)
