#!/usr/bin/env python3
"""Wideband bursts at 125/48 samples per symbol with acquisition results for the loops."""
import argparse
import math

import numpy as np

import gain_settle

ROLLOFF = 0.2
PREAMBLE = 0xF63035966FCBD51F
PREAMBLE_LEN = 64
HOLD_HISTORY = 8
MF_HISTORY = 20
WINDOW_LEAD = 16  # newest window sample past an output's base sample
SPAN = 12  # symbols of transmit pulse either side
SPS = 125 / 48
RATE = 3  # 16 Msym/s
AMP = 2000.0
SAMPLE_UNITS = 98304
STEP_UNITS = 128000
TAU_UNITS = 1000
FLUSH = 24  # wideband samples fed past the last output window

# Per case: contexts as (pipe, slot), rounds, burst length, and how the bursts are drawn.
CASES = {
    # mixed levels, small and full offsets, two short feeds, a reset round
    "mixed": dict(contexts=[(0, s) for s in range(8)] + [(5, 2), (5, 6)], rounds=2, length=600, seed=77),
    # 20 dB bursts at the full offset and across it, timing anywhere in half a symbol
    "offset": dict(contexts=[(2, s) for s in range(8)] + [(6, 1), (6, 4)], rounds=2, length=800, seed=91),
    # eight contexts of one pipe with equal timing, all emitting in the same frames
    "peak": dict(contexts=[(3, s) for s in range(8)], rounds=1, length=1000, seed=5),
    # noiseless bursts with a fixed phase error and phase steps at the stage edges, one length a
    # round
    "stage_edges": dict(contexts=[(1, 3), (4, 6)], rounds=9, length=256, seed=23),
    # noiseless bursts over the full offset with exact acquisition results, for the symbol floor
    "floor": dict(contexts=[(7, s) for s in range(8)], rounds=1, length=800, seed=45),
    # the same at 16QAM
    "floor_16qam": dict(contexts=[(6, s) for s in range(8)], rounds=1, length=800, seed=47),
    # 20 dB bursts with a timing error from acquisition, one length a round
    "timing_edges": dict(contexts=[(2, 5), (6, 0)], rounds=6, length=256, seed=31),
    # every modulation at every rate, at plus and minus 10 percent offset
    "modulations": dict(contexts=[(p, s) for p in range(8) for s in range(3)], rounds=1, length=400, seed=61),
    # 16QAM bursts on the contexts of QPSK bursts 30 dB stronger
    "strong_before": dict(contexts=[(1, 1), (3, 4), (5, 7), (7, 0)], rounds=2, length=500, seed=83),
    # 20 dB bursts of the stage edge lengths, every update's carrier terms checked
    "stage_integral": dict(contexts=[(1, 3), (4, 6)], rounds=9, length=256, seed=29),
    # every length class and modulation, gains rows that differ, the table rewritten in flight
    "classes": dict(contexts=[(p, s) for p in range(6) for s in (0, 5, 6)], rounds=1, length=0, seed=19),
    # eight bursts of each modulation at Es/N0 8 dB near the planned carrier, for the gain loop's
    # settle point
    "gain_settle": dict(contexts=[(p, s) for p in range(8) for s in (1, 4, 6)], rounds=1, length=400, seed=53),
}

MODULATIONS = 3
BITS_PER_SYMBOL = [2, 3, 4]
LENGTH_CLASSES = range(7, 13)
# lengths a round of the stage and timing edge cases, every class and several remainders of
# 3 Nd / 16
EDGE_LENGTHS = [128, 235, 300, 517, 1029, 2113, 151, 4096, 259]


# GAIN SETTLE POINT
# Acquisition's amplitude is within half a dB, so the gain loop has settled well before the
# symbols that are measured.
SETTLE_ESN0 = 8.0
SETTLE_AMP_ERROR = 0.5  # dB


def switch_symbols(length):
    """First data symbols of stages 1 and 2."""
    data_symbols = length - PREAMBLE_LEN
    return 3 * data_symbols // 16, 3 * data_symbols // 4


