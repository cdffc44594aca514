#!/usr/bin/env python3

import argparse
import dataclasses
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import bounds  # noqa: E402
import control  # noqa: E402
import receiver  # noqa: E402
import waveform  # noqa: E402
from control import Entry  # noqa: E402
from waveform import Burst  # noqa: E402

# HOST ADDRESSES
REG_ID = 0x0000
REG_CTRL = 0x0004
REG_IRQ_STATUS = 0x0010
REG_STATUS = 0x0008
REG_FRAME = 0x0018
REG_TIME_LO = 0x0020
REG_TIME_HI = 0x0024
REG_GUARD = 0x0030
REG_PLAN_COMMIT = 0x0034
REG_SOB_SEARCH = 0x008C
REG_REC_SENT = 0x00C0
REG_OUT_PACKETS = 0x00C8
REG_OUT_DROPPED = 0x00CC
REG_OUT_FREE_PAGES = 0x00D0
REG_CTX_BUSY_LO = 0x00E0
REG_CTX_BUSY_HI = 0x00E4
ID_VALUE = 0x4A480001
IRQ_EARLY = 1 << 1
IRQ_DROPPED = 1 << 2
IRQ_FRAME = 1 << 3
TBG_SENDING = 1 << 1
TBG_CHECKING = 1 << 5
TBG_NO_CONTEXT = 1 << 7

AXI_SPACING = 8  # nominal cycles between queued host actions
COMMIT_MARGIN = 512  # cycles between the last host write and the strobe that uses it
TAIL_CYCLES = 256

# TOLERANCE POLICY
SIGMAS = 4.0
ARRIVAL_ALLOWANCE = 1 / 32  # symbols
FREQ_ALLOWANCE = 2e-4  # cycles per symbol
POWER_ALLOWANCE = 0.5  # dB
ESN0_ALLOWANCE = 0.5  # dB

# Where a case expects the model's reading, the block may stray from the model's mean by its
# accuracy ratio times the model's own spread, at the same number of sigmas, plus the allowances.
SPREAD_DRAWS = 48
SPREAD_MISSES = 0.1  # share of draws the model may miss before a case is refused
ACCURACY_RATIO = 1.25
HISTORY_OUTPUTS = 200  # matched-filter outputs of edge_history_2m written for the judge
RECORD_FIELDS = ("arrival", "freq_error", "power", "esn0")

# Cycles per soft-bit beat that the no-drop check allows the reader for each sink, well above the
# sink's own mean, because a stream read may also wait for a buffer write.
SINK_CYCLES_PER_BEAT = {"always": 2, "random": 4, "stalls": 24}


