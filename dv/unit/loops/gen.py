#!/usr/bin/env python3
"""Wideband QPSK bursts at 125/48 samples per symbol with acquisition results for the loops."""
import argparse
import math

import numpy as np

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
    # noiseless bursts with a fixed phase error, one gain setting per round
    "stage_edges": dict(contexts=[(1, 3), (4, 6)], rounds=9, length=256, seed=23),
    # noiseless bursts over the full offset with exact acquisition results, for the symbol floor
    "floor": dict(contexts=[(7, s) for s in range(8)], rounds=1, length=800, seed=45),
    # 20 dB bursts with a timing error from acquisition, timing gains that differ by stage
    "timing_edges": dict(contexts=[(2, 5), (6, 0)], rounds=6, length=256, seed=31),
}

# GAIN STAGE EDGES
# In each round one stage carries a carrier proportional gain of one (shift 0) and the others
# none (shift 31), with the same timing gains everywhere and the gain loop and quadricorrelator
# off. The phase error then holds still until the update of the first symbol of the gained
# stage, which the next symbol shows.
STAGE_PHASE_ERROR = np.pi / 6
STAGE_TIMING = (0x0D << 16) | (0x13 << 24)
STAGE_ON = STAGE_TIMING | (0x1F << 8)
STAGE_OFF = STAGE_ON | 0x1F
STAGE_MISC = 0x1F << 16
# first symbols of stages 1 and 2, and the stage that carries the gain
STAGE_ROUNDS = [
    (20, 90, 1),
    (20, 90, 2),
    (0, 50, 1),
    (0, 0, 2),
    (0, 0, 1),
    (60, 60, 1),
    (60, 60, 2),
    (40, 120, 0),
    (30, 4095, 2),
]


def stage_of(symbol, first_one, first_two):
    """Gain stage of data symbol n under LOOP_STAGE_SYMBOLS."""
    if symbol >= first_two:
        return 2
    if symbol >= first_one:
        return 1
    return 0


def stage_rounds(length):
    """Register words of each round and the first data symbol whose phase error the gained stage
    moves, -1 for none."""
    data_symbols = length - PREAMBLE_LEN
    rows = []
    for first_one, first_two, gained in STAGE_ROUNDS:
        words = [STAGE_ON if s == gained else STAGE_OFF for s in range(3)]
        gained_symbols = [n for n in range(data_symbols) if stage_of(n, first_one, first_two) == gained]
        moved = gained_symbols[0] + 1 if gained_symbols and gained_symbols[0] + 1 < data_symbols else -1
        symbols = (first_two << 16) | first_one
        rows.append(f"{symbols:x} {words[0]:x} {words[1]:x} {words[2]:x} {STAGE_MISC:x} {moved}")
    return rows


# TIMING STAGE EDGES
# Every stage has timing shifts of its own, three steps apart, and the carrier loop, gain loop and
# quadricorrelator run at their reset settings. Acquisition leaves a tenth of a symbol of timing
# error so that the Gardner error stays large enough to tell the stages' terms apart.
TIMING_OFFSET_ERROR = 0.2  # output samples
TIMING_WORDS = [
    (0x0E << 24) | (0x06 << 16) | (0x09 << 8) | 0x04,
    (0x11 << 24) | (0x09 << 16) | (0x0B << 8) | 0x05,
    (0x14 << 24) | (0x0C << 16) | (0x0D << 8) | 0x06,
]
TIMING_MISC = 0x0006_0106
# first symbols of stages 1 and 2
TIMING_ROUNDS = [
    (20, 90),
    (45, 131),
    (60, 60),
    (0, 70),
    (33, 4095),
    (100, 101),
]


