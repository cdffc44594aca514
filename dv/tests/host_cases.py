import math
import os
import re
import sys

import numpy as np

# Loaded by generate.py after corner_cases, whose tables and case classes it uses.
generate = sys.modules.get("generate") or sys.modules["__main__"]
corner_cases = sys.modules["corner_cases"]
control = generate.control
waveform = generate.waveform
entry = generate.entry
offset_word = generate.offset_word
AXI_SPACING = generate.AXI_SPACING

REG_GUARD = generate.REG_GUARD
REG_TIME_LO = generate.REG_TIME_LO
REG_TIME_HI = generate.REG_TIME_HI
REG_STROBE_TIME_LO = 0x0028
REG_STROBE_TIME_HI = 0x002C
REG_TBG_PATTERN = 0x015C
REG_TBG_FLIP = 0x0168
TICK_MOD = 1 << 48


def popcount(value):
    return bin(value).count("1")


# HOST TIME READ BACK
class HostTimeCase(corner_cases.CornerCase):
    """Reads of host time that the testbench checks against its own count of cycles."""

    def time_read(self, addr, cycle=None, behind=False):
        """behind: queued in the given cycle, straight behind the action before it."""
        cycle = cycle if behind else max(self.cursor, cycle or 0)
        self.extra_actions.append((cycle, "%d expect_time %x" % (cycle, addr)))
        self.cursor = cycle + AXI_SPACING
        return cycle

    def set_time(self, value):
        """Host time set to value; the first read is queued behind the TIME_HI write."""
        self.write(REG_TIME_LO, value & 0xFFFFFFFF)
        cycle = self.write(REG_TIME_HI, value >> 32)
        # A read back by tick minus offset lands near twice the timebase minus the value, so a
        # value close to the timebase of its write would not tell the two apart.
        timebase = 2 * cycle + corner_cases.TIMEBASE_AT_CYCLE_0
        apart = (2 * timebase - 2 * value) % TICK_MOD
        assert 1024 < apart < TICK_MOD - 1024, "time value too close to the timebase"
        self.time_read(REG_TIME_LO, cycle + 1, behind=True)
        self.time_read(REG_TIME_HI)
        return cycle


def case_host_time_read():
    """Host time set and read back: plain, behind the timebase, across bits 31 and 32 and across the wrap."""
    case = HostTimeCase("host_time_read", seed=4700, guard=256)
    case.write(REG_GUARD, case.guard)
    values = [0x0123456789AB,
              0x000000000100,  # behind the timebase, so the offset is negative
              0x0042FFFFFFFE,  # carries into TIME_HI before the first read
              0x00077FFFFFFE,  # sets bit 31 before the first read
              0xFFFFFFFFFFFE]  # wraps to zero before the first read
    for value in values:
        cycle = case.set_time(value)
        # later reads of the same setting, after host time has run on
        case.time_read(REG_TIME_LO, cycle + 700)
        case.time_read(REG_TIME_HI)

    # a strobe and a burst after the last setting; the strobe's host time is exact
    burst_entry = entry(4000, 3, 256, 7, offset_word(0.3e6))
    case.load_plan([burst_entry])
    strobe = case.strobe()
    case.burst(1, 0, burst_entry, timing=0.15, freq=0.01)
    case.time_read(REG_STROBE_TIME_LO, strobe + 16)
    case.time_read(REG_STROBE_TIME_HI)

    # set again while the burst is in its aperture, and read on both sides of TIME_LO's wrap
    open_cycle = (case.frame_start(1) + burst_entry.tick - case.guard) // 2
    case.cursor = max(case.cursor, open_cycle + 200)
    cycle = case.set_time(0x5555FFFFFF00)
    case.time_read(REG_TIME_LO, cycle + 200)
    case.time_read(REG_TIME_HI)
    case.model_results = False
    return case


# TEST BURST GENERATOR ERRORS
def flipped_count(payload_bits, flip):
    """Bit errors that TBG_FLIP puts into a payload, by the specification's formula."""
    whole, part = divmod(payload_bits, 32)
    return whole * popcount(flip) + popcount(flip & ((1 << part) - 1))