def point(modulation, label):
    """Constellation point of a label, b0 in bit 0, at unit mean energy."""
    b = [(label >> k) & 1 for k in range(4)]
    if modulation == 0:
        re, im = 1 / math.sqrt(2), 1 / math.sqrt(2)
    elif modulation == 1:
        major, minor = math.cos(math.pi / 8), math.sin(math.pi / 8)
        re, im = (minor, major) if b[2] else (major, minor)
    else:
        re = (3 if b[2] else 1) / math.sqrt(10)
        im = (3 if b[3] else 1) / math.sqrt(10)
    return complex(re * (1 - 2 * b[0]), im * (1 - 2 * b[1]))


# GAIN STAGE EDGES
# A stage 0 carrier proportional shift of 1 and no integral gain (shift 31, which stays 31 in
# every stage), with the gain loop and quadricorrelator off. Each burst's carrier phase steps by
# STAGE_JUMP on one side of each stage edge, on the last symbol of the stage before it in even
# bursts and on the first symbol of the stage after it in odd ones. The part of the step that
# the update of that symbol takes out tells its stage.
STAGE_PHASE_ERROR = np.pi / 6
STAGE_JUMP = np.pi / 6
STAGE_TIMING = (0x0D << 16) | (0x13 << 24)
STAGE_GAINS = STAGE_TIMING | (0x1F << 8) | 0x01
STAGE_MISC = 0x1F << 16


def stage_of(symbol, length):
    """Gain stage of data symbol n."""
    first_one, first_two = switch_symbols(length)
    if symbol >= first_two:
        return 2
    if symbol >= first_one:
        return 1
    return 0


def stage_rounds(lengths):
    """Gains row of each round, used for every row of the table, and LOOP_MISC."""
    return [f"{STAGE_GAINS:x} {STAGE_MISC:x}" for _ in lengths]


def jumps_of(number, length):
    """Data symbols whose carrier phase first steps, one each side of the two edges."""
    late = number % 2
    return [edge - 1 + late for edge in switch_symbols(length)]


# TIMING STAGE EDGES
# Timing shifts of stage 0 from the row, one step apart between stages, and the carrier loop,
# gain loop and quadricorrelator at their reset settings. Acquisition leaves a tenth of a symbol
# of timing error so that the Gardner error stays large enough to tell the stages' terms apart.
TIMING_OFFSET_ERROR = 0.2  # output samples
TIMING_GAINS = (0x0E << 24) | (0x06 << 16) | (0x09 << 8) | 0x04
TIMING_MISC = 0x0006_0106


def timing_rounds(lengths):
    return [f"{TIMING_GAINS:x} {TIMING_MISC:x}" for _ in lengths]


# CARRIER TERMS
# Stage 0 carrier shifts of 2 and 5, so stages 1 and 2 take 3 and 7, then 4 and 9. The integral
# term, two steps apart between stages, is told apart from its neighbours' by any carrier error
# that is not zero.
INTEGRAL_GAINS = STAGE_TIMING | (0x05 << 8) | 0x02
INTEGRAL_MISC = 0x0006_0106


def integral_rounds(lengths):
    return [f"{INTEGRAL_GAINS:x} {INTEGRAL_MISC:x}" for _ in lengths]