def timing_rounds():
    """Register words of each round, in the stage edge file's format with no phase move."""
    rows = []
    for first_one, first_two in TIMING_ROUNDS:
        symbols = (first_two << 16) | first_one
        words = " ".join(f"{w:x}" for w in TIMING_WORDS)
        rows.append(f"{symbols:x} {words} {TIMING_MISC:x} -1")
    return rows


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
    elif case in ("stage_edges", "floor"):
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", default="mixed", choices=sorted(CASES))
    parser.add_argument("outdir")
    args = parser.parse_args()
    setup = CASES[args.case]
    rng = np.random.default_rng(setup["seed"])
    length = setup["length"]
    contexts = setup["contexts"] * setup["rounds"]
    count = len(setup["contexts"])
    signs = np.array([-1.0 if (PREAMBLE >> k) & 1 else 1.0 for k in range(PREAMBLE_LEN)])
    outputs = 2 * length - (2 * PREAMBLE_LEN - 12)
    lines = [f"{len(contexts):x} {length:x} {count:x}"]
    shared_start = int(rng.integers(200, 400))
    shared_offset = rng.uniform(-1.0, 1.0)
    shared_open = int(rng.integers(0, 16))
    for number, (pipe, slot) in enumerate(contexts):
        pull_in, esn0_db, freq, cls = draw(args.case, number, count, rng)
        phase = rng.uniform(-np.pi, np.pi)
        drift = rng.uniform(-2e-5, 2e-5)
        amp = AMP * 10 ** (rng.uniform(-2, 2) / 20)
        # true position of preamble symbol 0 in output samples, anywhere within half a symbol
        # open tick mod 16, which places select's RRC grid on the wideband samples
        if args.case == "peak":
            start, offset, open_low = shared_start, shared_offset, shared_open
        else:
            start, offset, open_low = int(rng.integers(200, 400)), rng.uniform(-1.0, 1.0), int(rng.integers(0, 16))
        phi = 48 * open_low + 24  # 1/768 wideband sample, at 16 Msym/s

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
        if args.case == "floor":
            drift = 0.0
            est_phase = phase
            est_freq = freq
            est_offset = offset
            est_amp = amp
        tau = int(round(est_offset * 128))

        # wideband samples the hold gives, from the first one the filter needs
        first = (start + 2 * PREAMBLE_LEN - HOLD_HISTORY) * 125 // 96 - MF_HISTORY
        last_pos = (start + 2 * PREAMBLE_LEN - HOLD_HISTORY + outputs - 1) * STEP_UNITS + tau * TAU_UNITS
        last_pos += phi * (SAMPLE_UNITS // 768)
        feed = last_pos // SAMPLE_UNITS + WINDOW_LEAD + FLUSH - first + 1
        m = first + np.arange(feed)

        data_bits = rng.integers(0, 4, length - PREAMBLE_LEN)
        data = ((1 - 2 * (data_bits & 1)) + 1j * (1 - 2 * (data_bits >> 1))) / math.sqrt(2)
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
        d = 8 >> RATE
        report = round(freq / 2 * 2**32 * 6 / (125 * d))
        report_tol = round(0.0005 / 2 * 2**32 * 6 / (125 * d))  # 0.05 percent of the symbol rate
        ctx = pipe * 8 + slot
        head = [ctx, start, tau & 0x1FF, acq_phase, acq_freq & 0xFFFFFFFF, mant, exponent & 0x3F]
        head += [report & 0xFFFFFFFF, report_tol, cls, first, feed, open_low]
        lines.append(" ".join(f"{v:x}" for v in head))
        re = np.clip(np.round(x.real), -(1 << 17), (1 << 17) - 1).astype(int)
        im = np.clip(np.round(x.imag), -(1 << 17), (1 << 17) - 1).astype(int)
        lines.append(" ".join(f"{(a & 0x3FFFF):x} {(b & 0x3FFFF):x}" for a, b in zip(re, im)))
        lines.append(" ".join(f"{b:x}" for b in data_bits))
    with open(f"{args.outdir}/bursts.txt", "w") as handle:
        handle.write("\n".join(lines) + "\n")
    if args.case == "stage_edges":
        with open(f"{args.outdir}/stages.txt", "w") as handle:
            handle.write("\n".join(stage_rounds(length)) + "\n")
    if args.case == "timing_edges":
        with open(f"{args.outdir}/stages.txt", "w") as handle:
            handle.write("\n".join(timing_rounds()) + "\n")
    print(f"{args.case}: {len(contexts)} bursts of {length} symbols")


if __name__ == "__main__":
    main()