class TbgFlipCase(corner_cases.TbgCase):
    """Generated bursts with a fixed pattern or the PRBS, and payload bits inverted by TBG_FLIP."""

    def flipped_burst(self, frame, index, plan_entry, timing, offset, level, pattern, flip):
        """Burst as sent, with payload d_n = b_n XOR f_n; returns the checker's bits and errors."""
        count = control.llr_count(plan_entry)
        n = np.arange(count)
        if pattern is None:
            payload = corner_cases.prbs_bits(count)
        else:
            payload = (pattern >> (n % 32)) & 1
        sent = payload ^ ((flip >> (n % 32)) & 1)
        errors = flipped_count(count, flip)
        assert int(np.sum(sent != payload)) == errors, "formula and direct count disagree"
        period = waveform.symbol_ticks(plan_entry.rate)
        arrival = self.frame_start(frame) + plan_entry.tick + timing * period
        burst = waveform.Burst(bin=plan_entry.bin, offset=offset, rate=plan_entry.rate, length=plan_entry.length,
                               arrival=int(round(arrival)),
                               amplitude=level * math.sqrt(2) / corner_cases.TBG_PULSE_PEAK,
                               freq_error=(offset - plan_entry.offset) * waveform.F_BIN / 2 ** 32,
                               bits=sent, tags={"generated": True}, modulation=plan_entry.modulation)
        self.bursts[(frame, index)] = burst
        return burst, count, errors

    def start(self, burst, plan_entry, pattern, flip, start_cycle, level):
        start = burst.arrival + corner_cases.TIMEBASE_AT_CYCLE_0
        fmt = corner_cases.tbg_format(plan_entry, fixed=pattern is not None)
        self.write(REG_TBG_FLIP, flip, cycle=start_cycle)
        self.write(REG_TBG_PATTERN, pattern or 0)
        self.write(corner_cases.REG_TBG_FORMAT, fmt)
        self.write(corner_cases.REG_TBG_OFFSET, burst.offset)
        self.write(corner_cases.REG_TBG_LEVEL, level)
        self.write(corner_cases.REG_TBG_START_LO, start & 0xFFFFFFFF)
        self.write(corner_cases.REG_TBG_START_HI, start >> 32)
        self.write(corner_cases.REG_TBG_CTRL, corner_cases.TBG_START)
        period = waveform.symbol_ticks(plan_entry.rate)
        assert 2 * self.cursor + corner_cases.TIMEBASE_AT_CYCLE_0 < start - 6 * period - 4000, \
            "generator started too late"

    def run_flipped(self, plan, settings=None):
        """Plans, sends and checks the bursts of plan, rows of (fixed pattern or None for the PRBS, length,
        TBG_FLIP, rate, modulation); returns the departures and the first cycle after the last reads.
        settings gives each row's (planned offset in Hz, timing in symbols, carrier error in symbol
        rates, TBG_LEVEL); by default the offsets step by 0.25 MHz, the timing by 0.1 symbol, the error
        is 1% and the level is the case's."""
        if settings is None:
            settings = [(0.25e6 * (k - 2), 0.1 * (k % 3) - 0.1, 0.01, self.level) for k in range(len(plan))]
        entries = []
        tick = 6000
        for k, (_, length, _, rate, modulation) in enumerate(plan):
            entries.append(entry(tick, rate, length, (3 + 5 * k) % 32, offset_word(settings[k][0]),
                                 modulation=modulation))
            tick += control.burst_ticks_ceil(length, rate) + 2 * self.guard + 2 * control.REPORT_LATENCY + 9000
        self.load_plan(entries)
        strobe = self.strobe()

        flipped = []
        for k, (fixed, _, flip, rate, _) in enumerate(plan):
            e = entries[k]
            _, timing, error, level = settings[k]
            offset = e.offset + offset_word(error * waveform.symbol_rate(rate))
            flipped.append(self.flipped_burst(1, k, e, timing=timing, offset=offset, level=level,
                                              pattern=fixed, flip=flip))
        departures = {r.index: r for r in control.run(self.actions, self.detector).departures()}

        # Each burst starts once the one before has been checked and its counts read.
        start_cycle = strobe + 16
        for k, (fixed, _, flip, _, _) in enumerate(plan):
            burst, bits, errors = flipped[k]
            assert bits == waveform.bits_per_symbol(entries[k].modulation) * (entries[k].length - control.PREAMBLE_LEN)
            self.start(burst, entries[k], fixed, flip, start_cycle, settings[k][3])
            record = departures[k]
            assert record.status == control.DETECTED
            self.read(corner_cases.REG_TBG_BITS, bits, cycle=record.departure + 500)
            self.read(corner_cases.REG_TBG_ERRORS, errors)
            self.read(corner_cases.REG_TBG_STATUS, corner_cases.tbg_status_after(record.ctx))
            start_cycle = self.cursor + AXI_SPACING
        return departures, start_cycle


