#!/usr/bin/env python3
import os
import sys

import numpy as np

import sob_model as model

SEED = 20261220
PREAMBLE = 0xF63035966FCBD51F
# thresholds and max-search length of each round, written between rounds
ROUND_CONFIG = [
    (round(0.20 * 32768), round(0.30 * 32768), 6),
    (round(0.15 * 32768), round(0.35 * 32768), 3),
    (round(0.20 * 32768), round(0.30 * 32768), 6),
    (round(0.25 * 32768), round(0.30 * 32768), 12),
]
NOISE_RMS = 300.0
ROLLOFF = 0.2
PIPES = 8
SLOTS = 8
ROUNDS = 4
RESET_ROUND = 2  # reset in the middle of this round's feed
RESET_CYCLES = 2
UNARMED_CONTEXTS = 64  # fed after the last reset and never armed
DATA_SYMBOLS = 80
# offset and timing sweep: Es/N0 10 dB and Eb/N0 2 dB on QPSK
SWEEP_ESN0_DB = (10.0, 2.0 + 10 * np.log10(2))
SWEEP_CASES = 40  # per Es/N0, the first two at exactly -10% and +10%
# The start index may miss the true arrival by half a sample of grid plus three times the
# timing bound at Eb/N0 2 dB (0.03 symbol RMS), and the cell the true offset by half a cell plus
# three times the frequency bound (0.06 cell RMS); both are rounded up.
START_TOLERANCE = 1.0  # samples
CELL_TOLERANCE = 1.0  # cells of Rs / 128
# The acquisition sums under the nearest hypothesis keep at least this share of 64 times the
# symbol amplitude: worst residual segment loss 0.86, timing loss 0.90 at a quarter symbol,
# pulse loss 0.93 at 10% offset, less four times the noise of the sum at Eb/N0 2 dB (0.07).
SUM_GAIN_MIN = 0.44


def raised_cosine(t):
    t = np.asarray(t, dtype=float)
    out = np.sinc(t) * np.cos(np.pi * ROLLOFF * t)
    denom = 1.0 - (2.0 * ROLLOFF * t) ** 2
    edge = np.abs(denom) < 1e-9
    out = np.where(edge, np.pi / 4 * np.sinc(1 / (2 * ROLLOFF)), out / np.where(edge, 1.0, denom))
    return out


def root_raised_cosine(span, sps):
    t = np.arange(-span * sps, span * sps + 1) / sps
    out = np.zeros_like(t)
    for i, tt in enumerate(t):
        if abs(tt) < 1e-12:
            out[i] = 1 - ROLLOFF + 4 * ROLLOFF / np.pi
        elif abs(abs(4 * ROLLOFF * tt) - 1) < 1e-9:
            out[i] = ROLLOFF / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * ROLLOFF)) +
                                             (1 - 2 / np.pi) * np.cos(np.pi / (4 * ROLLOFF)))
        else:
            out[i] = (np.sin(np.pi * tt * (1 - ROLLOFF)) + 4 * ROLLOFF * tt *
                      np.cos(np.pi * tt * (1 + ROLLOFF))) / (np.pi * tt * (1 - (4 * ROLLOFF * tt) ** 2))
    return out / np.sqrt(np.sum(out ** 2))


def noise(rng, count, rms):
    taps = root_raised_cosine(8, 2)
    white = rng.normal(size=count + len(taps)) + 1j * rng.normal(size=count + len(taps))
    shaped = np.convolve(white, taps, mode="valid")[:count]
    return shaped * rms / np.sqrt(np.mean(np.abs(shaped) ** 2))


def burst(rng, count, arrival, amplitude, offset, phase):
    """Matched-filter output at two samples per symbol, preamble symbol 0 at sample arrival."""
    signs = model.preamble_signs(PREAMBLE)
    data = (rng.choice([-1, 1], DATA_SYMBOLS) + 1j * rng.choice([-1, 1], DATA_SYMBOLS)) / np.sqrt(2)
    symbols = np.concatenate([signs * (1 + 1j) / np.sqrt(2), data]) * amplitude
    t = (np.arange(count) - arrival) / 2.0
    out = np.zeros(count, dtype=complex)
    for k, symbol in enumerate(symbols):
        near = np.abs(t - k) < 12
        out[near] += symbol * raised_cosine(t[near] - k)
    return out * np.exp(1j * (2 * np.pi * offset * t + phase))


