#!/usr/bin/env python3
"""Stimulus and expected LLRs and Es/N0 for the demapper test.

Every LLR and Es/N0 reading has two expectations: the exact value of the
Interface specification's forms (max-log over the constellation, Es/N0 over
the nearest points), which the reading must meet within one step, and the
rounding rule of Unit interfaces (Demapper), which it must meet exactly.
"""

import cmath
import math
import pathlib
import sys

import mpmath
import numpy as np

SYM_ONE = 512
SYM_MAX = 2047
SYM_MIN = -2048
LLR_MAX = 31
NUM_CTX = 64
QPSK, PSK8, QAM16 = 0, 1, 2
BITS = {QPSK: 2, PSK8: 3, QAM16: 4}
NAMES = {QPSK: "QPSK", PSK8: "8PSK", QAM16: "16QAM"}

mpmath.mp.dps = 60


# CONSTELLATIONS (Interface specification, Modulations)
def constellation(mod):
    """Points at unit mean energy with their labels b0, b1, ..."""
    points = []
    if mod == QPSK:
        for b0 in (0, 1):
            for b1 in (0, 1):
                points.append((complex(1 - 2 * b0, 1 - 2 * b1) / math.sqrt(2), (b0, b1)))
    elif mod == PSK8:
        labels = ["000", "001", "101", "100", "110", "111", "011", "010"]
        for k, label in enumerate(labels):
            points.append((cmath.exp(1j * (math.pi / 8 + k * math.pi / 4)),
                           tuple(int(c) for c in label)))
    else:
        for a in (-3, -1, 1, 3):
            for c in (-3, -1, 1, 3):
                bits = (int(a < 0), int(c < 0), int(abs(a) == 3), int(abs(c) == 3))
                points.append((complex(a, c) / math.sqrt(10), bits))
    return points


POINTS = {mod: constellation(mod) for mod in (QPSK, PSK8, QAM16)}


def exact_point(mod, bits):
    """The same point to 60 digits."""
    if mod == QPSK:
        return mpmath.mpc(1 - 2 * bits[0], 1 - 2 * bits[1]) / mpmath.sqrt(2)
    if mod == PSK8:
        k = [(0, 0, 0), (0, 0, 1), (1, 0, 1), (1, 0, 0), (1, 1, 0), (1, 1, 1), (0, 1, 1),
             (0, 1, 0)].index(tuple(bits))
        return mpmath.expjpi(mpmath.mpf(1) / 8 + mpmath.mpf(k) / 4)
    a = (1 - 2 * bits[0]) * (3 if bits[2] else 1)
    c = (1 - 2 * bits[1]) * (3 if bits[3] else 1)
    return mpmath.mpc(a, c) / mpmath.sqrt(10)


def decision(mod, re, im):
    """Labels of the nearest point. A tie goes to the point whose labels follow the slicer's rule
    (a zero rail decides positive, and 8PSK b2 is one only where |v| > |u|)."""
    y = complex(re, im) / SYM_ONE
    distances = [abs(y - s) ** 2 for s, _ in POINTS[mod]]
    best = min(distances)
    nearest = [bits for (s, bits), dist in zip(POINTS[mod], distances) if dist - best < 1e-12]
    if len(nearest) == 1:
        return nearest[0]
    rule = [int(re < 0), int(im < 0)]
    if mod == PSK8:
        rule.append(int(abs(im) > abs(re)))
    for bits in nearest:
        if list(bits[:len(rule)]) == rule:
            return bits
    raise AssertionError(f"no tie rule for {re} {im}")


# NOISE ESTIMATE
def ufloat(value):
    exponent = math.floor(math.log2(value))
    mant = int(round(value / 2.0**exponent * 2048))
    if mant == 4096:
        mant, exponent = 2048, exponent + 1
    return mant, exponent


def ufloat_value(mant, exponent):
    return mant / 2048 * 2.0**exponent