def case_tbg_errors():
    """Generated bursts with known bit errors, from one bit to many, on whole and partial payload words."""
    case = TbgFlipCase("tbg_errors", seed=4600, guard=256, noise_rms=0.0)
    case.level = 300
    case.write(REG_GUARD, case.guard)
    pattern = 0xA5C30F96
    # (fixed pattern or None for the PRBS, length, TBG_FLIP, rate, modulation); QPSK payloads of 128,
    # 272 and 146 bits, every rate at least once
    plan = [(None, 128, 0x00000001, 3, 0), (None, 200, 0x81000410, 2, 0), (None, 137, 0xFFFF0003, 1, 0),
            (pattern, 128, 0x00008000, 0, 0), (pattern, 200, 0x070000E0, 3, 0), (pattern, 137, 0x80020001, 1, 0)]
    case.run_flipped(plan)
    case.closing_reads[corner_cases.REG_IRQ_STATUS] = generate.IRQ_FRAME | corner_cases.IRQ_TBG_CHECKED

    # Es/N0 of a burst on a silent input is set by the arithmetic alone.
    case.unchecked = {"esn0"}
    case.model_results = False
    return case


# TEST BURST GENERATOR MODULATIONS
def case_tbg_modulations():
    """Generated 8PSK and 16QAM bursts with known bit errors, and a START refused for modulation code 3.

    Payloads of 219, 544, 408, 292, 256 and 192 bits end inside a payload word and on a word boundary.
    """
    case = TbgFlipCase("tbg_modulations", seed=4900, guard=256, noise_rms=0.0)
    case.level = 300
    case.write(REG_GUARD, case.guard)
    pattern = 0x5AC3F069
    # (fixed pattern or None for the PRBS, length, TBG_FLIP, rate, modulation)
    plan = [(None, 137, 0x00000001, 3, 1), (pattern, 200, 0x81000410, 2, 2), (None, 200, 0xFFFF0003, 1, 1),
            (pattern, 137, 0x80020001, 0, 2), (None, 128, 0x00008000, 3, 2), (pattern, 128, 0x070000E0, 1, 1)]
    departures, start_cycle = case.run_flipped(plan)

    # A refused START clears the counts and the status bits 2 to 7, sets REJECTED and arms nothing.
    last_ctx = departures[len(plan) - 1].ctx
    refused = entry(0, 3, 200, 9, modulation=control.MOD_RESERVED)
    case.write(corner_cases.REG_TBG_FORMAT, corner_cases.tbg_format(refused), cycle=start_cycle)
    case.write(corner_cases.REG_TBG_START_LO, 2 * case.cursor + 200000)
    case.write(corner_cases.REG_TBG_START_HI, 0)
    case.write(corner_cases.REG_TBG_CTRL, corner_cases.TBG_START)
    case.read(corner_cases.REG_TBG_STATUS, corner_cases.TBG_REJECTED | (last_ctx << 8))
    case.read(corner_cases.REG_TBG_BITS, 0)
    case.read(corner_cases.REG_TBG_ERRORS, 0)
    case.read(corner_cases.REG_TBG_STATUS, corner_cases.TBG_REJECTED | (last_ctx << 8), cycle=case.cursor + 2000)
    case.closing_reads[corner_cases.REG_IRQ_STATUS] = generate.IRQ_FRAME | corner_cases.IRQ_TBG_CHECKED

    # Es/N0 of a burst on a silent input is set by the arithmetic alone.
    case.unchecked = {"esn0"}
    case.model_results = False
    return case


