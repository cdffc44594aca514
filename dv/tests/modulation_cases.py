import sys

# Loaded by generate.py after corner_cases, whose case classes and tables it uses.
generate = sys.modules.get("generate") or sys.modules["__main__"]
corner_cases = sys.modules["corner_cases"]
control = generate.control
waveform = generate.waveform
entry = generate.entry
offset_word = generate.offset_word
AXI_SPACING = generate.AXI_SPACING
COMMIT_MARGIN = generate.COMMIT_MARGIN

QPSK, PSK8, QAM16 = range(3)

# Es/N0 in dB at which a burst's hard decisions are expected free of errors: the symbol error rate
# there is under 1e-7 for each modulation, well below one error in the longest case.
HARD_ESN0 = {QPSK: 15.0, PSK8: 20.0, QAM16: 23.0}


def hard_burst(case, frame, index, e, timing, freq):
    return case.burst(frame, index, e, esn0=HARD_ESN0[e.modulation], timing=timing, freq=freq)


def statuses(case):
    return {(r.frame, r.index): r for r in control.run(case.actions, case.detector).records}


# RATES AND OFFSETS
def case_mod_rates(modulation):
    """Every rate in one modulation at plus and minus 10% of the symbol rate off the planned carrier.

    Eight bursts on eight bins overlap in time, each rate once above and once below its carrier,
    with timing up to 0.3 symbol either way.
    """
    name = "mod_rates_%s" % waveform.MODULATION_NAMES[modulation].lower()
    case = generate.Case(name, seed=5000 + modulation, guard=256, noise_rms=100.0)
    case.write(generate.REG_GUARD, case.guard)
    lengths = {0: 128, 1: 192, 2: 320, 3: 640}
    entries, errors = [], []
    for k, (rate, sign) in enumerate((rate, sign) for rate in (3, 2, 1, 0) for sign in (1, -1)):
        planned = 0.0 if rate == 3 else -sign * 0.8e6 * (4 - rate)
        entries.append(entry(2000 + 400 * k, rate, lengths[rate], 2 + 4 * k, offset_word(planned),
                             modulation=modulation))
        errors.append((0.3 * sign * (1 if k % 4 < 2 else -0.5), 0.1 * sign))
    case.load_plan(entries)
    case.strobe()
    for k, e in enumerate(entries):
        hard_burst(case, 1, k, e, timing=errors[k][0], freq=errors[k][1])
    case.packet_order = "free"
    case.model_results = False
    return case


# MIXED MODULATIONS
def case_mod_pipe_mixed():
    """Eight 16 Msym/s bursts of all three modulations on contexts 0 to 7, which share one loops pipe."""
    case = generate.Case("mod_pipe_mixed", seed=5100, guard=64, noise_rms=60.0)
    case.write(generate.REG_GUARD, case.guard)
    rate = 3
    modulations = [QAM16, PSK8, QPSK, QAM16, PSK8, QAM16, QPSK, PSK8]
    entries = [entry(3000, rate, 512, 4 * k + 1, modulation=m) for k, m in enumerate(modulations)]
    case.load_plan(entries)
    case.strobe()
    for k, e in enumerate(entries):
        hard_burst(case, 1, k, e, timing=0.2 - 0.05 * k, freq=0.025 * (k - 3.5))
    contexts = [statuses(case)[(1, k)].ctx for k in range(len(entries))]
    assert sorted(contexts) == list(range(8)), "mod_pipe_mixed: contexts %s" % contexts
    case.packet_order = "free"
    case.model_results = False
    return case


def case_mod_back_to_back():
    """Six bursts back to back on one carrier with a zero guard, the modulation changing every burst."""
    case = corner_cases.CornerCase("mod_back_to_back", seed=5200, guard=0, noise_rms=60.0)
    case.write(generate.REG_GUARD, case.guard)
    rate = 3
    period = waveform.symbol_ticks(rate)
    layout = [(PSK8, 300), (QAM16, 240), (QPSK, 360), (QAM16, 200), (PSK8, 280), (QAM16, 128)]
    entries = []
    tick = 3000
    for modulation, length in layout:
        entries.append(entry(tick, rate, length, 9, offset_word(0.6e6), modulation=modulation))
        tick += int(round(length * period))
    case.load_plan(entries)
    case.strobe()

    # A zero guard leaves only the tick itself, so every burst arrives on it.
    for k, e in enumerate(entries):
        hard_burst(case, 1, k, e, timing=0.0, freq=0.01 * ((k % 3) - 1))
    assert all(r.status == control.DETECTED for r in statuses(case).values()), "mod_back_to_back: statuses"
    case.model_results = False
    return case