# EXACT MAX-LOG LLRS
def llr_exact(mod, re, im, mant, exponent):
    y = complex(re, im) / SYM_ONE
    values = []
    for bit in range(BITS[mod]):
        d0 = min(abs(y - s) ** 2 for s, bits in POINTS[mod] if bits[bit] == 0)
        d1 = min(abs(y - s) ** 2 for s, bits in POINTS[mod] if bits[bit] == 1)
        diff = d1 - d0
        if abs(diff) < 1e-9:
            values.append(0)
        elif mant < 2048:
            values.append(LLR_MAX if diff > 0 else -LLR_MAX)
        else:
            steps = 2 * diff / ufloat_value(mant, exponent)
            values.append(max(-LLR_MAX, min(LLR_MAX, math.floor(steps + 0.5))))
    return values + [0] * (4 - len(values))


# LLR ROUNDING RULE (Unit interfaces, Demapper)
RULE_SCALE = {QPSK: 2**13 * 4 * math.sqrt(2), PSK8: 2**21 * 4 / math.sqrt(33461),
              QAM16: 2**14 * 8 / math.sqrt(10)}
RULE_BASE = {QPSK: 22, PSK8: 30, QAM16: 29}
QAM_EDGE = 20724


def rule_scale(mod, mant):
    index = (mant >> 4) & 127
    return round(RULE_SCALE[mod] * 2048 / (2048 + 16 * index + 8))


def rule_arguments(mod, re, im):
    """Integer arguments and their signs."""
    u, v = abs(re), abs(im)
    if mod == QPSK:
        return [(u, re < 0), (v, im < 0)]
    if mod == PSK8:
        b0 = 140 * u if u <= v else 239 * u - 99 * v
        b1 = 140 * v if v <= u else 239 * v - 99 * u
        return [(b0, re < 0), (b1, im < 0), (99 * abs(u - v), v > u)]
    args = []
    for w, negative in ((u, re < 0), (v, im < 0)):
        args.append((128 * w - QAM_EDGE if 64 * w > QAM_EDGE else 64 * w, negative))
    for w in (u, v):
        args.append((abs(QAM_EDGE - 64 * w), 64 * w > QAM_EDGE))
    return [args[0], args[1], args[2], args[3]]


def llr_rule(mod, re, im, mant, exponent):
    scale = rule_scale(mod, mant)
    shift = RULE_BASE[mod] + exponent
    values = []
    for arg, negative in rule_arguments(mod, re, im):
        if arg == 0:
            magnitude = 0
        elif mant < 2048 or shift <= 0:
            magnitude = LLR_MAX
        else:
            half = 1 << (shift - 1)
            magnitude = min(LLR_MAX, (arg * scale + half - int(negative)) >> shift)
        values.append(-magnitude if negative else magnitude)
    return values + [0] * (4 - len(values))


# EXACT ES/N0
def esn0_exact(mod, symbols):
    """160 log10 of |sum y d*|^2 / (sum |d|^2 sum |y|^2 - |sum y d*|^2), or None where the noise
    term is zero."""
    groups = {}
    power = 0
    for re, im in symbols:
        bits = decision(mod, re, im)
        total, count = groups.get(bits, (0, 0))
        groups[bits] = (total + complex(re, im), count + 1)
        power += re * re + im * im
    corr = mpmath.mpc(0)
    weight = mpmath.mpf(0)
    for bits, (total, count) in groups.items():
        point = exact_point(mod, bits)
        corr += mpmath.mpc(int(total.real), int(total.imag)) * mpmath.conj(point)
        weight += count * abs(point) ** 2
    signal = abs(corr) ** 2
    noise = weight * power - signal
    if noise <= signal * mpmath.mpf(10) ** -40:
        return None
    if signal == 0:
        signal = mpmath.mpf(10) ** -30
    return float(160 * mpmath.log10(signal / noise))