def exponents(x):
    """Block-floating exponent that puts the tracked RMS near 32 in the stored mantissa."""
    out = np.zeros(len(x), dtype=np.int64)
    tracked = NOISE_RMS ** 2
    for n, value in enumerate(x):
        rms = np.sqrt(tracked)
        shift = int(np.ceil(np.log2(max(rms, 1.0) / 32.0)))
        out[n] = int(np.clip(model.EXP_MAX - shift, 0, model.EXP_MAX))
        tracked += (abs(value) ** 2 - tracked) / 8.0
    return out


def make_case(rng, kind, guard, rate, **options):
    last = model.last_step(guard, rate)
    length = last + model.WINDOW_LEN + 40
    x = noise(rng, length, NOISE_RMS)
    level_db = options.get("snr_db", 10.0)
    amplitude = NOISE_RMS * 10 ** (level_db / 20)
    arrival = options.get("arrival")
    if kind != "noise":
        x = x + burst(rng, length, arrival, amplitude, options.get("offset", 0.0),
                      rng.uniform(0, 2 * np.pi))
    if kind == "after_strong":
        # tail of a burst 30 dB up, ending just before the weak burst
        strong = NOISE_RMS * 10 ** (30 / 20)
        tail = burst(rng, length, arrival - 2 * (model.PREAMBLE_LEN + DATA_SYMBOLS) - 8, strong,
                     0.03, 0.4)
        x = x + tail
    re = np.clip(np.round(x.real), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(x.imag), -32768, 32767).astype(np.int64)
    return {
        "kind": kind,
        "guard": guard,
        "rate": rate,
        "length": length,
        "re": re,
        "im": im,
        "exp": exponents(re + 1j * im),
        "arrival": arrival,
        "offset": options.get("offset", 0.0),
        "snr_db": level_db,
        "amplitude": amplitude,
        "physical": options.get("physical"),
    }


def full_scale_case(rng, arrival):
    """On-time samples at the corners of full scale, each turned to add up in the h = +1 sums.

    The sums of twiddled terms then come near their bound, over 2^32 before rounding.
    """
    case = make_case(rng, "noise", 1000, 3, physical=None)
    case["kind"] = "full_scale"
    signs = model.preamble_signs(PREAMBLE)
    for symbol in range(model.PREAMBLE_LEN):
        offset = symbol % 8
        weight_re = 1 if model.COS[offset] >= 0 else -1
        weight_im = 1 if model.SIN[offset] >= 0 else -1
        n = arrival + 2 * symbol
        case["re"][n] = 32767 if signs[symbol] * weight_re > 0 else -32768
        case["im"][n] = 32767 if signs[symbol] * weight_im > 0 else -32768
        case["re"][n + 1] = case["re"][n]
        case["im"][n + 1] = case["im"][n]
    for n in range(arrival):
        case["re"][n] = 32767 if n % 2 else -32768
        case["im"][n] = -case["re"][n] - 1
    case["exp"] = exponents(case["re"] + 1j * case["im"])
    return case