# LONGEST BURST
def case_mod_16qam_long():
    """16QAM, 8PSK and QPSK bursts of 4,096 symbols at 16 Msym/s, side by side."""
    case = generate.Case("mod_16qam_long", seed=5300, guard=128, noise_rms=60.0)
    case.write(generate.REG_GUARD, case.guard)
    rate = 3
    entries = [entry(3000, rate, control.LEN_MAX, 13, offset_word(0.4e6), modulation=QAM16),
               entry(3600, rate, control.LEN_MAX, 24, offset_word(-0.3e6), modulation=PSK8),
               entry(4200, rate, control.LEN_MAX, 2, offset_word(0.1e6), modulation=QPSK)]
    case.load_plan(entries)
    case.strobe()
    hard_burst(case, 1, 0, entries[0], timing=0.2, freq=0.06)
    hard_burst(case, 1, 1, entries[1], timing=-0.15, freq=-0.08)
    hard_burst(case, 1, 2, entries[2], timing=0.05, freq=0.04)
    case.model_results = False
    return case


# GAIN ROWS OF LONG BURSTS
def case_mod_gain_rows():
    """Bursts in length classes 10 and 11 of every modulation, side by side at 16 Msym/s.

    Some lengths sit on the edges of the classes (1,024, 2,047 and 2,048), where floor(log2(length))
    changes.
    """
    case = generate.Case("mod_gain_rows", seed=5600, guard=128, noise_rms=60.0)
    case.write(generate.REG_GUARD, case.guard)
    rate = 3
    layout = [(PSK8, 1024, 5), (QAM16, 2047, 10), (PSK8, 2048, 15), (QAM16, 2100, 20), (QPSK, 2200, 25),
              (QPSK, 1500, 30)]
    entries = [entry(3000 + 300 * k, rate, length, bin, offset_word(0.2e6 * (k - 2)), modulation=modulation)
               for k, (modulation, length, bin) in enumerate(layout)]
    assert sorted({(e.modulation, e.length.bit_length() - 1) for e in entries}) == \
        [(QPSK, 10), (QPSK, 11), (PSK8, 10), (PSK8, 11), (QAM16, 10), (QAM16, 11)], "mod_gain_rows: rows"
    case.load_plan(entries)
    case.strobe()
    for k, e in enumerate(entries):
        hard_burst(case, 1, k, e, timing=0.15 * (k - 2), freq=0.02 * (2 - k))
    assert all(r.status == control.DETECTED for r in statuses(case).values()), "mod_gain_rows: statuses"
    case.packet_order = "free"
    case.model_results = False
    return case


# SOFT-BIT BUFFER
BUFFER_LENGTH = 321  # 257 data symbols, 1,028 LLRs, two pages
BUFFER_SHORT = 129  # 65 data symbols, 260 LLRs, one page