# ES/N0 ROUNDING RULE (Unit interfaces, Demapper)
def log_table(index):
    return round(1024 * math.log2(1 + (index + 0.5) / 256))


def rule_log(value):
    position = max(value.bit_length() - 1, 0)
    index = ((value << 8) >> position) & 255
    return position * 1024 + log_table(index)


def esn0_rule(mod, symbols):
    weight = power = real = imag = 0
    for re, im in symbols:
        u, v = abs(re), abs(im)
        flip = (re < 0) != (im < 0)
        if mod == QPSK:
            w, r, q = 2, u + v, v - u
        elif mod == QAM16:
            a = 3 if 64 * u > QAM_EDGE else 1
            c = 3 if 64 * v > QAM_EDGE else 1
            w, r, q = a * a + c * c, a * u + c * v, a * v - c * u
        else:
            w = 33461 * 33461 + 13860 * 13860
            r = 33461 * max(u, v) + 13860 * min(u, v)
            q = 33461 * v - 13860 * u if u >= v else 13860 * v - 33461 * u
        weight += w
        power += u * u + v * v
        real += r
        imag += -q if flip else q
    signal = real * real + imag * imag
    noise = weight * power - signal
    assert 0 <= signal < 2**78 and 0 <= noise < 2**78
    diff = rule_log(signal) - rule_log(noise)
    return (diff * 3083 + 2**15) >> 16


# STIMULUS
def clip(value):
    return int(np.clip(round(value), SYM_MIN, SYM_MAX))


def random_symbols(rng, mod, count, esn0_db, amplitude=SYM_ONE):
    points = np.array([s for s, _ in POINTS[mod]])
    clean = points[rng.integers(0, len(points), size=count)] * amplitude
    if esn0_db is None:
        noisy = clean
    else:
        sigma = math.sqrt(10 ** (-esn0_db / 10) / 2) * amplitude
        noisy = clean + sigma * (rng.normal(size=count) + 1j * rng.normal(size=count))
    return [(clip(s.real), clip(s.imag)) for s in noisy]


def full_scale_symbols(rng, mod, count):
    """Noiseless points scaled so that the largest rail is at the end of the range."""
    points = [s for s, _ in POINTS[mod]]
    peak = max(max(abs(s.real), abs(s.imag)) for s in points)
    amplitude = (SYM_MAX - 0.49) / peak
    chosen = rng.integers(0, len(points), size=count)
    return [(clip(points[k].real * amplitude), clip(points[k].imag * amplitude)) for k in chosen]


def sweep_symbols(rng, count):
    """Rails over the whole input range, with |re| = |im| and the 16QAM edge among them."""
    symbols = []
    for k in range(count):
        re = SYM_MIN + (k * 4096) // count
        kind = k % 5
        if kind == 0:
            im = re
        elif kind == 1:
            im = -re if re > SYM_MIN else SYM_MAX
        elif kind == 2:
            im = int(rng.choice([323, 324, -323, -324, 0, SYM_MIN, SYM_MAX]))
        else:
            im = int(rng.integers(SYM_MIN, SYM_MAX + 1))
        symbols.append((re, im) if k % 2 == 0 else (im, re))
    return symbols