# MATCHED FILTERS PAST THEIR OUTPUT RANGE
# A generated QPSK symbol of TBG_LEVEL L reaches 0.95 L per rail (L / TBG_PULSE_PEAK) at the on-time
# output of a unity-gain matched filter in the symbol's own phase, so from about L = 34,560 the on-time
# outputs of select's filter (16-bit samples) and of the loops' filter (16 bits and two fraction bits)
# pass their range. Select filters at the planned carrier, where the carrier error turns the symbols
# and a rail can carry sqrt(2) times that, and between symbols a rail of the raised-cosine response
# reaches up to 2.08 times its on-time value (the sum of its magnitudes half a symbol off). With the
# generator's pulse on its grid and select's taps, below about L = 11,700 no output of either filter
# can pass the range, whatever the data and the phase.
FULL_SCALE_INSIDE = 11700


def case_tbg_full_scale(measures=False):
    """Generated QPSK bursts at every rate whose matched filter outputs pass their range.

    At every rate one burst of level 65,535 and one of 45,000 or 34,000 take the outputs of select's
    filter and the loops' past their range, and one of 10,000 stays inside it, at carriers up to 10% of
    the symbol rate off the plan and up to half a symbol off time. Every burst must be detected, with
    every LLR sign right in its packet and TBG_ERRORS zero. Arrival, frequency and power are checked on
    the bursts inside the range only, because the specification gives no figure for a burst past it.
    With measures set they are checked on every burst, at the tolerances of a burst inside the range.
    """
    case = TbgFlipCase("tbg_full_scale_measures" if measures else "tbg_full_scale", seed=5000, guard=256,
                       noise_rms=0.0)
    case.write(REG_GUARD, case.guard)
    # (fixed pattern or None for the PRBS, length, TBG_FLIP, rate, modulation) and (planned offset,
    # timing, carrier error, TBG_LEVEL); the planned offsets keep a 16 Msym/s carrier 10% off inside its bin
    plan = [(None, 128, 0, 3, 0), (None, 200, 0, 3, 0), (None, 300, 0, 3, 0),
            (None, 160, 0, 2, 0), (None, 256, 0, 2, 0), (None, 140, 0, 2, 0),
            (None, 137, 0, 1, 0), (None, 200, 0, 1, 0), (None, 150, 0, 1, 0),
            (None, 128, 0, 0, 0), (None, 180, 0, 0, 0), (None, 130, 0, 0, 0)]
    settings = [(0.0, 0.5, 0.10, 65535), (0.2e6, -0.5, -0.10, 45000), (-0.2e6, 0.2, 0.05, 10000),
                (0.5e6, -0.3, -0.10, 65535), (-0.4e6, 0.4, 0.10, 34000), (0.3e6, -0.5, 0.10, 10000),
                (1.0e6, 0.5, -0.10, 65535), (-1.5e6, -0.4, 0.08, 45000), (0.7e6, 0.1, -0.10, 10000),
                (2.0e6, -0.5, 0.10, 65535), (-2.5e6, 0.3, -0.10, 34000), (1.5e6, 0.5, -0.06, 10000)]
    case.run_flipped(plan, settings)
    for k, (_, _, _, level) in enumerate(settings):
        if level > FULL_SCALE_INSIDE and not measures:
            case.unchecked_bursts[(1, k)] = {"arrival", "freq_error", "power"}
    case.closing_reads[corner_cases.REG_IRQ_STATUS] = generate.IRQ_FRAME | corner_cases.IRQ_TBG_CHECKED

    # Es/N0 of a burst on a silent input is set by the arithmetic alone.
    case.unchecked = {"esn0"}
    case.model_results = False
    return case


# LOOP GAINS TABLE
REG_LOOP_GAINS = 0x0180
LOOP_GAIN_ROWS = 18
LOOP_GAIN_FIELDS = 0x1F1F1F1F
REMOVED_LOOP_REGISTERS = [0x00A0, 0x00A4, 0x00A8, 0x00AC]  # the stage registers of the first release


def loop_gains_row(modulation, length):
    return 6 * modulation + length.bit_length() - 1 - 7