class Case:
    def __init__(self, name, seed, guard=512, noise_rms=150.0, sink="always"):
        self.name = name
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.guard = guard
        self.noise_rms = noise_rms
        self.sink = sink
        self.rec_sink = None
        self.actions = []
        self.cursor = 16
        self.strobes = []
        self.bursts = {}
        self.llr_check = "hard"
        self.packet_order = "end"
        self.unchecked = set()  # record measurements written as x
        self.unchecked_bursts = {}  # the same for one burst alone, by frame and index
        self.packet_drain = False
        self.drain_cycles_per_beat = 1
        self.model_results = True  # signal model estimates in model.txt
        self.status_check = "exact"
        self.bounds_file = False
        self.cut_packets = []  # (cycle, frame, index) of bursts cut by the datapath reset
        self.phases = []  # host actions and bursts before each hardware reset
        self.model_settings = None  # receiver settings of the signal model, defaults if None
        self.symbol_files = False  # transmitted data symbols and the model's symbol errors
        self.model_decisions = False  # the model's hard decisions on every expected packet
        self.expected_fields = {}  # record measurements taken from the model, by frame and index
        self.spread_bursts = []  # (frame, index, entry) whose fields are expected at the model's mean
        self.tolerance_override = None

    # HOST ACTIONS
    def write(self, addr, data, cycle=None):
        cycle = max(self.cursor, cycle or 0)
        self.actions.append((cycle, "write", addr, data & 0xFFFFFFFF))
        self.cursor = cycle + AXI_SPACING
        return cycle

    def read(self, addr, data, cycle=None):
        cycle = max(self.cursor, cycle or 0)
        self.actions.append((cycle, "expect_read", addr, data & 0xFFFFFFFF))
        self.cursor = cycle + AXI_SPACING
        return cycle

    def load_plan(self, entries, cycle=None):
        if cycle is not None:
            self.cursor = max(self.cursor, cycle)
        for index, entry in enumerate(entries):
            for word, value in enumerate(entry.words()):
                self.write(control.PLAN_WINDOW + 16 * index + 4 * word, value)
        self.write(REG_PLAN_COMMIT, len(entries))

    def strobe(self, cycle=None, early=False):
        if cycle is None:
            cycle = self.cursor + COMMIT_MARGIN
        assert early or cycle >= self.cursor + COMMIT_MARGIN - AXI_SPACING, "strobe too close to the host writes"
        self.actions.append((cycle, "strobe"))
        self.strobes.append(cycle)
        return cycle

    def reset(self, cycle, length):
        """rst_n asserted in cycle for length cycles; the plan, frames and bursts start again."""
        assert cycle >= self.cursor, "reset before the last host action"
        self.phases.append((self.actions + [(cycle, "reset", length)], self.bursts, cycle))
        self.actions = []
        self.bursts = {}
        self.strobes = []
        self.cursor = cycle + length + 16

    def frame_start(self, frame):
        return 2 * self.strobes[frame - 1] + control.FRAME_LEAD

    # BURSTS
    def burst(self, frame, index, entry, esn0=15.0, timing=0.0, freq=0.0, amplitude=None, modulation=None):
        """A burst in the entry's modulation for plan entry index of frame; timing in symbols, freq in
        symbol rates. modulation sends another one than the entry plans."""
        period = waveform.symbol_ticks(entry.rate)
        if amplitude is None:
            amplitude = waveform.amplitude_for_esn0(esn0, entry.rate, self.noise_rms)
        if modulation is None:
            modulation = entry.modulation
        bits = self.rng.integers(0, 2, waveform.bits_per_symbol(modulation) * (entry.length - control.PREAMBLE_LEN))
        burst = Burst(bin=entry.bin, offset=entry.offset, rate=entry.rate, length=entry.length,
                      arrival=self.frame_start(frame) + entry.tick + timing * period,
                      amplitude=amplitude, freq_error=freq * waveform.symbol_rate(entry.rate),
                      phase=self.rng.uniform(0, 2 * np.pi), bits=bits, modulation=modulation)
        self.bursts[(frame, index)] = burst
        return burst

    # EXPECTED OUTCOME
    def detector(self, record, bursts=None):
        burst = (self.bursts if bursts is None else bursts).get((record.frame, record.index))
        if burst is None:
            return None
        scheduled = record.frame_start + record.entry.tick
        if abs(burst.arrival - scheduled) > self.guard:
            return None
        period = waveform.symbol_ticks(burst.rate)
        measurement = {
            "arrival": round((burst.arrival - scheduled) / period * 256),
            "freq_error": round(burst.freq_error / waveform.F_TICK * 2 ** 32),
            "power": round(16 * 20 * math.log10(burst.amplitude / waveform.FULL_SCALE)),
            "esn0": round(16 * waveform.esn0_db(burst, self.noise_rms)),
            "end_tick": burst.end_tick(),
            "burst": burst,
        }
        measurement.update(self.expected_fields.get((record.frame, record.index), {}))
        return measurement

    def tolerances(self, detected):
        if self.tolerance_override is not None:
            return list(self.tolerance_override)
        arrival = freq = power = esn0 = 0
        for record in detected:
            burst = record.measurement["burst"]
            ratio = 10 ** (waveform.esn0_db(burst, self.noise_rms) / 10)
            n = control.PREAMBLE_LEN
            arrival = max(arrival, 256 * (SIGMAS * math.sqrt(bounds.crb_timing(ratio, n)) + ARRIVAL_ALLOWANCE))
            cycles = SIGMAS * math.sqrt(bounds.crb_frequency(ratio, n)) + FREQ_ALLOWANCE
            freq = max(freq, bounds.frequency_units(cycles, burst.rate))
            power = max(power, 16 * (SIGMAS * math.sqrt(bounds.crb_amplitude_db(ratio, n)) + POWER_ALLOWANCE))
            spread = bounds.esn0_estimate_db_std(ratio, burst.length - n)
            esn0 = max(esn0, 16 * (SIGMAS * spread + ESN0_ALLOWANCE))
        return [math.ceil(v) for v in (arrival, freq, power, esn0)]

    def check_carriers(self, bursts):
        """No two bursts may share a carrier for more than a symbol, which would leave neither readable."""
        bursts = list(bursts)
        for k, a in enumerate(bursts):
            for b in bursts[k + 1:]:
                if abs(a.carrier() - b.carrier()) >= max(waveform.symbol_rate(a.rate), waveform.symbol_rate(b.rate)):
                    continue
                period = max(waveform.symbol_ticks(a.rate), waveform.symbol_ticks(b.rate))
                overlap = min(a.end_tick(), b.end_tick()) - max(a.arrival, b.arrival)
                assert overlap <= period, "%s: bursts at ticks %d and %d share a carrier for %.0f ticks" % (
                    self.name, a.arrival, b.arrival, overlap)

    def check_reservations(self, model):
        """No reservation may fail where the case expects complete packets."""
        peak = model.reservation_peak(SINK_CYCLES_PER_BEAT[self.sink])
        assert peak <= control.OUT_PAGES, "%s: up to %d soft-bit pages reserved at once" % (self.name, peak)

    def run_phases(self):
        """Control model of every stretch between hardware resets, with the records that leave."""
        records, packets, all_bursts = [], [], []
        stretches = self.phases + [(self.actions, self.bursts, None)]
        for actions, bursts, reset_cycle in stretches:
            model = control.run([a for a in actions if a[1] != "reset"],
                                lambda record, bursts=bursts: self.detector(record, bursts))
            assert not model.slverr, "host writes refused: %s" % model.slverr
            self.check_reservations(model)
            self.check_carriers(bursts.values())
            stretch_records = model.departures()
            stretch_packets = model.packets()
            all_bursts += list(bursts.values())
            if reset_cycle is not None:
                # Records and packets in flight at the reset are lost; keep every edge clear of it.
                for r in stretch_records:
                    assert abs(r.departure - reset_cycle) > 64, "record departs next to the reset"
                stretch_records = [r for r in stretch_records if r.departure < reset_cycle]
                for r in stretch_packets:
                    if r.departure < reset_cycle:
                        assert r.measurement["end_tick"] < 2 * (reset_cycle - 3000), "packet next to the reset"
                    else:
                        assert r.measurement["end_tick"] > 2 * reset_cycle, "packet may have left before the reset"
                stretch_packets = [r for r in stretch_packets if r.departure < reset_cycle]
            records += stretch_records
            packets += stretch_packets
        return model, records, packets, all_bursts

    def finish(self, out_dir):
        if self.spread_bursts and not self.expected_fields:
            expect_model(self, self.spread_bursts)
        model, records, packets, all_bursts = self.run_phases()
        last = max(r.departure for r in records) if records else max(self.strobes)

        # descriptor-only packets of bursts cut by the datapath reset, in order of completion
        for r in packets:
            assert len(r.measurement["burst"].bits) == control.llr_count(r.entry), \
                "%s: frame %d index %d sends %d bits for %d LLRs" % (
                    self.name, r.frame, r.index, len(r.measurement["burst"].bits), control.llr_count(r.entry))
        listed = [(r.measurement["end_tick"], r.frame, r.index, len(r.measurement["burst"].bits), 0,
                   r.measurement["burst"].bits) for r in packets]
        for cycle, frame, index in self.cut_packets:
            listed.append((2 * cycle, frame, index, 0, 1, None))
        listed.sort(key=lambda p: p[0])
        dropped = len(self.cut_packets)

        # closing reads once every record has left
        self.cursor = max(self.cursor, last + 64)

        # Packets have no latency bound and queue behind each other, so a case whose bursts end
        # together waits one beat per cycle for every beat of every packet before it reads.
        if self.packet_drain:
            beats = sum(1 + control.ceil_div(p[3], 16) for p in listed)
            self.cursor += self.drain_cycles_per_beat * beats
        self.read(REG_REC_SENT, len(model.records))
        if self.status_check == "exact":
            self.read(REG_OUT_PACKETS, len(listed) if self.phases == [] else len(model.packets()))
        self.read(REG_OUT_DROPPED, dropped)
        self.read(REG_OUT_FREE_PAGES, control.OUT_PAGES)
        self.read(REG_CTX_BUSY_LO, 0)
        self.read(REG_CTX_BUSY_HI, 0)
        self.read(REG_FRAME, model.frame)
        self.read(REG_IRQ_STATUS, (IRQ_FRAME if model.frame else 0) | (IRQ_EARLY if model.strobe_early else 0)
                  | (IRQ_DROPPED if dropped else 0))
        cycles = self.cursor + TAIL_CYCLES

        # stimulus
        signal = waveform.synthesize(cycles, all_bursts, self.noise_rms, self.rng)
        samples, clipped = waveform.quantize(signal)
        assert clipped == 0, "%s: %d samples clip" % (self.name, clipped)

        os.makedirs(out_dir, exist_ok=True)
        tolerance = self.tolerances(packets)
        with open(os.path.join(out_dir, "case.txt"), "w") as f:
            f.write("cycles = %d\nsink = %s\nseed = %d\n" % (cycles, self.sink, self.seed))
            f.write("arrival_tol = %d\nfreq_tol = %d\npower_tol = %d\nesn0_tol = %d\n" % tuple(tolerance))
            f.write("llr_check = %s\n" % self.llr_check)
            if self.packet_order != "end":
                f.write("packet_order = %s\n" % self.packet_order)
            if self.rec_sink is not None:
                f.write("rec_sink = %s\n" % self.rec_sink)
            if self.status_check != "exact":
                f.write("status_check = %s\n" % self.status_check)
        with open(os.path.join(out_dir, "adc.hex"), "w") as f:
            f.write("\n".join(waveform.adc_lines(samples)) + "\n")
        actions = [a for stretch in self.phases for a in stretch[0]] + self.actions
        with open(os.path.join(out_dir, "host.txt"), "w") as f:
            for action in sorted(actions, key=lambda a: a[0]):
                if action[1] == "strobe":
                    f.write("%d strobe\n" % action[0])
                elif action[1] == "reset":
                    f.write("%d reset %d\n" % (action[0], action[2]))
                else:
                    f.write("%d %s %x %x\n" % action)
        with open(os.path.join(out_dir, "records.txt"), "w") as f:
            for r in records:
                m = r.measurement if r.status == control.DETECTED else {}
                values = []
                unchecked = self.unchecked | self.unchecked_bursts.get((r.frame, r.index), set())
                for field in ("arrival", "freq_error", "power", "esn0"):
                    values.append("x" if m and field in unchecked else str(m.get(field, 0)))
                f.write("%d %d %d %d %d %s %d\n" % (r.departure, r.frame, r.index, r.status, r.dropped,
                                                     " ".join(values), r.ctx))
        with open(os.path.join(out_dir, "packets.txt"), "w") as f:
            for _, frame, index, count, cut, bits in listed:
                if bits is None:
                    f.write("%d %d 0 %d -\n" % (frame, index, cut))
                    continue
                value = int("".join(str(int(b)) for b in bits[::-1]), 2)
                f.write("%d %d %d %d %0*x\n" % (frame, index, count, cut, (count + 3) // 4, value))

        # Cramer-Rao bounds in record units: arrival over the preamble, which alone gives it, and
        # frequency over the whole burst, because the report adds the carrier loop's integrator.
        if self.bounds_file:
            with open(os.path.join(out_dir, "bounds.txt"), "w") as f:
                for r in packets:
                    burst = r.measurement["burst"]
                    ratio = 10 ** (waveform.esn0_db(burst, self.noise_rms) / 10)
                    arrival = 256 * math.sqrt(bounds.crb_timing(ratio, control.PREAMBLE_LEN))
                    freq = bounds.frequency_units(math.sqrt(bounds.crb_frequency(ratio, burst.length)), burst.rate)
                    f.write("%d %d %.3f %.1f\n" % (r.frame, r.index, arrival, freq))

        # signal model estimates of every armed entry, through the channelizer
        estimates = {}
        if not self.model_results:
            return model, samples, estimates
        with open(os.path.join(out_dir, "model.txt"), "w") as f:
            for r in records:
                if r.status not in (control.DETECTED, control.MISSED):
                    continue
                result = receiver.demodulate(samples, r.entry, r.frame_start, self.guard, self.model_settings,
                                             path="channel")
                estimates[(r.frame, r.index)] = result
                if result is None:
                    f.write("%d %d %d\n" % (r.frame, r.index, control.MISSED))
                else:
                    f.write("%d %d %d %.1f %.0f %.1f %.1f\n" % (
                        r.frame, r.index, control.DETECTED, result["arrival"], result["freq_error"],
                        result["power"], result["esn0"]))
        if self.symbol_files:
            self.write_symbols(out_dir, packets, estimates)
        if self.model_decisions:
            with open(os.path.join(out_dir, "model_bits.txt"), "w") as f:
                for r in packets:
                    result = estimates.get((r.frame, r.index))
                    if result is None or "llr" not in result:
                        continue
                    count = len(result["llr"])
                    value = int("".join(str(int(b)) for b in (np.asarray(result["llr"]) < 0)[::-1]), 2)
                    f.write("%d %d %d %0*x\n" % (r.frame, r.index, count, (count + 3) // 4, value))
        return model, samples, estimates

    def write_symbols(self, out_dir, packets, estimates):
        """Transmitted data symbols of every expected packet, and the model's squared symbol errors.

        A symbol is written as one hexadecimal digit whose bit k is its label bit bk. Lines of
        8PSK and 16QAM bursts carry the modulation code as a fifth field.
        """
        with open(os.path.join(out_dir, "symbols.txt"), "w") as f:
            for r in packets:
                burst = r.measurement["burst"]
                m = waveform.bits_per_symbol(burst.modulation)
                labels = np.asarray(burst.bits).reshape(-1, m) @ (1 << np.arange(m))
                digits = "".join("%x" % int(label) for label in labels)
                suffix = "" if burst.modulation == waveform.QPSK else " %d" % burst.modulation
                f.write("%d %d %d %s%s\n" % (r.frame, r.index, len(labels), digits, suffix))
        with open(os.path.join(out_dir, "model_mer.txt"), "w") as f:
            for r in packets:
                result = estimates.get((r.frame, r.index))
                if result is None or "symbols" not in result:
                    continue
                sent = r.measurement["burst"].symbols()[control.PREAMBLE_LEN:]
                error = float(np.sum(np.abs(result["symbols"] - sent) ** 2))
                f.write("%d %d %d %.6f\n" % (r.frame, r.index, len(sent), error))


# MODEL SPREAD
def model_spread(case, frame, index, entry, draws=SPREAD_DRAWS):
    """Mean and standard deviation of the model's record fields over fresh noise on one burst.

    Every burst of the case goes into the draws, so neighbours and predecessors stay in the scene.
    """
    period = waveform.symbol_ticks(entry.rate)
    frame_start = case.frame_start(frame)
    open_tick = frame_start + entry.tick - case.guard

    # The window starts a whole number of bin periods early and keeps the carrier phase, so the
    # burst meets the channelizer as it does in the case.
    base = max(0, (open_tick - 4096) // 32 * 32)
    shifted = [dataclasses.replace(burst, arrival=burst.arrival - base,
                                   phase=burst.phase + 2 * np.pi * burst.carrier() / waveform.F_TICK * base)
               for burst in case.bursts.values()]
    cycles = int(math.ceil((open_tick - base + 2 * case.guard + (entry.length + 64) * period + 4096) / 2))
    rng = np.random.default_rng(1000 * case.seed + 64 * frame + index)
    values = {name: [] for name in RECORD_FIELDS}
    misses = 0
    for _ in range(draws):
        samples, _ = waveform.quantize(waveform.synthesize(cycles, shifted, case.noise_rms, rng))
        result = receiver.demodulate(samples, entry, frame_start - base, case.guard, case.model_settings,
                                     path="channel")
        if result is None:
            misses += 1
            continue
        for name in RECORD_FIELDS:
            values[name].append(result[name])
    assert misses <= SPREAD_MISSES * draws, "%s: the model missed %d of %d draws" % (case.name, misses, draws)
    return {name: (float(np.mean(v)), float(np.std(v, ddof=1))) for name, v in values.items()}, misses


def expect_model(case, bursts, draws=SPREAD_DRAWS):
    """Every record field of the given (frame, index, entry) bursts expected at the model's mean."""
    tolerance = [0, 0, 0, 0]
    for frame, index, e in bursts:
        spread, misses = model_spread(case, frame, index, e, draws)
        allowance = [256 * ARRIVAL_ALLOWANCE, bounds.frequency_units(FREQ_ALLOWANCE, e.rate),
                     16 * POWER_ALLOWANCE, 16 * ESN0_ALLOWANCE]
        case.expected_fields[(frame, index)] = {name: int(round(spread[name][0])) for name in RECORD_FIELDS}
        for k, name in enumerate(RECORD_FIELDS):
            tolerance[k] = max(tolerance[k], math.ceil(SIGMAS * ACCURACY_RATIO * spread[name][1] + allowance[k]))
        print("model over %d draws of frame %d index %d (%d missed): %s" % (
            draws, frame, index, misses,
            ", ".join("%s %.1f sd %.2f" % (name, *spread[name]) for name in RECORD_FIELDS)))
    case.tolerance_override = tolerance
    print("tolerances: " + ", ".join("%s %d" % item for item in zip(RECORD_FIELDS, tolerance)))


# CASES
def entry(tick, rate, length, bin, offset=0, modulation=0):
    return Entry(tick=tick, offset=offset, length=length, rate=rate, modulation=modulation, bin=bin)


def offset_word(hz):
    return int(round(hz / waveform.F_BIN * 2 ** 32))


def case_rate(rate):
    """One QPSK burst at one rate, with an empty aperture after it."""
    lengths = {0: 128, 1: 160, 2: 256, 3: 512}
    bins = {0: 3, 1: 7, 2: 20, 3: 29}
    case = Case("rate%d" % rate, seed=100 + rate)
    case.write(REG_GUARD, case.guard)
    period = waveform.symbol_ticks(rate)
    first = entry(2000, rate, lengths[rate], bins[rate], offset_word(1.1e6 * (rate - 1.5)))
    second_tick = 2000 + int(lengths[rate] * period) + 4 * case.guard
    second = entry(second_tick, rate, 128, (bins[rate] + 9) % 32, offset_word(-0.7e6))
    case.load_plan([first, second])
    case.read(REG_ID, ID_VALUE)
    case.strobe()
    case.burst(1, 0, first, esn0=15.0, timing=0.3, freq=0.02)
    return case


def case_multibin():
    """Carriers in several bins and several carriers of one bin at once."""
    case = Case("multibin", seed=200)
    case.write(REG_GUARD, case.guard)
    rate_spacing = lambda rate: 1.3 * waveform.symbol_rate(rate)
    layout = [
        (3, 1, 0.0), (1, 9, -1.5), (3, 12, 0.0), (2, 6, -0.5), (1, 9, 0.5),
        (3, 17, 0.0), (2, 6, 0.5), (1, 9, -0.5), (3, 31, 0.0), (1, 9, 1.5),
    ]
    entries = []
    for k, (rate, bin, position) in enumerate(layout):
        tick = 1000 + 1000 * k
        end = 30000 + 6400 * k
        length = int((end - tick) / waveform.symbol_ticks(rate))
        entries.append(entry(tick, rate, length, bin, offset_word(position * rate_spacing(rate))))
    case.load_plan(entries)
    case.strobe()
    for k, e in enumerate(entries):
        case.burst(1, k, e, esn0=15.0, timing=0.25 * ((k % 5) - 2) / 2, freq=0.01 * ((k % 3) - 1))
    return case


def case_swap():
    """A plan swap at a strobe while a burst of the old frame spans the frame boundary."""
    case = Case("swap", seed=300)
    case.write(REG_GUARD, case.guard)
    old = [
        entry(2000, 3, 256, 4, offset_word(0.3e6)),
        entry(30000, 2, 400, 22, offset_word(-1.0e6)),
        entry(40000, 3, 128, 5),
        entry(50000, 3, 128, 6),
    ]
    case.load_plan(old)
    first = case.strobe()
    new = [
        entry(3000, 3, 300, 13, offset_word(2.0e6)),
        entry(20000, 3, 128, 14),
    ]
    case.load_plan(new, cycle=first + 16)
    case.strobe(first + 16384)
    case.burst(1, 0, old[0], timing=-0.2, freq=0.015)
    case.burst(1, 1, old[1], timing=0.4, freq=-0.01)
    case.burst(2, 0, new[0], timing=0.1, freq=0.0)
    return case


def case_rejects():
    """Invalid entries, the late boundary and out-of-order ticks, with precedence.

    Modulation code 3 is invalid, also on the late boundary, while a 16QAM entry is armed.
    """
    case = Case("rejects", seed=400, guard=256)
    case.write(REG_GUARD, case.guard)
    guard = case.guard
    strobe = case.cursor + (4 * 12 + 1) * AXI_SPACING + COMMIT_MARGIN
    frame_start = 2 * strobe + control.FRAME_LEAD

    # Entry 0 is armed, and 1 to 3 follow one cycle apart on the late boundary. Entry 0 is at
    # 2 Msym/s, so the arm stage takes it at once and entry 1 waits behind nothing.
    tick_a = 4000
    walk_a = -(-(frame_start + tick_a - guard - control.A_MAX) // 2)
    open_b = 2 * (walk_a + 1) + control.ARM_MIN_LEAD
    open_c = 2 * (walk_a + 2) + control.ARM_MIN_LEAD - 1
    open_d = 2 * (walk_a + 3) + 10
    to_tick = lambda open_tick: open_tick - frame_start + guard
    entries = [
        entry(tick_a, 0, 128, 2),
        entry(to_tick(open_b), 3, 128, 3),
        entry(to_tick(open_c), 3, 128, 4),
        entry(to_tick(open_d), 3, 128, 5, modulation=3),
        entry(6000, 3, 127, 6),
        entry(6000, 3, 4097, 7),
        entry(6000, 1, 160, 8, offset_word(-0.5e6), modulation=2),
        entry(6000, 3, 128, 9, modulation=3),
        entry(guard - 2, 3, 128, 10),
        entry(guard, 3, 128, 11),
        entry(3000, 3, 128, 12),
        entry(9000, 1, 200, 13, offset_word(0.5e6)),
    ]
    case.load_plan(entries)
    case.strobe(strobe)
    case.burst(1, 6, entries[6], esn0=23.0, timing=0.2, freq=-0.02)
    case.burst(1, 11, entries[11], timing=-0.3, freq=0.03)
    return case


def case_nofree():
    """64 held contexts, then the release boundary of context 0."""
    case = Case("nofree", seed=500, guard=64)
    case.write(REG_GUARD, case.guard)
    guard = case.guard
    count = control.NUM_CTX + 3
    strobe = case.cursor + (4 * count + 1) * AXI_SPACING + COMMIT_MARGIN
    frame_start = 2 * strobe + control.FRAME_LEAD
    length = 128
    entries = [entry(2000 + 2 * k, 3, length, k % 30) for k in range(control.NUM_CTX)]
    entries[0].bin = 30
    entries[37].bin = 31
    entries[37].length = 300

    # context 0 drains first and alone, so it is released in its drain cycle
    close0 = frame_start + 2000 + guard + control.burst_ticks_ceil(length, 3)
    release0 = control.ceil_div(close0 + control.drain_ticks(3), 2)
    to_tick = lambda take: 2 * take + control.arm_lead(3) - frame_start + guard
    entries.append(entry(to_tick(release0 - 1), 3, length, 0))
    entries.append(entry(to_tick(release0), 3, length, 1))
    entries.append(entry(to_tick(release0 + 1), 3, length, 2))
    case.load_plan(entries)
    case.strobe(strobe)
    for k in (0, 37):
        case.burst(1, k, entries[k], timing=0.2, freq=0.01)
    case.burst(1, control.NUM_CTX + 1, entries[-2], timing=-0.2, freq=-0.01)
    records = {r.index: r for r in control.run(case.actions, case.detector).records}
    statuses = [records[control.NUM_CTX + k].status for k in range(3)]
    assert statuses[:2] == [control.NO_CONTEXT, control.DETECTED], "nofree: statuses %s" % statuses
    assert records[control.NUM_CTX + 1].ctx == 0, "nofree: context %d" % records[control.NUM_CTX + 1].ctx
    take = records[control.NUM_CTX].take_cycle
    assert take == release0 - 1, "nofree: taken in %d" % take
    return case


def case_edges():
    """Bursts a quarter symbol inside each aperture edge, and a symbol and a half outside."""
    case = Case("edges", seed=600, guard=256)
    case.write(REG_GUARD, case.guard)
    rate = 2
    period = waveform.symbol_ticks(rate)
    timings = [(-case.guard + period / 4) / period, (case.guard - period / 4) / period,
               (case.guard + 1.5 * period) / period, (-case.guard - 1.5 * period) / period]
    entries = [entry(2000 + 14000 * k, rate, 128, 8 + 5 * k, offset_word(0.4e6 * (k - 1.5)))
               for k in range(len(timings))]
    case.load_plan(entries)
    case.strobe()
    for k, timing in enumerate(timings):
        case.burst(1, k, entries[k], timing=timing, freq=0.01)
    return case


def case_back_to_back():
    """Three bursts on one carrier with no gap between them."""
    case = Case("back_to_back", seed=700, guard=128)
    case.write(REG_GUARD, case.guard)
    rate = 3
    period = waveform.symbol_ticks(rate)
    lengths = [300, 200, 400]
    entries = []
    tick = 2000
    for length in lengths:
        entries.append(entry(tick, rate, length, 11, offset_word(-0.8e6)))
        tick += int(round(length * period))
    case.load_plan(entries)
    case.strobe()
    for k, e in enumerate(entries):
        case.burst(1, k, e, timing=0.1 * (k - 1), freq=0.005 * (k - 1))
    return case


def case_strong_neighbour():
    """A burst next to a carrier 20 dB stronger in the same bin."""
    case = Case("strong_neighbour", seed=800, noise_rms=60.0)
    case.write(REG_GUARD, case.guard)
    rate = 2
    spacing = 1.3 * waveform.symbol_rate(rate)
    strong = entry(2000, rate, 600, 21, offset_word(-spacing / 2))
    weak = entry(3000, rate, 256, 21, offset_word(spacing / 2))
    case.load_plan([strong, weak])
    case.strobe()
    case.burst(1, 0, strong, esn0=35.0, timing=0.2, freq=0.01)
    case.burst(1, 1, weak, esn0=15.0, timing=-0.2, freq=-0.01)
    return case


def case_low_snr():
    """The full 10% offset on both sides at Eb/N0 2 dB, every record field against the model's spread."""
    case = Case("low_snr", seed=900)
    case.write(REG_GUARD, case.guard)
    rate = 3
    entries = [entry(2000, rate, 512, 4), entry(12000, rate, 512, 27, offset_word(1.0e6))]
    case.load_plan(entries)
    case.strobe()
    case.burst(1, 0, entries[0], esn0=2.0 + 10 * math.log10(2), timing=0.2, freq=0.1)
    case.burst(1, 1, entries[1], esn0=2.0 + 10 * math.log10(2), timing=-0.3, freq=-0.1)

    # Decisions at this level carry errors, so the soft bits are checked for count alone.
    case.llr_check = "none"
    case.spread_bursts = [(1, 0, entries[0]), (1, 1, entries[1])]
    return case


def case_lockstep():
    """32 entries opening on the first tick of the frame, one per bin, twelve with bursts."""
    case = Case("lockstep", seed=1000, guard=64, noise_rms=100.0)
    case.write(REG_GUARD, case.guard)
    rate = 3
    bursts = {2 * j: 128 + 150 * j for j in range(12)}
    entries = [entry(case.guard, rate, bursts.get(k, 128), k) for k in range(32)]
    case.load_plan(entries)
    case.strobe()
    for k in bursts:
        case.burst(1, k, entries[k], timing=0.05 * ((k % 5) - 2), freq=0.01 * ((k % 3) - 1))
    return case


def case_rate3_sink():
    """The 16 Msym/s case with a soft-bit sink that stalls at random."""
    case = case_rate(3)
    case.sink = "random"
    return case


def case_datapath_reset():
    """The datapath reset between an armed entry's arming and its aperture, then the next frame."""
    case = Case("datapath_reset", seed=1100, guard=128)
    case.write(REG_GUARD, case.guard)
    rate = 3
    strobe = case.cursor + (4 * 3 + 1) * AXI_SPACING + COMMIT_MARGIN
    frame_start = 2 * strobe + control.FRAME_LEAD

    # Entry 1 is armed 88 cycles before it opens and the reset falls 40 cycles after arming. Entry 2
    # is examined before the reset and waits in its arm queue until the reset has come.
    armed_tick = 2 * (strobe + control.FRAME_LEAD // 2 + 9000)
    tick1 = armed_tick + control.arm_lead(rate) + case.guard - frame_start
    entries = [
        entry(2000, rate, 128, 3, offset_word(0.5e6)),
        entry(tick1, rate, 200, 9),
        entry(tick1 + 2400, rate, 128, 15),
    ]
    case.load_plan(entries)
    case.strobe(strobe)
    assert_cycle = armed_tick // 2 + 40
    case.write(REG_CTRL, 1, cycle=assert_cycle)
    case.write(REG_CTRL, 0, cycle=assert_cycle + 2000)
    second = case.strobe(strobe + 3 * control.FRAME_LEAD // 2)
    case.burst(1, 0, entries[0], timing=0.2, freq=0.01)
    case.burst(1, 1, entries[1], timing=-0.1, freq=0.0)
    case.burst(2, 0, entries[0], timing=-0.2, freq=-0.01)
    case.burst(2, 2, entries[2], timing=0.1, freq=0.01)
    assert second > assert_cycle + 2000
    return case


def case_throughput(name="throughput", load=1.0, esn0=20.0, spread=False, seed=1200, rounds=3):
    """All 32 bins carry back-to-back 16 Msym/s bursts.

    load is the share of entries given a burst; the plan and so the record departures do not
    change with it. spread draws each burst's timing within half a symbol and its frequency
    error within 10% of the symbol rate, uniformly.
    """
    case = Case(name, seed=seed, guard=64, noise_rms=55.0)
    case.write(REG_GUARD, case.guard)
    rate = 3
    period = waveform.symbol_ticks(rate)
    length = 240
    assert length >= capacity_length(case.guard), "throughput bursts shorter than the capacity rule allows"
    duration = int(round(length * period))
    entries = []
    for round_index in range(rounds):
        for bin in range(32):
            entries.append(entry(case.guard + 64 * bin + round_index * duration, rate, length, bin))
    case.load_plan(entries)
    case.strobe()
    chosen = np.random.default_rng(seed + 1)
    for index, e in enumerate(entries):
        if chosen.uniform() >= load:
            continue
        if spread:
            case.burst(1, index, e, esn0=esn0, timing=case.rng.uniform(-0.5, 0.5),
                       freq=case.rng.uniform(-0.1, 0.1))
        else:
            case.burst(1, index, e, esn0=esn0, timing=0.1 * ((index % 5) - 2), freq=0.004 * ((index % 7) - 3))
    case.packet_order = "free"
    if esn0 < 15:
        case.llr_check = "none"
    return case


def case_spread_throughput():
    """The throughput plan with random timing and frequency errors over the full offset, MER measured."""
    case = case_throughput(spread=True)
    case.symbol_files = True
    return case


def case_accuracy():
    """The throughput plan over ten rounds at Es/N0 10 dB, with random timing and frequency errors."""
    case = case_throughput("accuracy", esn0=10.0, spread=True, seed=1400, rounds=10)
    case.bounds_file = True
    return case


def case_random_plan():
    """Three frames of random plans on noise: rejects of every kind, a swap, a re-walk, an early strobe."""
    case = Case("random_plan", seed=1300, guard=64, noise_rms=100.0)
    rng = np.random.default_rng(1301)
    case.write(REG_GUARD, case.guard)
    frame_ticks = 18000

    def random_bank(count):
        entries = []
        ticks = np.sort(rng.integers(0, frame_ticks, count))
        for k in range(count):
            rate = int(rng.integers(0, 4))
            period = waveform.symbol_ticks(rate)
            length = int(rng.integers(128, max(129, min(600, int(6000 / period)))))
            e = entry(int(ticks[k]), rate, length, int(rng.integers(0, 32)),
                      offset_word(rng.uniform(-2e6, 2e6)))
            draw = rng.uniform()
            if draw < 0.04:
                e.length = int(rng.choice([0, 127, 4097, 8191]))
            elif draw < 0.08:
                e.modulation = int(rng.integers(1, 4))
            elif draw < 0.10:
                e.tick = int(rng.integers(0, case.guard))
            elif draw < 0.14 and k > 0:
                e.tick = max(case.guard, int(ticks[k]) - int(rng.integers(1500, 6000)))
            entries.append(e)
        return entries

    first_bank = random_bank(90)
    case.load_plan(first_bank)
    first = case.strobe()
    second_bank = random_bank(110)
    case.load_plan(second_bank, cycle=first + 16)
    case.strobe(first + 64, early=True)
    second = case.strobe(first + 8600)
    case.strobe(second + 8400)
    return case


def case_offset_isi():
    """One payload at Es/N0 20 dB, on the planned carrier and 10% of the symbol rate off it."""
    case = Case("offset_isi", seed=1200, noise_rms=60.0)
    case.write(REG_GUARD, case.guard)
    rate = 3
    length = 1024
    period = waveform.symbol_ticks(rate)
    entries = [entry(2000, rate, length, 5), entry(2000 + int(length * period) + 12000, rate, length, 5)]
    case.load_plan(entries)
    case.strobe()
    on = case.burst(1, 0, entries[0], esn0=20.0, timing=0.1, freq=0.0)
    off = case.burst(1, 1, entries[1], esn0=20.0, timing=0.1, freq=0.1)
    off.bits = on.bits.copy()
    return case


def case_throughput_long(length=4096):
    """All 32 bins with two back-to-back 16 Msym/s bursts each at Es/N0 20 dB, sink always ready."""
    case = Case("throughput_long", seed=1300, guard=128, noise_rms=30.0)
    case.write(REG_GUARD, case.guard)
    rate = 3
    span = int(round(length * waveform.symbol_ticks(rate)))

    # bins start 600 ticks apart so that burst ends, and so packets, keep one order
    case.packet_drain = True
    first = [entry(2000 + 600 * k, rate, length, k) for k in range(32)]
    second = [entry(e.tick + span, rate, length, e.bin) for e in first]
    entries = first + second
    case.load_plan(entries)
    case.strobe()
    for k, e in enumerate(entries):
        case.burst(1, k, e, esn0=20.0, timing=0.05 * ((k % 5) - 2), freq=0.01 * ((k % 3) - 1))
    return case


def case_frame_end():
    """Twenty old-plan entries opening in the last ticks before the next frame starts."""
    case = Case("frame_end", seed=1400, guard=128, noise_rms=60.0)
    case.write(REG_GUARD, case.guard)
    rate = 3
    frame_ticks = 2 * control.FRAME_LEAD

    # old plan: opens at 20 to 1 ticks before the next frame start, then at it and one past it
    near = [entry(frame_ticks - k + case.guard, rate, 128 + 150 * (20 - k), 20 - k) for k in range(20, 0, -1)]
    ended = [entry(frame_ticks + case.guard, rate, 128, 22), entry(frame_ticks + 1 + case.guard, rate, 128, 23)]
    old = [entry(2000, rate, 256, 28)] + near + ended
    case.load_plan(old)
    first = case.strobe()
    new = [entry(case.guard, rate, 128, 26), entry(3000, rate, 256, 25)]
    case.load_plan(new, cycle=first + 16)
    case.strobe(first + control.FRAME_LEAD)
    case.burst(1, 0, old[0], timing=0.1, freq=0.01)
    for k in range(1, 21):
        case.burst(1, k, old[k], timing=0.05 * ((k % 5) - 2), freq=0.01 * ((k % 3) - 1))
    case.burst(2, 1, new[1], timing=-0.1, freq=-0.01)
    return case


def case_edge_shoulder():
    """Strong bursts half a symbol outside each aperture edge at every rate, and one on time."""
    case = Case("edge_shoulder", seed=1500, guard=256, noise_rms=60.0)
    case.write(REG_GUARD, case.guard)
    entries = []
    timings = []
    tick = 2000
    for rate in (3, 2, 1, 0):
        period = waveform.symbol_ticks(rate)
        for k, timing in enumerate([(case.guard + period / 2) / period, (-case.guard - period / 2) / period, 0.1]):
            entries.append(entry(tick, rate, 128, (3 + 7 * len(entries)) % 32, offset_word(0.3e6 * (k - 1))))
            timings.append(timing)
            tick += int(128 * period) + 4 * case.guard + 6000
    case.load_plan(entries)
    case.strobe()
    for k, e in enumerate(entries):
        case.burst(1, k, e, esn0=30.0, timing=timings[k], freq=0.01)
    return case


def case_host_time(load=True):
    """Host time loaded near its wrap while one entry is armed and another is active."""
    case = Case("host_time" if load else "host_time_base", seed=1600, guard=256)
    case.write(REG_GUARD, case.guard)
    strobe = case.cursor + (4 * 4 + 1) * AXI_SPACING + COMMIT_MARGIN
    frame_start = 2 * strobe + control.FRAME_LEAD
    active = entry(2000, 2, 1024, 9, offset_word(0.4e6))
    armed = entry(30000, 3, 512, 17, offset_word(-0.6e6))
    later = entry(60000, 1, 300, 24)
    empty = entry(80000, 3, 128, 2)
    entries = [active, armed, later, empty]
    case.load_plan(entries)
    case.strobe(strobe)

    # TIME_HI lands 512 ticks before the armed entry opens, inside the active burst
    load_cycle = (frame_start + armed.tick - case.guard - 512) // 2
    if load:
        case.write(REG_TIME_LO, 0xFFFF0000, cycle=load_cycle - AXI_SPACING)
        case.write(REG_TIME_HI, 0xFFFF, cycle=load_cycle)
    case.burst(1, 0, active, timing=0.2, freq=0.01)
    case.burst(1, 1, armed, timing=-0.2, freq=-0.02)
    case.burst(1, 2, later, timing=0.1, freq=0.02)
    return case


def case_arm_lead():
    """The late boundary at examination and at the arm stage.

    Out-of-order entries are examined 65 and 64 ticks before opening (armed) and 63 and 62 (late).
    Two more wait behind the head of their arm queue and are taken ARM_MIN_LEAD / 2 ticks (armed)
    and one tick fewer (late) before opening.
    """
    case = Case("arm_lead", seed=1700, guard=64)
    case.write(REG_GUARD, case.guard)
    guard = case.guard
    count = 8
    strobe = case.cursor + (4 * count + 1) * AXI_SPACING + COMMIT_MARGIN
    frame_start = 2 * strobe + control.FRAME_LEAD
    to_tick = lambda open_tick: open_tick - frame_start + guard

    # The anchor is at 2 Msym/s, so the arm stage takes it at once, and each later entry is
    # examined one cycle after the one before.
    tick_a = 6000
    walk_a = -(-(frame_start + tick_a - guard - control.A_MAX) // 2)
    leads = [65, 64, 63, 62]
    lengths = [500, 800, 128, 128]
    entries = [entry(tick_a, 0, 128, 2)]
    for k, lead in enumerate(leads):
        entries.append(entry(to_tick(2 * (walk_a + 1 + k) + lead), 3, lengths[k], 3 + 4 * k, offset_word(0.5e6)))

    # the head is taken in its arm cycle and the two behind it on the next two cycles
    head = entry(tick_a + 4000, 3, 128, 20, offset_word(-0.5e6))
    head_take = -(-(frame_start + head.tick - guard - control.arm_lead(3)) // 2)
    entries.append(head)
    entries.append(entry(to_tick(2 * (head_take + 1) + control.ARM_STAGE_MIN_LEAD), 3, 300, 24))
    entries.append(entry(to_tick(2 * (head_take + 2) + control.ARM_STAGE_MIN_LEAD - 1), 3, 128, 28))
    assert len(entries) == count
    case.load_plan(entries)
    case.strobe(strobe)
    for k, e in enumerate(entries):
        case.burst(1, k, e, timing=0.05, freq=0.01)

    records = {r.index: r for r in control.run(case.actions, case.detector).records}
    statuses = [records[k].status for k in range(count)]
    expected = [control.DETECTED] * 3 + [control.LATE] * 2 + [control.DETECTED] * 2 + [control.LATE]
    assert statuses == expected, "arm_lead: statuses %s" % statuses
    assert [records[k].take_cycle for k in (5, 6, 7)] == [head_take, head_take + 1, head_take + 2], \
        "arm_lead: the arm stage takes %s" % [records[k].take_cycle for k in (5, 6, 7)]
    return case


def case_rate0_short_guard():
    """The 2 Msym/s case with a guard of 256 ticks, a symbol and a half."""
    case = Case("rate0_short_guard", seed=1800, guard=256)
    case.write(REG_GUARD, case.guard)
    first = entry(2000, 0, 128, 3, offset_word(-1.65e6))
    case.load_plan([first])
    case.strobe()
    case.burst(1, 0, first, esn0=15.0, timing=0.3, freq=0.01)
    return case


DETECTION_BURSTS = 1000  # per rate, 4,000 in all
DETECTION_GUARD = {0: 512, 1: 256, 2: 128, 3: 64}  # ticks, about a symbol and a half
DETECTION_LENGTH = 128
DETECTION_EBN0 = 2.0  # dB
DETECTION_SHARD_CYCLES = 100000  # simulated cycles of bursts per shard, about


def detection_layout(rate):
    """Round spacing in ticks and the rounds of 32 apertures in each shard of one rate."""
    guard = DETECTION_GUARD[rate]
    burst = control.burst_ticks_ceil(DETECTION_LENGTH, rate)

    # Each bin alternates between two contexts, so a context must be free again two rounds on. The
    # hold is taken up to the record's due tick, which is later than any drain.
    held = control.arm_lead(rate) + 2 * guard + burst + 2 * control.REPORT_LATENCY
    spacing = max(burst + 2 * guard + 1024, control.ceil_div(held, 2) + 512)
    rounds = control.ceil_div(DETECTION_BURSTS, 32)
    count = control.ceil_div(rounds * spacing, 2 * DETECTION_SHARD_CYCLES)
    shards = [rounds // count + (k < rounds % count) for k in range(count)]
    return spacing, shards


def detection_case(name, rate, shard, empty, seed, draw_seed, modulation=0):
    """128-symbol bursts at Eb/N0 2 dB on all 32 bins at one rate, or the same plan on noise alone.

    Offsets are spread evenly over plus and minus 10% of the symbol rate and arrivals uniformly over
    plus and minus half a symbol, drawn once per rate and modulation from draw_seed, so the shards
    split one set of 1,000 bursts. Only the status counts, and the detection target is judged over
    the shards.
    """
    spacing, shards = detection_layout(rate)
    case = Case(name, seed=seed, guard=DETECTION_GUARD[rate])
    case.write(REG_GUARD, case.guard)
    first_round = sum(shards[:shard])
    count_before = 32 * first_round
    count = min(32 * shards[shard], DETECTION_BURSTS - count_before)
    entries = [entry(case.guard + 64 * (k % 32) + (k // 32) * spacing, rate, DETECTION_LENGTH, k % 32,
                     modulation=modulation) for k in range(count)]
    case.load_plan(entries)
    case.strobe()

    # the whole set's draws, of which this shard takes its own slice
    draws = np.random.default_rng(draw_seed)
    offsets = draws.permutation((np.arange(DETECTION_BURSTS) + draws.uniform(size=DETECTION_BURSTS))
                                / DETECTION_BURSTS * 0.2 - 0.1)[count_before:count_before + count]
    timings = draws.uniform(-0.5, 0.5, DETECTION_BURSTS)[count_before:count_before + count]
    esn0 = DETECTION_EBN0 + 10 * math.log10(waveform.bits_per_symbol(modulation))
    if not empty:
        for index, e in enumerate(entries):
            case.burst(1, index, e, esn0=esn0, timing=timings[index], freq=offsets[index])
    case.llr_check = "none"
    case.unchecked = {"arrival", "freq_error", "power", "esn0"}
    case.status_check = "count"
    case.packet_order = "free"
    case.model_results = False
    refused = [r.index for r in control.run(case.actions, case.detector).records
               if r.status not in (control.DETECTED, control.MISSED)]
    assert not refused, "%s: entries %s not armed" % (name, refused[:8])
    return case


def case_detection(rate, shard, empty=False):
    name = "detection_%sr%d_%d" % ("empty_" if empty else "", rate, shard)
    return detection_case(name, rate, shard, empty, seed=3000 + 100 * rate + 50 * empty + shard,
                          draw_seed=4000 + rate)


def case_capacity(name, length, seed, guard=64, short=False, rounds=6):
    """Rounds of back-to-back 16 Msym/s bursts on all 32 bins, opening in lockstep."""
    assert length >= control.LEN_MIN, "%s: %d symbols is shorter than the shortest legal length" % (name, length)
    case = Case(name, seed=seed, guard=guard, noise_rms=55.0)
    case.write(REG_GUARD, case.guard)
    rate = 3
    duration = control.burst_ticks_ceil(length, rate)
    entries = [entry(case.guard + r * duration, rate, length, bin) for r in range(rounds) for bin in range(32)]
    case.load_plan(entries)
    case.strobe()
    for index, e in enumerate(entries):
        case.burst(1, index, e, esn0=20.0, timing=0.1 * ((index % 5) - 2), freq=0.004 * ((index % 7) - 3))
    case.packet_order = "free"
    case.model_results = False

    # The rule is checked against the control model: no entry without a context within the rule,
    # and past it only entries whose carrier's burst two back still holds its context, rejected by
    # the arm stage.
    records = control.run(case.actions, case.detector).records
    refused = [r for r in records if r.status != control.DETECTED]
    assert all(r.status == control.NO_CONTEXT for r in refused), "%s: statuses %s" % (
        name, sorted({r.status for r in refused}))
    assert (len(refused) > 0) == short, "%s: %d entries find no free context" % (name, len(refused))
    assert all(r.index >= 64 and r.take_cycle is not None for r in refused), "%s: rejected early" % name
    return case


def capacity_length(guard, rate=3, search=control.SEARCH_DEFAULT):
    """Shortest whole-symbol burst whose duration covers A(r) + 2 G + DRAIN ticks, at least the shortest legal."""
    ticks = control.arm_lead(rate) + 2 * guard + control.drain_ticks(rate, search)
    return max(control.LEN_MIN, math.ceil(ticks / waveform.symbol_ticks(rate)))


def capacity_guard(length=control.LEN_MIN, rate=3, search=control.SEARCH_DEFAULT):
    """Largest guard in ticks for which back-to-back bursts of length symbols fit the capacity rule."""
    spare = control.burst_ticks_ceil(length, rate) - control.arm_lead(rate) - control.drain_ticks(rate, search)
    return spare // 2


# ARMING AND CAPACITY
def early_edge(case, rate):
    """Timing in symbols of a burst a quarter symbol inside the aperture's early edge."""
    period = waveform.symbol_ticks(rate)
    return (-case.guard + period / 4) / period


def case_arm_order():
    """Mixed rates in tick order whose arm order runs the other way.

    24 long 16 Msym/s entries hold contexts while 40 further 16 Msym/s entries share one arm tick
    and take the other 40 one per cycle. A 2 Msym/s entry later in the plan, held back in the walk
    by 30 invalid entries before it, becomes due in the middle of that run with an earlier arm
    tick, so the arm stage takes it next and the last 16 Msym/s entry finds no free context. Once
    those are released, groups of four entries at 16, 8, 4 and 2 Msym/s a few hundred ticks apart
    are armed in the reverse order, each with its burst at the early edge of its aperture.
    """
    case = Case("arm_order", seed=4100, guard=256, noise_rms=100.0)
    case.write(REG_GUARD, case.guard)
    held = [entry(2000 + 2 * k, 3, 600, k, offset_word(-0.4e6)) for k in range(24)]
    run_tick = 8000
    run = [entry(run_tick, 3, 200, k % 32, offset_word(0.4e6 * (k // 32))) for k in range(40)]
    slow_tick = run_tick - control.arm_lead(3) + control.A_MAX - 20
    invalid = [entry(slow_tick - 1, 0, control.LEN_MIN - 1, 30) for _ in range(30)]
    slow = entry(slow_tick, 0, 160, 31, offset_word(1.5e6))
    groups = []
    for g, start in enumerate((40000, 50000)):
        for k, rate in enumerate((3, 2, 1, 0)):
            groups.append(entry(start + 150 * k + 40 * g, rate, 200 + 40 * k, 2 + 8 * k + g,
                                offset_word(0.4e6 * (k - 1.5))))
    entries = held + run + invalid + [slow] + groups
    case.load_plan(entries)
    case.strobe()
    first_run, slow_index, first_group = len(held), len(held) + len(run) + len(invalid), len(entries) - len(groups)
    for k in (8, 20, 29):
        case.burst(1, first_run + k, run[k], timing=0.1, freq=0.01)
    case.burst(1, slow_index, slow, timing=early_edge(case, 0), freq=-0.02)
    for k, e in enumerate(groups):
        case.burst(1, first_group + k, e, timing=early_edge(case, e.rate), freq=0.02 * ((k % 3) - 1))

    records = {r.index: r for r in control.run(case.actions, case.detector).records}
    takes = [records[first_run + k].take_cycle for k in range(len(run))]
    assert records[slow_index].status == control.DETECTED, "arm_order: the 2 Msym/s entry"
    slow_take = records[slow_index].take_cycle
    assert takes[0] < slow_take < takes[-1], "arm_order: the 2 Msym/s entry is taken outside the run"
    assert records[first_run + len(run) - 1].status == control.NO_CONTEXT, "arm_order: the last of the run"
    for g in range(2):
        indices = [first_group + 4 * g + k for k in range(4)]
        group_takes = [records[i].take_cycle for i in indices]
        assert group_takes == sorted(group_takes, reverse=True), "arm_order: group %d taken in %s" % (g, group_takes)
        assert all(records[i].status == control.DETECTED for i in indices), "arm_order: group %d" % g
    return case


def case_arm_shared(rate):
    """64 entries on one arm tick, the last one armed checked against the model.

    The arm stage takes one entry a cycle, so the last is taken 63 cycles after the arm cycle, or
    is rejected as late if the lookahead leaves it too little time. The last one armed has its
    burst at the early edge, and an unscheduled burst 10 dB stronger on its carrier ends two
    symbols before its aperture opens, so the filter history the context starts with holds signal.
    """
    name = "arm_shared_%dm" % (2 << rate)
    case = Case(name, seed=4200 + rate, guard=256, noise_rms=100.0)
    case.write(REG_GUARD, case.guard)
    entries = [entry(3000, rate, 200 if rate == 3 else 160, 0) for _ in range(control.NUM_CTX)]
    case.load_plan(entries)
    probe = control.run(case.actions + [(case.cursor + COMMIT_MARGIN, "strobe")])
    armed = sorted((r.take_cycle, r.index) for r in probe.records if r.status == control.MISSED)
    last = armed[-1][1]

    # the last one armed and the first are alone on their carriers
    if rate == 3:
        others = [k for k in range(control.NUM_CTX) if k not in (0, last)]
        for j, k in enumerate(others):
            entries[k] = entry(3000, rate, 200, 1 + j % 30, offset_word(0.2e6 * (j // 30 - 1)))
        entries[last] = entry(3000, rate, 200, 31, offset_word(-0.3e6))
    else:
        spacing = 1.3 * waveform.symbol_rate(rate)
        for k in range(control.NUM_CTX):
            entries[k] = entry(3000, rate, 160, 4 + k // 4, offset_word(spacing * ((k % 4) - 1.5)))
    case.actions = []
    case.cursor = 16
    case.write(REG_GUARD, case.guard)
    case.load_plan(entries)
    case.strobe()
    case.burst(1, 0, entries[0], timing=0.1, freq=-0.02)
    period = waveform.symbol_ticks(rate)
    case.burst(1, last, entries[last], esn0=15.0, timing=early_edge(case, rate), freq=0.03)
    before = dataclasses.replace(entries[last], tick=0)
    before_end = entries[last].tick - case.guard - 2 * period
    case.burst(1, 1000, before, esn0=25.0, timing=(before_end - (before.length - 1) * period) / period, freq=0.03)

    records = {r.index: r for r in control.run(case.actions, case.detector).records}
    refused = [r for r in records.values() if r.status not in (control.DETECTED, control.MISSED)]
    assert all(r.status == control.LATE and r.take_cycle is not None for r in refused), "%s: refused" % name
    assert records[last].take_cycle == records[0].arm_cycle + len(armed) - 1, "%s: the last is not taken last" % name
    assert records[0].take_cycle == records[0].arm_cycle, "%s: the first waits" % name
    print("%s: %d armed, the last taken %d cycles after its arm cycle, %d rejected as late" % (
        name, len(armed), len(armed) - 1, len(refused)))
    case.spread_bursts = [(1, last, entries[last])]
    return case


def case_queue_full():
    """65 entries at 16 Msym/s inside one queue window and an 8 Msym/s entry among them.

    The 65th at 16 Msym/s is examined while the 64 before it wait and is rejected at examination.
    The 8 Msym/s entry is armed before most of them, so the last 16 Msym/s entry to be taken finds
    no free context at the arm stage.
    """
    case = Case("queue_full", seed=4300, guard=64, noise_rms=100.0)
    case.write(REG_GUARD, case.guard)
    fast = [entry(3000 + 30 * k, 3, 200, k % 32, offset_word(0.3e6 * (k // 32 - 1))) for k in range(65)]
    middle = entry(4000, 2, 200, 20, offset_word(-3.0e6))
    entries = sorted(fast + [middle], key=lambda e: e.tick)
    case.load_plan(entries)
    case.strobe()
    chosen = [entries.index(e) for e in (fast[1], fast[17], middle, fast[40], fast[63], fast[64])]
    for k in chosen:
        case.burst(1, k, entries[k], timing=0.1 * ((k % 3) - 1), freq=0.01)

    records = {r.index: r for r in control.run(case.actions, case.detector).records}
    refused = sorted(index for index, r in records.items() if r.status == control.NO_CONTEXT)
    assert refused == [64, 65], "queue_full: rejected %s" % refused
    assert records[65].take_cycle is None and records[64].take_cycle is not None, "queue_full: where rejected"
    assert records[entries.index(middle)].status == control.DETECTED, "queue_full: 8 Msym/s entry"
    return case


def case_swap_mixed():
    """A plan swap with a 16 Msym/s burst across the frame boundary and mixed rates on both sides.

    The spanning burst opens after its arm tick has passed the strobe. Entries of the new bank open
    just after the frame start at 2 and 4 Msym/s and are armed before entries of the old bank that
    open just before it at 16 and 8 Msym/s. The old bank's last entry opens on the new frame start
    and ends its walk.
    """
    case = Case("swap_mixed", seed=4400, guard=128, noise_rms=100.0)
    case.write(REG_GUARD, case.guard)
    frame_ticks = 2 * control.FRAME_LEAD
    guard = case.guard
    spanning_open = frame_ticks - 2000
    assert spanning_open - control.arm_lead(3) > control.FRAME_LEAD, "swap_mixed: armed before the strobe"
    old = [
        entry(3000, 3, 256, 4, offset_word(0.3e6)),
        entry(spanning_open + guard, 3, 400, 17, offset_word(-0.4e6)),
        entry(frame_ticks - 600 + guard, 2, 200, 9, offset_word(1.0e6)),
        entry(frame_ticks - 60 + guard, 3, 300, 12),
        entry(frame_ticks - 20 + guard, 2, 160, 25, offset_word(-1.5e6)),
        entry(frame_ticks + guard, 3, 128, 30),
    ]
    case.load_plan(old)
    first = case.strobe()
    new = [
        entry(guard + 10, 0, 160, 6, offset_word(2.0e6)),
        entry(guard + 40, 1, 200, 21, offset_word(-1.0e6)),
        entry(guard + 300, 3, 200, 14),
        entry(guard + 1200, 0, 128, 6, offset_word(-2.0e6)),
    ]
    case.load_plan(new, cycle=first + 16)
    case.strobe(first + control.FRAME_LEAD)
    for k, e in enumerate(old[:-1]):
        case.burst(1, k, e, timing=0.1 * ((k % 3) - 1), freq=0.01 * ((k % 3) - 1))
    for k, e in enumerate(new):
        case.burst(2, k, e, timing=early_edge(case, e.rate) if k < 2 else 0.1, freq=-0.01 * k)

    records = {(r.frame, r.index): r for r in control.run(case.actions, case.detector).records}
    assert records[(1, 5)].status == control.FRAME_ENDED, "swap_mixed: the old bank's last entry"
    assert all(r.status == control.DETECTED for key, r in records.items() if key != (1, 5)), "swap_mixed: statuses"
    assert records[(2, 0)].take_cycle < records[(1, 2)].take_cycle < records[(1, 3)].take_cycle, "swap_mixed: order"
    assert records[(2, 1)].take_cycle < records[(1, 4)].take_cycle, "swap_mixed: order across banks"
    return case


def case_edge_2m(name, late):
    """A 2 Msym/s burst a quarter symbol inside one aperture edge, checked field by field against the model.

    At the early edge the preamble meets the first matched-filter outputs, which need the whole filter
    history, and an unscheduled burst 10 dB stronger on the same carrier ends two symbols before the
    aperture opens, so that the history holds signal. At the late edge the max search is the longest
    the register allows.
    """
    case = Case(name, seed=2700 + late, guard=512)
    case.write(REG_GUARD, case.guard)
    if late:
        case.write(REG_SOB_SEARCH, 255)
        case.model_settings = receiver.Settings(search_steps=255)
    rate = 0
    period = waveform.symbol_ticks(rate)
    edge = (case.guard - period / 4) / period
    e = entry(6000, rate, 256, 13, offset_word(-1.2e6))
    case.load_plan([e])
    case.strobe()
    case.burst(1, 0, e, esn0=15.0, timing=edge if late else -edge, freq=0.04 if late else -0.04)
    if not late:
        # kept under an index the plan does not have, so no record expects it
        before = dataclasses.replace(e, tick=0)
        before_end = e.tick - case.guard - 2 * period
        case.burst(1, 1, before, esn0=25.0, timing=(before_end - (before.length - 1) * period) / period,
                   freq=-0.04)
    case.spread_bursts = [(1, 0, e)]
    return case


def case_all_detect_64():
    """64 carriers at 4 Msym/s, two to a bin, arriving together so that every context detects at once."""
    case = Case("all_detect_64", seed=2800, guard=256, noise_rms=60.0)
    case.write(REG_GUARD, case.guard)
    rate = 1
    spacing = 1.5 * waveform.symbol_rate(rate)
    entries = [entry(4000, rate, 256, k // 2, offset_word(spacing * ((k % 2) - 0.5)))
               for k in range(control.NUM_CTX)]
    case.load_plan(entries)
    case.strobe()
    for k, e in enumerate(entries):
        case.burst(1, k, e, esn0=20.0, timing=0.15, freq=0.03 * ((k % 5) - 2) / 2)
    case.packet_order = "free"
    case.symbol_files = True
    return case


def case_drain_worst(rate):
    """Every context detecting together at one rate with the longest max search, bursts at the late edge.

    Two entries share each of the 32 carriers, so that 64 contexts detect at 16 Msym/s as well. The
    carriers open on consecutive ticks, which places the wideband grid at every phase of the bin
    frame. The drain checker measures each latency row of the drain time on every context against
    its budget.
    """
    case = Case("drain_worst_r%d" % rate, seed=3000 + rate, guard=256, noise_rms=60.0)
    case.write(REG_GUARD, case.guard)
    case.write(REG_SOB_SEARCH, 255)
    period = waveform.symbol_ticks(rate)
    carriers = [entry(4000 + bin, rate, control.LEN_MIN, bin) for bin in range(32)]
    case.load_plan([e for e in carriers for _ in range(2)])
    case.strobe()
    late = (case.guard - period / 4) / period
    for k, e in enumerate(carriers):
        case.burst(1, 2 * k, e, esn0=20.0, timing=late, freq=0.02 * ((k % 5) - 2) / 2)

    # Each carrier's burst stands for both of its entries, and enters the input once.
    def detector(record, bursts=None):
        known = dict(case.bursts if bursts is None else bursts)
        for k in range(32):
            if (1, 2 * k) in known:
                known[(1, 2 * k + 1)] = known[(1, 2 * k)]
        return Case.detector(case, record, known)

    case.detector = detector
    contexts = sorted(r.ctx for r in control.run(case.actions, case.detector).records
                      if r.status == control.DETECTED)
    assert contexts == list(range(control.NUM_CTX)), "%s: contexts %s" % (case.name, contexts)
    case.packet_order = "free"
    case.model_results = False
    return case


def case_tbg_no_context():
    """A generated burst that no plan entry covers, after one that an entry covers.

    The first burst is checked on its context. The second starts on the same bin once that entry has
    closed. After its START two entries are armed that must not be followed: one on its bin whose
    aperture closes before the start tick, and one on another bin whose aperture spans it. The
    checker must give up at the first bin frame that reaches the start tick, with NO_CONTEXT and
    CHECK_CTX left as it was.
    """
    import corner_cases as corner

    case = corner.TbgCase("tbg_no_context", seed=4600, guard=256, noise_rms=40.0)
    case.write(REG_GUARD, case.guard)
    rate = 0
    period = waveform.symbol_ticks(rate)
    across = entry(2000, 2, 3000, 12, offset_word(-0.6e6))
    covered = entry(6000, rate, 160, 11, offset_word(0.3e6))
    before = entry(71000, 3, 128, 11, offset_word(-0.4e6))
    spanning = entry(75000, 3, 300, 14, offset_word(0.5e6))
    case.load_plan([across, covered, before, spanning])
    case.strobe()
    frame_start = case.frame_start(1)
    for index, e in ((0, across), (2, before), (3, spanning)):
        case.burst(1, index, e, esn0=18.0, timing=0.1, freq=0.01)
    case.generated_burst(1, 1, covered, timing=0.25, offset=offset_word(0.3e6 + 0.02 * 2e6), level=40,
                         start_cycle=case.strobes[0] + 16)

    # the covered burst's check has finished before the second START restarts the checker
    model = control.run(case.actions, case.detector)
    record = next(r for r in model.departures() if r.index == 1)
    close = frame_start + covered.tick + case.guard + control.burst_ticks_ceil(covered.length, rate)
    checked = (close + control.drain_ticks(rate)) // 2 + 200
    case.read(corner.REG_TBG_STATUS, corner.tbg_status_after(record.ctx), cycle=checked)

    # kept under an index the plan does not have, so no record expects it
    lone = entry(80000, rate, 200, 11, offset_word(0.3e6))
    burst = case.generated_burst(1, 99, lone, timing=0.0, offset=offset_word(0.3e6), level=40,
                                 start_cycle=checked + 16)
    first_arm = frame_start + before.tick - case.guard - control.arm_lead(3)
    assert 2 * case.cursor + 1000 < first_arm, "an entry is armed before the second START"
    before_close = before.tick + case.guard + control.burst_ticks_ceil(before.length, 3)
    assert before_close + 1000 < lone.tick - 6 * period, "the generated burst reaches the entry before it"
    assert spanning.tick - case.guard < lone.tick < spanning.tick + case.guard + 300 * waveform.symbol_ticks(3)

    start_cycle = int(burst.arrival) // 2
    case.read(corner.REG_TBG_STATUS, TBG_SENDING | TBG_CHECKING | (record.ctx << 8), cycle=start_cycle - 150)
    case.read(corner.REG_TBG_STATUS, TBG_SENDING | corner.TBG_CHECKED | TBG_NO_CONTEXT | (record.ctx << 8),
              cycle=start_cycle + 150)
    end_cycle = int(burst.arrival + (lone.length + 6) * period) // 2
    case.read(corner.REG_TBG_BITS, 0, cycle=end_cycle)
    case.read(corner.REG_TBG_ERRORS, 0)
    case.read(corner.REG_TBG_STATUS, corner.TBG_SENT | corner.TBG_CHECKED | TBG_NO_CONTEXT | (record.ctx << 8))
    case.closing_reads[REG_IRQ_STATUS] = IRQ_FRAME | corner.IRQ_TBG_CHECKED
    case.model_results = False
    return case


def case_due_tick_order():
    """Pairs of entries whose due ticks are one apart and fall in one cycle, the later tick first.

    Records due in one cycle leave in plan index order, so in each pair the entry with the lower
    index and the later tick leaves first.
    """
    case = Case("due_tick_order", seed=3100, guard=256, noise_rms=60.0)
    case.write(REG_GUARD, case.guard)
    rate = 3
    entries = []
    for pair in range(4):
        tick = 4000 + 3000 * pair
        entries.append(entry(tick + 2, rate, control.LEN_MIN, 2 * pair + 1))
        entries.append(entry(tick + 1, rate, control.LEN_MIN, 2 * pair + 9))
    case.load_plan(entries)
    case.strobe()
    for k, e in enumerate(entries):
        case.burst(1, k, e, esn0=20.0, timing=0.1, freq=0.01)
    departures = control.run(case.actions, case.detector).departures()
    due = {r.index: r.due_cycle for r in departures}
    assert all(due[2 * pair] == due[2 * pair + 1] for pair in range(4)), "%s: due cycles %s" % (case.name, due)
    case.packet_order = "free"
    case.model_results = False
    return case


def case_edge_history_2m():
    """A 2 Msym/s burst at the early edge right after a strong burst on the same carrier.

    The strong burst, which no entry schedules, ends one symbol before the aperture opens, so the
    first matched-filter outputs of the context carry its tail only if the context's filters hold
    their whole history at the open. The testbench writes the context's first outputs, and they
    are judged against the model's outputs on the same input (select_model.txt).
    """

    class HistoryCase(Case):
        def finish(self, out_dir):
            result = super().finish(out_dir)
            samples = result[1]
            planned = waveform.Burst(bin=e.bin, offset=e.offset, rate=e.rate, length=e.length, arrival=0,
                                     amplitude=0).planned_frequency()
            source = receiver.Source(samples, planned, path="channel")
            outputs = source(self.frame_start(1) + e.tick - self.guard, period, HISTORY_OUTPUTS)
            with open(os.path.join(out_dir, "select_model.txt"), "w") as f:
                for n, value in enumerate(outputs):
                    f.write("1 0 %d %.3f %.3f\n" % (n, value.real, value.imag))
            return result

    case = HistoryCase("edge_history_2m", seed=3200, guard=512)
    case.write(REG_GUARD, case.guard)
    rate = 0
    period = waveform.symbol_ticks(rate)
    edge = (case.guard - period / 4) / period
    e = entry(6000, rate, 256, 13, offset_word(-1.2e6))
    case.load_plan([e])
    case.strobe()
    case.burst(1, 0, e, esn0=15.0, timing=-edge, freq=-0.02)

    # kept under an index the plan does not have, so no record expects it
    before = dataclasses.replace(e, tick=0)
    before_end = e.tick - case.guard - period
    case.burst(1, 1, before, esn0=33.0, timing=(before_end - (before.length - 1) * period) / period, freq=0.0)
    case.model_results = False
    return case


def case_pipe_peak():
    """Eight 16 Msym/s bursts of equal timing on contexts 0 to 7, which share one loops pipe."""
    case = Case("pipe_peak", seed=2900, guard=64, noise_rms=60.0)
    case.write(REG_GUARD, case.guard)
    rate = 3
    entries = [entry(3000, rate, 1024, 4 * k + 1) for k in range(8)]
    case.load_plan(entries)
    case.strobe()
    for k, e in enumerate(entries):
        case.burst(1, k, e, esn0=20.0, timing=0.2, freq=0.025 * (k - 3.5))
    contexts = sorted(r.ctx for r in control.run(case.actions, case.detector).records)
    assert contexts == list(range(8)), "pipe_peak: contexts %s" % contexts
    case.packet_order = "free"
    case.symbol_files = True
    return case


def case_lockstep_lone():
    """24 apertures closing on one tick, a lone close six cycles later and another well after."""
    case = Case("lockstep_lone", seed=3500, guard=64, noise_rms=100.0)
    case.write(REG_GUARD, case.guard)
    rate = 3
    lockstep = [entry(3000, rate, 200, k) for k in range(24)]
    waiting = entry(3000 + 12, rate, 200, 26, offset_word(0.5e6))
    alone = entry(3000 + 800, rate, 200, 29, offset_word(-0.5e6))
    entries = lockstep + [waiting, alone]
    case.load_plan(entries)
    case.strobe()
    for k, e in enumerate(entries):
        if k % 3 == 0 or k >= 24:
            case.burst(1, k, e, timing=0.05 * ((k % 5) - 2), freq=0.01 * ((k % 3) - 1))

    case.packet_order = "free"

    # the first lone record waits for the run, the second leaves on its due cycle
    records = {r.index: r for r in control.run(case.actions, case.detector).departures()}
    assert records[24].departure > records[24].due_cycle, "lockstep_lone: the lone record does not wait"
    assert records[25].departure == records[25].due_cycle, "lockstep_lone: the last record waits"
    return case


def case_hwreset():
    """rst_n in traffic: one burst done, one being demodulated, one entry armed, then a new plan."""
    case = Case("hwreset", seed=2400, guard=128, noise_rms=60.0)
    case.write(REG_GUARD, case.guard)
    rate = 3
    period = waveform.symbol_ticks(rate)
    strobe = case.cursor + (4 * 3 + 1) * AXI_SPACING + COMMIT_MARGIN
    frame_start = 2 * strobe + control.FRAME_LEAD

    # the reset falls in the middle of the long burst, and entry 2 is armed 40 cycles before it
    done = entry(2000, rate, 128, 3, offset_word(0.4e6))
    active = entry(10000, rate, 1000, 9, offset_word(-0.6e6))
    reset_cycle = (frame_start + active.tick + int(500 * period)) // 2
    armed_open = 2 * (reset_cycle - 40) + control.arm_lead(rate)
    armed = entry(armed_open - frame_start + case.guard, rate, 128, 20)
    case.load_plan([done, active, armed])
    case.strobe(strobe)
    case.burst(1, 0, done, timing=0.2, freq=0.01)
    case.burst(1, 1, active, timing=-0.1, freq=-0.01)
    case.burst(1, 2, armed, timing=0.1, freq=0.02)
    case.reset(reset_cycle, 20)

    # reset values, a strobe with nothing committed, then a new plan
    case.read(REG_GUARD, 64)
    case.read(REG_CTRL, 0)
    case.read(REG_STATUS, 0)
    case.read(REG_FRAME, 0)
    case.read(REG_REC_SENT, 0)
    case.read(REG_OUT_PACKETS, 0)
    case.read(REG_OUT_FREE_PAGES, control.OUT_PAGES)
    case.read(REG_CTX_BUSY_LO, 0)
    case.read(REG_CTX_BUSY_HI, 0)
    case.read(REG_IRQ_STATUS, 0)
    empty_strobe = case.strobe()
    case.cursor = empty_strobe + 16
    case.write(REG_GUARD, case.guard)
    after = [entry(2000, rate, 200, 5, offset_word(0.2e6)), entry(8000, rate, 128, 12),
             entry(12000, 2, 300, 28, offset_word(-0.3e6))]
    case.load_plan(after)
    case.strobe(max(case.cursor + COMMIT_MARGIN, empty_strobe + control.FRAME_LEAD // 2))
    case.burst(2, 0, after[0], timing=-0.2, freq=0.01)
    case.burst(2, 2, after[2], timing=0.3, freq=-0.02)
    return case


def case_dpreset():
    """DATAPATH_RESET with packets queued on a stalling sink, a burst being written and an armed entry."""
    case = Case("dpreset", seed=2500, guard=128, noise_rms=60.0, sink="stalls")
    case.rec_sink = "always"
    case.write(REG_GUARD, case.guard)
    rate = 3
    period = waveform.symbol_ticks(rate)
    strobe = case.cursor + (4 * 11 + 1) * AXI_SPACING + COMMIT_MARGIN
    frame_start = 2 * strobe + control.FRAME_LEAD

    # eight bursts end together, so their packets queue behind the stalls past their records
    queued = [entry(2000 + 64 * k, rate, 1024, k, offset_word(0.1e6 * (k - 4))) for k in range(8)]
    last_close = frame_start + queued[-1].tick + case.guard + control.burst_ticks_ceil(1024, rate)
    assert_cycle = control.ceil_div(last_close + 2 * control.REPORT_LATENCY, 2) + 200
    release_cycle = assert_cycle + 300

    # a burst being written at the reset, an entry armed 40 cycles before it, one examined after it
    written = entry(20000, rate, 1500, 20, offset_word(0.3e6))
    armed_open = 2 * (assert_cycle - 40) + control.arm_lead(rate)
    armed = entry(armed_open - frame_start + case.guard, rate, 128, 24)
    later_open = 2 * (release_cycle + 2000) + control.A_MAX
    later = entry(later_open - frame_start + case.guard, rate, 128, 26)
    old = queued + [written, armed, later]
    case.load_plan(old)
    case.strobe(strobe)
    for k, e in enumerate(queued):
        case.burst(1, k, e, timing=0.05 * ((k % 5) - 2), freq=0.01 * ((k % 3) - 1))
    case.burst(1, 8, written, timing=0.1, freq=-0.01)
    case.burst(1, 9, armed, timing=-0.1, freq=0.01)
    case.burst(1, 10, later, timing=0.2, freq=0.0)
    assert frame_start + written.tick + 300 * period < 2 * assert_cycle
    assert 2 * assert_cycle < frame_start + written.tick + (written.length - 100) * period
    case.cut_packets.append((assert_cycle, 1, 8))

    # the first access follows the write that clears the reset, then a new plan for frame 2
    case.write(REG_CTRL, 1, cycle=assert_cycle)
    case.write(REG_CTRL, 0, cycle=release_cycle)

    # queued in the same cycle, so the read starts in the cycle after the write response
    case.actions.append((release_cycle, "expect_read", REG_CTRL, 0))
    case.write(REG_GUARD, case.guard)
    new = [entry(2000, rate, 200, 14, offset_word(-0.2e6)), entry(6000, rate, 128, 30)]
    case.load_plan(new)
    case.strobe()
    case.burst(2, 0, new[0], timing=0.15, freq=0.015)
    case.packet_drain = True
    case.drain_cycles_per_beat = 12
    case.model_results = False
    return case


def case_symbol_floor():
    """Noiseless bursts at every rate, 100 to 900 ADC steps, over the full offset and half a symbol
    of timing either way, for the MER floor of the loops' symbols."""
    case = Case("symbol_floor", seed=4500, guard=512, noise_rms=0.0)
    case.write(REG_GUARD, case.guard)
    lengths = {0: 192, 1: 256, 2: 384, 3: 512}
    amplitudes = 100.0 * 9.0 ** (np.arange(8) / 7)
    freqs = [-0.1, 0.1, -0.07, 0.07, -0.04, 0.04, -0.01, 0.01]
    timings = [0.5, -0.5, 0.35, -0.35, 0.2, -0.2, 0.05, -0.05]
    bursts = []
    for rate in (3, 2, 1, 0):
        order = case.rng.permutation(8)
        for k in range(8):
            bursts.append((rate, amplitudes[k], freqs[order[k]], timings[(k + 3 * rate) % 8], 4 * k + rate))

    # Strongest first, each at the earliest tick where the amplitudes on air add up to no more
    # than 1,000 ADC steps, so that no sample clips.
    spacing = 4 * case.guard
    placed = []
    for rate, amplitude, freq, timing, bin in sorted(bursts, key=lambda b: -b[1]):
        lead = int((waveform.PULSE_SPAN + 1) * waveform.symbol_ticks(rate)) + spacing
        span = int((lengths[rate] + 2 * waveform.PULSE_SPAN + 2) * waveform.symbol_ticks(rate)) + 2 * spacing
        tick = 2000 + lead
        while True:
            on_air = [p for p in placed if p[0] - p[1] < tick - lead + span and tick - lead < p[0] - p[1] + p[2]]
            if amplitude + sum(p[3] for p in on_air) <= 1000.0:
                break
            tick = min(p[0] - p[1] + p[2] for p in on_air) + lead
        placed.append((tick, lead, span, amplitude, rate, freq, timing, bin))
    placed.sort()
    entries = [entry(p[0], p[4], lengths[p[4]], p[7], offset_word(0.2e6 * ((p[7] % 8) - 4))) for p in placed]
    case.load_plan(entries)
    case.strobe()
    for index, (e, p) in enumerate(zip(entries, placed)):
        case.burst(1, index, e, timing=p[6], freq=p[5], amplitude=p[3])

    # Without noise the readings of Es/N0 stop at the symbol floor, which this case measures.
    case.unchecked = {"esn0"}
    case.packet_order = "free"
    case.symbol_files = True
    return case

CASES = {
    "rate0": lambda: case_rate(0),
    "rate1": lambda: case_rate(1),
    "rate2": lambda: case_rate(2),
    "rate3": lambda: case_rate(3),
    "multibin": case_multibin,
    "swap": case_swap,
    "rejects": case_rejects,
    "nofree": case_nofree,
    "edges": case_edges,
    "back_to_back": case_back_to_back,
    "strong_neighbour": case_strong_neighbour,
    "low_snr": case_low_snr,
    "lockstep": case_lockstep,
    "rate3_sink": case_rate3_sink,
    "datapath_reset": case_datapath_reset,
    "throughput": case_spread_throughput,
    "throughput_half": lambda: case_throughput("throughput_half", load=0.5),
    "throughput_empty": lambda: case_throughput("throughput_empty", load=0.0),
    "accuracy": case_accuracy,
    "random_plan": case_random_plan,
    "offset_isi": case_offset_isi,
    "throughput_long": case_throughput_long,
    "frame_end": case_frame_end,
    "edge_shoulder": case_edge_shoulder,
    "host_time": case_host_time,
    "host_time_base": lambda: case_host_time(load=False),
    "arm_lead": case_arm_lead,
    "rate0_short_guard": case_rate0_short_guard,
    "edge_early_2m": lambda: case_edge_2m("edge_early_2m", late=False),
    "edge_late_2m": lambda: case_edge_2m("edge_late_2m", late=True),
    "all_detect_64": case_all_detect_64,
    "pipe_peak": case_pipe_peak,
    "lockstep_lone": case_lockstep_lone,
    "hwreset": case_hwreset,
    "dpreset": case_dpreset,
    "drain_worst_r0": lambda: case_drain_worst(0),
    "drain_worst_r1": lambda: case_drain_worst(1),
    "drain_worst_r2": lambda: case_drain_worst(2),
    "drain_worst_r3": lambda: case_drain_worst(3),
    "tbg_no_context": case_tbg_no_context,
    "due_tick_order": case_due_tick_order,
    "edge_history_2m": case_edge_history_2m,
    "symbol_floor": case_symbol_floor,
}
DETECTION_CASES = []
for rate in range(4):
    for shard in range(len(detection_layout(rate)[1])):
        for empty in (False, True):
            name = "detection_%sr%d_%d" % ("empty_" if empty else "", rate, shard)
            CASES[name] = lambda rate=rate, shard=shard, empty=empty: case_detection(rate, shard, empty)
            DETECTION_CASES.append(name)

# Cases over about 500 kB of samples are written at test time into the build folder.
GENERATED = ["rate0", "multibin", "lockstep", "rate3_sink", "edges", "strong_neighbour", "datapath_reset",
             "throughput", "random_plan", "throughput_half", "throughput_empty", "accuracy",
             "offset_isi", "throughput_long", "frame_end", "edge_shoulder", "host_time", "host_time_base", "arm_lead",
             "rate0_short_guard", "hwreset", "dpreset", "low_snr",
             "edge_early_2m", "edge_late_2m", "all_detect_64", "pipe_peak", "lockstep_lone",
             "drain_worst_r0", "drain_worst_r1", "drain_worst_r2", "drain_worst_r3",
             "tbg_no_context", "due_tick_order", "edge_history_2m"] + DETECTION_CASES

# ARMING AND CAPACITY CASES
assert capacity_length(64) == control.LEN_MIN and capacity_guard() == 1260, "capacity rule figures"
CASES.update({
    "capacity_min": lambda: case_capacity("capacity_min", control.LEN_MIN, 1900),
    "capacity_min_guard": lambda: case_capacity("capacity_min_guard", control.LEN_MIN, 1910, guard=capacity_guard()),
    "capacity_short": lambda: case_capacity("capacity_short", control.LEN_MIN, 1950, guard=capacity_guard() + 1,
                                            short=True),
    "arm_order": case_arm_order,
    "arm_shared_16m": lambda: case_arm_shared(3),
    "arm_shared_2m": lambda: case_arm_shared(0),
    "queue_full": case_queue_full,
    "swap_mixed": case_swap_mixed,
})
GENERATED += ["capacity_min", "capacity_min_guard", "capacity_short", "arm_order", "arm_shared_16m", "arm_shared_2m",
              "queue_full", "swap_mixed"]
GENERATED += ["symbol_floor"]

import corner_cases  # noqa: E402,F401  adds its own cases to both lists
import modulation_cases  # noqa: E402,F401  adds its own cases to both lists
import host_cases  # noqa: E402,F401  adds its own cases to both lists
import control_cases  # noqa: E402,F401  adds its own cases to both lists
import measure_cases  # noqa: E402,F401  adds its own cases and the measurement files of the QPSK ones
import signal_cases  # noqa: E402,F401  adds its own cases to both lists


def summary(name, model):
    counts = {}
    for r in model.records:
        status = control.STATUS_NAMES[r.status]
        counts[status] = counts.get(status, 0) + 1
    print("%-10s %s" % (name, ", ".join("%s %d" % item for item in sorted(counts.items()))))


def main():
    parser = argparse.ArgumentParser(description="Without arguments every committed case is written to "
                                     "dv/tests/cases/; --case NAME --out DIR writes one case into DIR.")
    parser.add_argument("--case", choices=sorted(CASES))
    parser.add_argument("--out")
    parser.add_argument("--list-generated", action="store_true")
    args = parser.parse_args()
    if args.list_generated:
        print(" ".join(GENERATED))
        return
    if args.case:
        if not args.out:
            parser.error("--case needs --out")
        model, _, _ = CASES[args.case]().finish(args.out)
        summary(args.case, model)
        return
    root = os.path.join(os.path.dirname(os.path.abspath(__file__)), "cases")
    for name in CASES:
        if name not in GENERATED:
            model, _, _ = CASES[name]().finish(os.path.join(root, name))
            summary(name, model)


if __name__ == "__main__":
    main()