def case_buffer_16qam():
    """16QAM reservations fill the soft-bit buffer behind a held sink, and the failures drop whole.

    16 rounds of 32 back-to-back 16 Msym/s bursts reserve two pages each, except one burst of one
    page in the first round, which leaves a page free. In the 17th round the reservation of every
    two-page burst fails, while a one-page burst between them takes the last page and a later one
    fails. Once the sink is released and the packets have left, a further round is complete.
    """
    case = corner_cases.CornerCase("buffer_16qam", seed=5400, guard=64, noise_rms=40.0)
    case.rec_sink = "always"
    case.write(generate.REG_GUARD, case.guard)
    rate = 3
    duration = int(round(BUFFER_LENGTH * waveform.symbol_ticks(rate)))
    assert BUFFER_LENGTH >= generate.capacity_length(case.guard), "buffer_16qam: past the capacity rule"
    filled = [entry(case.guard + 64 * bin + r * duration, rate, BUFFER_LENGTH, bin, modulation=QAM16)
              for r in range(17) for bin in range(32)]
    filled[5].length = BUFFER_SHORT
    filled[16 * 32 + 16].length = BUFFER_SHORT
    filled[16 * 32 + 18].length = BUFFER_SHORT
    assert [control.pages_of(e) for e in (filled[0], filled[5])] == [2, 1]
    strobe = case.cursor + (4 * (len(filled) + 8) + 1) * AXI_SPACING + COMMIT_MARGIN
    frame_start = 2 * strobe + control.FRAME_LEAD

    # release after the last failed reservation, and arm again once every queued beat can have left
    release = corner_cases.arm_cycle(case, frame_start, filled[-1]) + 200
    queued_beats = sum(control.beats_of(e) for e in filled)
    resume = release + queued_beats + 4000
    resume_tick = 2 * resume + control.arm_lead(rate) + case.guard - frame_start
    later = [entry(resume_tick + 64 * k, rate, 200, 4 * k + 2, modulation=QAM16) for k in range(8)]
    entries = filled + later
    case.load_plan(entries)
    case.strobe(strobe)
    # A carrier keeps its timing from burst to burst, because a neighbour off by a fraction of a
    # symbol across the seam puts intersymbol interference on the last 16QAM symbols.
    for index, e in enumerate(entries):
        case.burst(1, index, e, esn0=HARD_ESN0[QAM16], timing=0.1 * ((e.bin % 5) - 2),
                   freq=0.004 * ((index % 7) - 3))
    case.hold_release = release
    case.drop_after = (release, corner_cases.arm_cycle(case, frame_start, later[0]))
    case.read(generate.REG_OUT_FREE_PAGES, 0, cycle=release - 100)
    case.model_results = False

    # the dropped set, from the control model's reservations behind the held sink
    model = control.run(case.actions, case.detector)
    model.hold_reservations(*case.drop_after)
    dropped = sorted(r.index for r in model.records if r.dropped)
    short_late = [16 * 32 + 16, 16 * 32 + 18]
    assert short_late[0] not in dropped and short_late[1] in dropped, "buffer_16qam: one-page bursts %s" % dropped
    assert len(dropped) == 31 and min(dropped) == 16 * 32, "buffer_16qam: dropped %s" % dropped
    return case


# INVALID CODE
def case_mod_invalid():
    """Modulation code 3 is invalid, with a burst on air under it, beside armed 8PSK and 16QAM entries.

    Entries 1 and 2 plan the same burst, the first with code 3 and the second as 16QAM, so the
    invalid entry takes no context and the valid one is armed on it. Entry 4 has code 3 and a
    burst of its own, which yields no packet, and entry 5 has code 3 with an illegal length.
    """
    case = generate.Case("mod_invalid", seed=5500, guard=256, noise_rms=100.0)
    case.write(generate.REG_GUARD, case.guard)
    rate = 2
    entries = [
        entry(3000, rate, 256, 3, offset_word(0.5e6), modulation=PSK8),
        entry(4000, rate, 256, 12, offset_word(-0.5e6), modulation=control.MOD_RESERVED),
        entry(4000, rate, 256, 12, offset_word(-0.5e6), modulation=QAM16),
        entry(5000, 1, 200, 20, modulation=PSK8),
        entry(6000, rate, 300, 27, offset_word(1.0e6), modulation=control.MOD_RESERVED),
        entry(6000, rate, 100, 28, modulation=control.MOD_RESERVED),
        entry(30000, rate, 256, 3, offset_word(0.5e6), modulation=QAM16),
    ]
    case.load_plan(entries)
    case.strobe()
    for index in (0, 2, 3, 6):
        hard_burst(case, 1, index, entries[index], timing=0.1 * (index - 3), freq=0.02 * (3 - index))

    # kept under an index the plan does not have, so no record expects it
    stray = case.burst(1, 104, entries[4], esn0=HARD_ESN0[QAM16], timing=0.1, freq=0.01, modulation=QAM16)
    assert stray.modulation == QAM16
    records = statuses(case)
    got = [records[(1, k)].status for k in range(len(entries))]
    expected = [control.DETECTED, control.INVALID, control.DETECTED, control.DETECTED, control.INVALID,
                control.INVALID, control.DETECTED]
    assert got == expected, "mod_invalid: statuses %s" % got
    case.packet_order = "free"
    case.model_results = False
    return case


MODULATION_CASES = {
    "mod_rates_qpsk": lambda: case_mod_rates(QPSK),
    "mod_rates_8psk": lambda: case_mod_rates(PSK8),
    "mod_rates_16qam": lambda: case_mod_rates(QAM16),
    "mod_pipe_mixed": case_mod_pipe_mixed,
    "mod_back_to_back": case_mod_back_to_back,
    "mod_16qam_long": case_mod_16qam_long,
    "mod_gain_rows": case_mod_gain_rows,
    "buffer_16qam": case_buffer_16qam,
    "mod_invalid": case_mod_invalid,
}
generate.CASES.update(MODULATION_CASES)
generate.GENERATED.extend(MODULATION_CASES)