# GAINS BY ROW
# Every row of the classes case differs in all four shifts, each loop kept damped.
def class_row(row):
    carrier_kp = 3 + row % 3
    carrier_ki = 2 * carrier_kp + 2 + (row // 3) % 2
    timing_kp = 6 + row % 4
    timing_ki = timing_kp + 9 + (row // 6)
    return (timing_ki << 24) | (timing_kp << 16) | (carrier_ki << 8) | carrier_kp


def rrc_pulse(t):
    """Unit-energy root raised cosine, t in symbols."""
    b = ROLLOFF
    t = np.asarray(t, dtype=float)
    out = np.empty_like(t)
    zero = np.abs(t) < 1e-9
    edge = np.abs(np.abs(t) - 1 / (4 * b)) < 1e-9
    rest = ~(zero | edge)
    x = t[rest]
    out[rest] = (np.sin(np.pi * x * (1 - b)) + 4 * b * x * np.cos(np.pi * x * (1 + b))) / (
        np.pi * x * (1 - (4 * b * x) ** 2)
    )
    out[zero] = 1 - b + 4 * b / np.pi
    out[edge] = (b / math.sqrt(2)) * (
        (1 + 2 / np.pi) * math.sin(np.pi / (4 * b)) + (1 - 2 / np.pi) * math.cos(np.pi / (4 * b))
    )
    return out


def draw(case, number, count, rng):
    """True burst parameters and their class: 2 pull-in at 30 dB, 1 at 20 dB, 0 at 10 dB, 3 and 4
    at 20 dB within and at the full offset."""
    first_round = number < count
    if case == "mixed":
        pull_in = number % count == 0
        esn0 = 30.0 if pull_in else 20.0 if number % 3 != 2 else 10.0
        span = 0.002 if first_round else 0.1
        freq = rng.uniform(-span, span)
        cls = 2 if pull_in else 1 if esn0 >= 20 else 0
    elif case == "offset":
        pull_in = False
        esn0 = 20.0
        # half the bursts exactly at plus or minus 10 percent (class 4), the rest spread over the
        # range (class 3)
        exact = number % 4 < 2
        freq = 0.1 * (1 if number % 2 == 0 else -1) if exact else rng.uniform(-0.1, 0.1)
        cls = 4 if exact else 3
    elif case == "timing_edges":
        pull_in = False
        esn0 = 20.0
        freq = rng.uniform(-0.02, 0.02)
        cls = 1
    elif case == "modulations":
        pull_in = False
        esn0 = 20.0
        freq = 0.1 * (1 if number % 2 == 0 else -1)
        cls = 5
    elif case == "strong_before":
        pull_in = False
        esn0 = 20.0 if first_round else 25.0
        freq = rng.uniform(-0.1, 0.1)
        cls = 6 if first_round else 7
    elif case == "classes":
        pull_in = False
        esn0 = 20.0
        freq = rng.uniform(-0.02, 0.02)
        cls = 8
    elif case == "gain_settle":
        pull_in = False
        esn0 = SETTLE_ESN0
        freq = rng.uniform(-0.002, 0.002)
        cls = 9
    elif case in ("stage_edges", "floor", "floor_16qam"):
        pull_in = False
        esn0 = math.inf
        freq = rng.uniform(-0.1, 0.1)
        cls = 1
    else:
        pull_in = False
        esn0 = 20.0
        freq = rng.uniform(-0.1, 0.1)
        cls = 1
    return pull_in, esn0, freq, cls


def burst_setup(case, number, count, length, rng):
    """Length, modulation, rate and amplitude factor of a burst."""
    modulation, rate, scale = 0, RATE, 1.0
    if case in ("stage_edges", "timing_edges", "stage_integral"):
        length = EDGE_LENGTHS[number // count]
    elif case == "modulations":
        modulation, rate = (number // 2) % MODULATIONS, number // (2 * MODULATIONS)
    elif case == "strong_before":
        # the first round 12 dB above the usual level, inside the matched filter's range, and the
        # second 30 dB below the first
        modulation = 0 if number < count else 2
        scale = 4.0 if number < count else 4.0 / 10 ** (30 / 20)
    elif case == "floor_16qam":
        modulation = 2
    elif case == "gain_settle":
        modulation = number % MODULATIONS
    elif case == "classes":
        modulation = number // len(LENGTH_CLASSES)
        cls = LENGTH_CLASSES[number % len(LENGTH_CLASSES)]
        length = min(4096, int(rng.integers(1 << cls, 2 << cls)))
    return length, modulation, rate, scale


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", default="mixed", choices=sorted(CASES))
    parser.add_argument("outdir")
    args = parser.parse_args()
    setup = CASES[args.case]
    rng = np.random.default_rng(setup["seed"])
    contexts = setup["contexts"] * setup["rounds"]
    count = len(setup["contexts"])
    signs = np.array([-1.0 if (PREAMBLE >> k) & 1 else 1.0 for k in range(PREAMBLE_LEN)])
    lines = [f"{len(contexts):x} {count:x}"]
    truth = []  # true symbol position past the matched filter's grid, in output samples
    lengths = []
    shared_start = int(rng.integers(200, 400))
    shared_offset = rng.uniform(-1.0, 1.0)
    shared_open = int(rng.integers(0, 16))
    for number, (pipe, slot) in enumerate(contexts):
        length, modulation, rate, scale = burst_setup(args.case, number, count, setup["length"], rng)
        if number % count == 0:
            lengths.append(length)
        outputs = 2 * length - (2 * PREAMBLE_LEN - 12)
        pull_in, esn0_db, freq, cls = draw(args.case, number, count, rng)
        phase = rng.uniform(-np.pi, np.pi)
        drift = rng.uniform(-2e-5, 2e-5)
        amp = AMP * 10 ** (rng.uniform(-2, 2) / 20)
        if args.case == "strong_before":
            amp = AMP * scale
        # true position of preamble symbol 0 in output samples, anywhere within half a symbol
        # open tick mod 16, which places select's RRC grid on the wideband samples
        if args.case == "peak":
            start, offset, open_low = shared_start, shared_offset, shared_open
        else:
            start, offset, open_low = int(rng.integers(200, 400)), rng.uniform(-1.0, 1.0), int(rng.integers(0, 16))
        # 1/768 wideband sample, (48 open + 792) / D below 16 Msym/s, as the loops take it
        phi = 48 * open_low + 24 if rate == 3 else (48 * open_low + 792) >> (3 - rate)

        # acquisition estimates with errors about three times their rms
        est_phase = phase + rng.uniform(-0.15, 0.15)
        est_freq = freq + rng.uniform(-0.0006, 0.0006)
        est_offset = offset + rng.uniform(-0.08, 0.08)
        est_amp = amp * 10 ** (rng.uniform(-1, 1) / 20)
        if pull_in:
            est_phase = phase + 0.2
            est_freq = freq + 0.0006
            est_offset = offset + 0.3
        if args.case == "peak":
            est_offset = offset
        if args.case == "stage_edges":
            drift = 0.0
            est_phase = phase + STAGE_PHASE_ERROR * (1 if number % 2 == 0 else -1)
            est_freq = freq
            est_offset = offset
            est_amp = amp
        if args.case == "timing_edges":
            est_offset = offset + TIMING_OFFSET_ERROR * (1 if number % 2 == 0 else -1)
        if args.case == "gain_settle":
            est_phase = phase + rng.uniform(-0.1, 0.1)
            est_freq = freq + rng.uniform(-0.0003, 0.0003)
            est_offset = offset + rng.uniform(-0.05, 0.05)
            est_amp = amp * 10 ** (rng.uniform(-SETTLE_AMP_ERROR, SETTLE_AMP_ERROR) / 20)
        if args.case in ("floor", "floor_16qam"):
            drift = 0.0
            est_phase = phase
            est_freq = freq
            est_offset = offset
            est_amp = amp
        tau = int(round(est_offset * 128))
        truth.append(f"{pipe * 8 + slot} {offset - tau / 128:.9f}")

        # wideband samples the hold gives, from the first one the filter needs
        first = (start + 2 * PREAMBLE_LEN - HOLD_HISTORY) * 125 // 96 - MF_HISTORY
        last_pos = (start + 2 * PREAMBLE_LEN - HOLD_HISTORY + outputs - 1) * STEP_UNITS + tau * TAU_UNITS
        last_pos += phi * (SAMPLE_UNITS // 768)
        feed = last_pos // SAMPLE_UNITS + WINDOW_LEAD + FLUSH - first + 1
        m = first + np.arange(feed)

        labels = rng.integers(0, 1 << BITS_PER_SYMBOL[modulation], length - PREAMBLE_LEN)
        data = np.array([point(modulation, int(label)) for label in labels])
        jumps = jumps_of(number, length) if args.case == "stage_edges" else []
        for k, jump in enumerate(jumps):
            data[jump:] *= np.exp(1j * STAGE_JUMP * (1 if k % 2 == 0 else -1))
        symbols = np.concatenate([signs * (1 + 1j) / math.sqrt(2), data])
        ref = (start + offset) * 125 / 96 + phi / 768  # preamble symbol 0 in wideband samples
        t = (m - ref) / SPS / (1 + drift)  # symbols since preamble symbol 0
        near = np.round(t).astype(int)
        x = np.zeros(len(t), dtype=complex)
        for shift in range(-SPAN, SPAN + 1):
            k = near + shift
            ok = (k >= 0) & (k < length)
            x[ok] += symbols[k[ok]] * rrc_pulse(t[ok] - k[ok])
        # Es/N0 after a matched filter, white noise at the wideband rate
        sigma = 0.0 if math.isinf(esn0_db) else amp * math.sqrt(SPS / 10 ** (esn0_db / 10))
        noise = sigma * (rng.standard_normal(len(t)) + 1j * rng.standard_normal(len(t))) / math.sqrt(2)
        # the carrier turns freq cycles per symbol
        x = amp * np.exp(1j * (phase + 2 * np.pi * freq * (m - ref) / SPS)) * x + noise

        gain = 512 / est_amp
        exponent = math.floor(math.log2(gain))
        mant = min(4095, round(gain / 2**exponent * 2048))
        acq_phase = round(est_phase / (2 * np.pi) * 65536) % 65536
        acq_freq = round(est_freq / 2 * 2**32)
        d = 8 >> rate
        report = round(freq / 2 * 2**32 * 6 / (125 * d))
        report_tol = round(0.0005 / 2 * 2**32 * 6 / (125 * d))  # 0.05 percent of the symbol rate
        ctx = pipe * 8 + slot
        jump_fields = (jumps + [length, length])[:2]  # the length for none
        head = [ctx, start, tau & 0x1FF, acq_phase, acq_freq & 0xFFFFFFFF, mant, exponent & 0x3F]
        head += [report & 0xFFFFFFFF, report_tol, cls, first, feed, open_low]
        head += [length, modulation, rate] + jump_fields
        lines.append(" ".join(f"{v:x}" for v in head))
        re = np.clip(np.round(x.real), -(1 << 17), (1 << 17) - 1).astype(int)
        im = np.clip(np.round(x.imag), -(1 << 17), (1 << 17) - 1).astype(int)
        lines.append(" ".join(f"{(a & 0x3FFFF):x} {(b & 0x3FFFF):x}" for a, b in zip(re, im)))
        lines.append(" ".join(f"{b:x}" for b in labels))
    with open(f"{args.outdir}/bursts.txt", "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(f"{args.outdir}/truth.txt", "w") as handle:
        handle.write("\n".join(truth) + "\n")
    if args.case == "stage_edges":
        with open(f"{args.outdir}/stages.txt", "w") as handle:
            handle.write("\n".join(stage_rounds(lengths)) + "\n")
    if args.case == "timing_edges":
        with open(f"{args.outdir}/stages.txt", "w") as handle:
            handle.write("\n".join(timing_rounds(lengths)) + "\n")
    if args.case == "stage_integral":
        with open(f"{args.outdir}/stages.txt", "w") as handle:
            handle.write("\n".join(integral_rounds(lengths)) + "\n")
    if args.case == "classes":
        rows = [class_row(r) for r in range(MODULATIONS * len(LENGTH_CLASSES))]
        with open(f"{args.outdir}/stages.txt", "w") as handle:
            handle.write(" ".join(f"{w:x}" for w in rows) + f" {TIMING_MISC:x}\n")
    if args.case == "gain_settle":
        with open(f"{args.outdir}/settle.txt", "w") as handle:
            for modulation in range(MODULATIONS):
                _, energy = gain_settle.settle(modulation, SETTLE_ESN0)
                handle.write(f"{10 * math.log10(energy):.4f}\n")
    print(f"{args.case}: {len(contexts)} bursts of {sorted(set(lengths))} symbols")


if __name__ == "__main__":
    main()