def main():
    outdir = pathlib.Path(sys.argv[1])
    rng = np.random.default_rng(20261220)
    bursts = []

    def add(ctx, mod, mant, exponent, symbols, kind):
        bursts.append({"ctx": int(ctx), "mod": mod, "mant": mant, "exp": exponent,
                       "symbols": symbols, "kind": kind})

    # mixed bursts: two rounds over every context at Es/N0 from -6 to 12 dB
    for _ in range(2):
        for ctx in rng.permutation(NUM_CTX):
            mod = int(rng.integers(0, 3))
            count = int(rng.integers(64, 160))
            esn0_db = float(rng.uniform(-6, 12))
            mant, exponent = ufloat(10 ** (-esn0_db / 10))
            kind = rng.integers(0, 20)
            if kind == 0:
                mant = int(rng.integers(0, 2048))  # no leading one: saturate
            elif kind == 1:
                exponent = -20
            elif kind == 2:
                exponent = 12
            symbols = random_symbols(rng, mod, count, esn0_db)
            if rng.integers(0, 8) == 0:
                symbols = [(clip(5 * re), clip(5 * im)) for re, im in symbols]
            add(ctx, mod, mant, exponent, symbols, "mixed")

    # the whole input range of every modulation at noise estimates that saturate the outer
    # symbols, that keep every LLR in range, and the extremes
    sweep_rng = np.random.default_rng(20261222)
    for mod in (QPSK, PSK8, QAM16):
        for noise in (0.02, 0.25, 1.5, 6.0, 40.0, None, 2.0**-30, 2.0**28):
            if noise is None:
                mant, exponent = 1500, 0
            else:
                mant, exponent = ufloat(noise)
                if noise == 1.5:
                    mant = 4095  # top bucket of the table
                if noise == 6.0:
                    mant = 2048  # bottom bucket
            ctx = int(sweep_rng.integers(0, NUM_CTX))
            add(ctx, mod, mant, exponent, sweep_symbols(sweep_rng, 1024), "sweep")

    # Es/N0 from noise alone up to noiseless and full-scale bursts of 4,032 symbols
    high = np.random.default_rng(20261221)
    mant, exponent = ufloat(1e-3)
    for mod in (QPSK, PSK8, QAM16):
        for k in range(12):
            if k < 2:
                count = int(high.integers(64, 600))
                points = np.zeros(count)
                noise = (high.normal(size=count) + 1j * high.normal(size=count)) * SYM_ONE / 2
                symbols = [(clip(s.real), clip(s.imag)) for s in points + noise]
            elif k < 7:
                count = int(high.integers(64, 600))
                symbols = random_symbols(high, mod, count, float(high.uniform(12, 70)))
            elif k < 9:
                count = int(high.integers(64, 600)) if k == 7 else 4032
                symbols = random_symbols(high, mod, count, None)
            else:
                count = 4032 if k < 11 else int(high.integers(64, 600))
                symbols = full_scale_symbols(high, mod, count)
            add(int(high.integers(0, NUM_CTX)), mod, mant, exponent, symbols, "esn0")

    # cycle schedule: a context is armed, gets its acquisition result and then
    # its symbols on its pipe, interleaved with the other contexts of the pipe
    stim = []
    expected_llr = {lane: [] for lane in range(4)}
    expected_esn0 = {lane: [] for lane in range(4)}
    pending = list(bursts)
    active = {pipe: [] for pipe in range(8)}
    busy = set()
    free_at = {}
    cycle = 0
    while pending or any(active.values()):
        events = []
        # start one burst per cycle when its context is free
        for burst in pending:
            if burst["ctx"] not in busy and len(active[burst["ctx"] >> 3]) < 8:
                pending.remove(burst)
                busy.add(burst["ctx"])
                burst["next"] = 0
                burst["ready"] = cycle + 4
                events.append(f"A {burst['ctx']} {burst['mod']}")
                events.append(f"Q {burst['ctx']} {burst['mant']} {burst['exp'] & 63}")
                active[burst["ctx"] >> 3].append(burst)
                break
        for pipe in range(8):
            candidates = [b for b in active[pipe] if b["ready"] <= cycle]
            if not candidates:
                continue
            burst = candidates[int(rng.integers(0, len(candidates)))]
            index = burst["next"]
            re, im = burst["symbols"][index]
            first = int(index == 0)
            last = int(index == len(burst["symbols"]) - 1)
            events.append(f"S {pipe} {burst['ctx']} {first} {last} {re} {im}")
            expected_llr[pipe >> 1].append((burst, first, last, re, im))
            burst["next"] += 1
            # the loops give a context one sample per 10 cycles, two per symbol
            burst["ready"] = cycle + int(rng.integers(20, 26))
            if last:
                expected_esn0[pipe >> 1].append(burst)
                active[pipe].remove(burst)
                free_at.setdefault(cycle + 20, []).append(burst["ctx"])
        # a context is free again well after its last symbol
        for ctx in free_at.pop(cycle, []):
            busy.discard(ctx)
        stim.extend(events)
        stim.append("C")
        cycle += 1

    # reset in the middle of a burst, then a burst from the first cycle after it
    for _ in range(40):
        stim.append("C")
    stim.append("I")
    lane_ctx = 21
    stim.append(f"A {lane_ctx} {QAM16}")
    stim.append(f"Q {lane_ctx} 3000 {(-3) & 63}")
    stim.append("C")
    for k in range(30):
        stim.append(f"S {lane_ctx >> 3} {lane_ctx} {int(k == 0)} 0 {int(rng.integers(-600, 600))} "
                    f"{int(rng.integers(-600, 600))}")
        stim.append("C")
    stim.append("R")
    mant, exponent = ufloat(0.3)
    last_burst = {"ctx": lane_ctx, "mod": PSK8, "mant": mant, "exp": exponent, "kind": "reset",
                  "symbols": [(int(rng.integers(-700, 700)), int(rng.integers(-700, 700)))
                              for _ in range(70)]}
    stim.append(f"A {lane_ctx} {PSK8}")
    stim.append(f"Q {lane_ctx} {mant} {exponent & 63}")
    stim.append("C")
    stim.append("C")  # the scale is in place for symbols from the second cycle after the noise
    for k, (re, im) in enumerate(last_burst["symbols"]):
        last = int(k == len(last_burst["symbols"]) - 1)
        stim.append(f"S {lane_ctx >> 3} {lane_ctx} {int(k == 0)} {last} {re} {im}")
        expected_llr[lane_ctx >> 4].append((last_burst, int(k == 0), last, re, im))
        stim.append("C")
    expected_esn0[lane_ctx >> 4].append(last_burst)

    (outdir / "stim.txt").write_text("\n".join(stim) + "\n")

    # expected values, and how often the rule differs from the exact value
    counts = {mod: [0, 0, 0] for mod in BITS}  # LLRs, rule not exact, saturated
    with open(outdir / "llr.txt", "w") as out:
        for lane in range(4):
            for burst, first, last, re, im in expected_llr[lane]:
                mod = burst["mod"]
                rule = llr_rule(mod, re, im, burst["mant"], burst["exp"])
                exact = llr_exact(mod, re, im, burst["mant"], burst["exp"])
                counts[mod][0] += BITS[mod]
                counts[mod][1] += sum(r != e for r, e in zip(rule, exact))
                counts[mod][2] += sum(abs(e) == LLR_MAX for e in exact)
                out.write(f"{lane} {burst['ctx']} {first} {last} {mod} {BITS[mod]} "
                          + " ".join(map(str, rule + exact)) + "\n")
    worst = {mod: 0.0 for mod in BITS}
    with open(outdir / "esn0.txt", "w") as out:
        for lane in range(4):
            for burst in expected_esn0[lane]:
                mod = burst["mod"]
                rule = esn0_rule(mod, burst["symbols"])
                exact = esn0_exact(mod, burst["symbols"])
                if exact is None:
                    exact_text = "none"
                else:
                    exact_text = f"{exact:.4f}"
                    worst[mod] = max(worst[mod], abs(rule - exact))
                out.write(f"{lane} {burst['ctx']} {mod} {rule} {exact_text}\n")
    print(f"{cycle} cycles")
    for mod in BITS:
        total, differ, saturated = counts[mod]
        print(f"{NAMES[mod]}: {total} LLRs, {saturated} saturated, the rule differs from the exact "
              f"value in {differ}; Es/N0 rule at most {worst[mod]:.3f} steps from the exact value")


if __name__ == "__main__":
    main()