def scenarios(rng):
    cases = []
    # full-scale windows that drive the twiddled sums to their bound
    for arrival in (40, 64):
        cases.append(full_scale_case(rng, arrival))
    # offsets across plus and minus 10% of the symbol rate
    for offset in (-0.10, -0.08, -0.05, -0.03, 0.0, 0.02, 0.04, 0.06, 0.09, 0.10):
        for arrival in (20, 61):
            cases.append(make_case(rng, "offset", 1000, 3, arrival=arrival, offset=offset,
                                   physical=True))
    # aperture edges at two rates: on the edges and half a symbol outside
    for guard, rate in ((1000, 3), (1500, 1)):
        last = model.last_step(guard, rate)
        for arrival, inside in ((0, True), (last, True), (-1, False), (last + 1, False)):
            cases.append(make_case(rng, "edge", guard, rate, arrival=arrival, offset=0.01,
                                   snr_db=14.0, physical=inside))
    # level steps
    for level in (20.0, 30.0):
        for arrival in (30, 70):
            cases.append(make_case(rng, "level", 1000, 3, arrival=arrival, offset=-0.04,
                                   snr_db=level, physical=True))
    for arrival in (40, 80):
        cases.append(make_case(rng, "after_strong", 1000, 3, arrival=arrival, offset=0.05,
                               snr_db=10.0, physical=True))
    # offsets over the whole range and timing over plus and minus half a symbol
    for esn0_db in SWEEP_ESN0_DB:
        offsets = [-0.1, 0.1] + list(rng.uniform(-0.1, 0.1, SWEEP_CASES - 2))
        for offset in offsets:
            arrival = float(rng.integers(10, 70) + rng.uniform(-1.0, 1.0))
            cases.append(make_case(rng, "sweep", 1000, 3, arrival=arrival, offset=float(offset),
                                   snr_db=esn0_db, physical=True))
    # noise only
    while len(cases) < PIPES * SLOTS * (ROUNDS - 1):
        cases.append(make_case(rng, "noise", int(rng.integers(600, 1400)), int(rng.integers(2, 4)),
                               physical=False))
    order = rng.permutation(len(cases))
    cases = [cases[i] for i in order]

    # the round cut by the reset
    cut = []
    for offset in np.linspace(-0.1, 0.1, 16):
        cut.append(make_case(rng, "offset", 1000, 3, arrival=int(rng.integers(0, 20)),
                             offset=offset, physical=True))
    while len(cut) < PIPES * SLOTS:
        cut.append(make_case(rng, "noise", 1000, 3, physical=False))
    order = rng.permutation(len(cut))
    cut = [cut[i] for i in order]
    start = RESET_ROUND * PIPES * SLOTS
    return cases[:start] + cut + cases[start:]