def loop_gains_reset():
    """Reset rows of LOOP_GAINS from the table of the interface specification, row r at index r."""
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "doc", "interface.rst")
    with open(path) as f:
        text = f.read()
    table = text[text.index("- QPSK (rows 0 to 5)"):]
    rows = re.findall(r"\* - (\d+) \(.*?\)\n\s+- (0x[0-9A-Fa-f]+)\n\s+- (0x[0-9A-Fa-f]+)\n\s+- (0x[0-9A-Fa-f]+)",
                      table)
    assert [int(row[0]) for row in rows[:6]] == list(range(7, 13)), "LOOP_GAINS reset table unreadable"
    return [int(rows[c][1 + modulation], 16) for modulation in range(3) for c in range(6)]


def case_host_loop_gains():
    """LOOP_GAINS rows read back and taken at arming.

    Every row reads its reset value, then a pattern with its reserved bits set, and the stage
    registers of the first release are gone. The row of a 16QAM burst in flight is then written
    with every shift zero, gains far past stable, which must not touch that burst, and restored
    before a second burst of the same row is armed.
    """
    case = corner_cases.CornerCase("host_loop_gains", seed=4800, guard=256)
    case.write(REG_GUARD, case.guard)
    reset = loop_gains_reset()
    for row in range(LOOP_GAIN_ROWS):
        case.read(REG_LOOP_GAINS + 4 * row, reset[row])
    patterns = [(0x01030507 * (row + 1)) ^ 0xE0E0E0E0 for row in range(LOOP_GAIN_ROWS)]
    for row, value in enumerate(patterns):
        case.write(REG_LOOP_GAINS + 4 * row, value)
    for row, value in enumerate(patterns):
        case.read(REG_LOOP_GAINS + 4 * row, value & LOOP_GAIN_FIELDS)
    for addr in REMOVED_LOOP_REGISTERS + [REG_LOOP_GAINS - 4, REG_LOOP_GAINS + 4 * LOOP_GAIN_ROWS]:
        case.response_write(addr, 0x0A0A0A0A, "slverr")
        case.response_read(addr, 0, "slverr")
    for row in range(LOOP_GAIN_ROWS):
        case.write(REG_LOOP_GAINS + 4 * row, reset[row])

    rate = 3
    period = waveform.symbol_ticks(rate)
    first = entry(3000, rate, 512, 11, offset_word(0.3e6), modulation=2)
    other = entry(5000, 2, 400, 23, offset_word(-0.4e6), modulation=1)
    second = entry(40000, rate, 512, 11, offset_word(0.3e6), modulation=2)
    entries = [first, other, second]
    case.load_plan(entries)
    case.strobe()
    case.burst(1, 0, first, esn0=23.0, timing=0.2, freq=0.03)
    case.burst(1, 1, other, esn0=20.0, timing=-0.1, freq=-0.02)
    case.burst(1, 2, second, esn0=23.0, timing=-0.2, freq=-0.03)
    row = loop_gains_row(2, first.length)
    assert row == loop_gains_row(2, second.length) != loop_gains_row(1, other.length)

    # in stage 0 of the first burst, and restored before the second is armed
    records = {r.index: r for r in control.run(case.actions, case.detector).records}
    data_start = (case.frame_start(1) + first.tick + (control.PREAMBLE_LEN + 40) * period) // 2
    assert records[0].take_cycle < data_start
    case.write(REG_LOOP_GAINS + 4 * row, 0, cycle=int(data_start))
    case.read(REG_LOOP_GAINS + 4 * row, 0)
    first_end = case.bursts[(1, 0)].end_tick() // 2
    case.write(REG_LOOP_GAINS + 4 * row, reset[row], cycle=int(first_end) + 100)
    second_take = {r.index: r for r in control.run(case.actions, case.detector).records}[2].take_cycle
    assert case.cursor < second_take - 100, "LOOP_GAINS restored after the second burst is armed"
    case.model_results = False
    return case


HOST_CASES = {
    "host_time_read": case_host_time_read,
    "tbg_errors": case_tbg_errors,
    "tbg_modulations": case_tbg_modulations,
    "tbg_full_scale": case_tbg_full_scale,
    "tbg_full_scale_measures": lambda: case_tbg_full_scale(measures=True),
    "host_loop_gains": case_host_loop_gains,
}
generate.CASES.update(HOST_CASES)
generate.GENERATED.extend(HOST_CASES)