def main():
    outdir = sys.argv[-1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(SEED)
    cases = scenarios(rng)

    events = []
    expect = []
    summary = {"detected": 0, "false": 0, "missed_physical": 0, "wrong_position": 0,
               "wrong_cell": 0, "weak_sums": 0, "sweep_checked": 0, "sweep_far_hypothesis": 0}
    sweep_gains = []
    cycle = 10
    for round_index in range(ROUNDS):
        batch = cases[round_index * PIPES * SLOTS:(round_index + 1) * PIPES * SLOTS]
        low, high, search_steps = ROUND_CONFIG[round_index]
        start = cycle
        events.append((start, "C", low, high, search_steps))
        for ctx, case in enumerate(batch):
            events.append((start + ctx, "A", ctx, case["guard"], case["rate"]))
        feed_start = start + PIPES * SLOTS + 16
        finish = feed_start
        for ctx, case in enumerate(batch):
            pipe, slot = ctx // SLOTS, ctx % SLOTS
            for n in range(case["length"]):
                when = feed_start + SLOTS * n + slot
                events.append((when, "S", pipe, ctx, n, int(n == case["length"] - 1),
                               int(case["exp"][n]), int(case["re"][n]), int(case["im"][n])))
                finish = max(finish, when)
            result = model.steps(case["re"], case["im"], case["exp"], PREAMBLE)
            detected, start_index, step = model.decide(result, case["guard"], case["rate"], low,
                                                       high, search_steps, case["length"])
            key = round_index * PIPES * SLOTS + ctx
            expect.append("O %d %d %d %d" % (key, ctx, int(detected), start_index))
            if detected:
                summary["detected"] += 1
                hyp = model.nearest_hypothesis(model.cell_of(int(result["position"][step]))) + 1
                on_re, on_im = result["on"][hyp]
                mid_re, mid_im = result["mid"][hyp]
                on = [v for pair in zip(on_re[step], on_im[step]) for v in pair]
                mid = [v for pair in zip(mid_re[step], mid_im[step]) for v in pair]
                metric = min(65535, (int(result["power"][step]) << 10) // int(result["energy"][step]))
                expect.append("Q %d %d %d %d %d %d %s" % (
                    key, ctx, start_index, model.cell_of(int(result["position"][step])),
                    int(result["energy"][step]), metric, " ".join(str(int(v)) for v in on + mid)))
            # the model itself must find what was sent
            if round_index == RESET_ROUND:
                continue
            if case["physical"] is True and not detected:
                summary["missed_physical"] += 1
                print("model missed", case["kind"], case["arrival"], file=sys.stderr)
            limit = START_TOLERANCE if case["kind"] == "sweep" else 1
            if case["physical"] is True and detected and abs(start_index - case["arrival"]) > limit:
                summary["wrong_position"] += 1
                print("model misplaced", case["kind"], case["arrival"], start_index, file=sys.stderr)
            if case["kind"] == "sweep" and detected:
                summary["sweep_checked"] += 1
                cell = model.cell_of(int(result["position"][step]))
                if abs(cell - case["offset"] * 128) > CELL_TOLERANCE:
                    summary["wrong_cell"] += 1
                    print("model cell", cell, "for offset", case["offset"], file=sys.stderr)
                hyp = model.nearest_hypothesis(cell)
                summary["sweep_far_hypothesis"] += hyp != 0
                on_re, on_im = result["on"][hyp + 1]
                seg_on = on_re[step] + 1j * on_im[step]
                residual = cell - 8 * hyp
                coherent = abs(np.sum(seg_on * np.exp(-2j * np.pi * residual * np.arange(8) / 16)))
                gain = coherent / (64 * case["amplitude"])
                sweep_gains.append(gain)
                if gain < SUM_GAIN_MIN:
                    summary["weak_sums"] += 1
                    print("weak sums", gain, case["offset"], case["snr_db"], file=sys.stderr)
            if case["physical"] is False and detected:
                summary["false"] += 1
                print("model false detection", case["kind"], case["arrival"], file=sys.stderr)
        if round_index == RESET_ROUND:
            # the next round arms in the first cycle after the reset ends
            reset = feed_start + SLOTS * 150
            events[:] = [e for e in events if not (e[1] == "S" and e[0] >= reset)]
            events.append((reset, "X", RESET_CYCLES))
            for ctx in range(PIPES * SLOTS):
                expect.append("I %d %d" % (round_index * PIPES * SLOTS + ctx, ctx))
            cycle = reset + RESET_CYCLES
            continue
        release = finish + 400
        for ctx in range(PIPES * SLOTS):
            events.append((release + ctx, "R", ctx))
        cycle = release + PIPES * SLOTS + 20

    # SAMPLES OF CONTEXTS NEVER ARMED SINCE A RESET
    # The testbench drives feeds that outlive a reset, with a burst in each, and arms nothing.
    # No outcome and no sums may follow.
    reset = cycle
    events.append((reset, "X", RESET_CYCLES))
    events.append((reset, "N"))
    feed_start = reset + RESET_CYCLES + 16
    finish = feed_start
    for ctx in range(UNARMED_CONTEXTS):
        case = make_case(rng, "offset", 1000, 3, arrival=int(rng.integers(0, 40)),
                         offset=float(rng.uniform(-0.1, 0.1)), snr_db=20.0, physical=False)
        pipe, slot = ctx // SLOTS, ctx % SLOTS
        for n in range(case["length"]):
            when = feed_start + SLOTS * n + slot
            events.append((when, "S", pipe, ctx, n, int(n == case["length"] - 1),
                           int(case["exp"][n]), int(case["re"][n]), int(case["im"][n])))
            finish = max(finish, when)
    cycle = finish + 400

    events.sort(key=lambda e: (e[0], "XNCASR".index(e[1])))
    with open(os.path.join(outdir, "config.txt"), "w") as handle:
        handle.write("%x %d\n" % (PREAMBLE, cycle + 100))
    with open(os.path.join(outdir, "events.txt"), "w") as handle:
        for event in events:
            handle.write(" ".join(str(v) for v in (event[1], event[0]) + event[2:]) + "\n")
    with open(os.path.join(outdir, "expect.txt"), "w") as handle:
        handle.write("%d\n" % len([e for e in expect if e[0] == "O"]))
        handle.write("\n".join(expect) + "\n")
    print(summary)
    print("sweep sum gain: min %.3f mean %.3f" % (min(sweep_gains), float(np.mean(sweep_gains))))
    if summary["sweep_checked"] < 2 * SWEEP_CASES - 4 or summary["sweep_far_hypothesis"] == 0:
        sys.exit("too few sweep cases detected or none under an offset hypothesis")
    if (summary["missed_physical"] or summary["false"] or summary["wrong_position"] or
            summary["wrong_cell"] or summary["weak_sums"]):
        sys.exit("the model disagrees with the stimulus it was given")


if __name__ == "__main__":
    main()
