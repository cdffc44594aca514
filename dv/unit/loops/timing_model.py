#!/usr/bin/env python3
"""Bit-true model of the loop engine's timing path, checked against a testbench trace."""
import argparse
import math
import os
import re
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "rtl", "loops"))
sys.path.insert(0, HERE)
import gen_tables  # noqa: E402
from gen import point  # noqa: E402

ROLLOFF = 0.2
TAPS = 8
LINE = 10
COEF_FRAC = 12
PHASES = 256
Y_W = 19
EN_W = 24
TAU_FRAC = 24
TAUS_W = 28
TAU_MAX = (2 << TAU_FRAC) - 1
TAU_MIN = -(2 << TAU_FRAC)
DRIFT_MAX = 1 << (TAU_FRAC - 2)
GARD_MAX = 1 << TAUS_W
FIRST_DATA = 13
PREAMBLE_LEN = 64
SETTLE = 150  # data symbols before the lock point and MER are taken
IDEAL_HALF = 32  # taps either side of the exact interpolator
LENGTH_CLASSES = range(7, 13)

# The model takes each context's matched-filter outputs, gain word and gain exponent from the
# trace of the floor case run with +timing_trace and forms the interpolated samples, Gardner
# errors and timing state from them alone. Each item below replaces one rounding, truncation or
# table of that path with exact arithmetic, one at a time from the bit-true path.
EXACT = {
    "none": "bit-true path",
    "phase": "interpolator phase exact, not 256 phases",
    "coef": "interpolator taps unrounded",
    "table": "interpolator exact (64-tap windowed sinc) for the 8-tap table",
    "ysum": "interpolator output unrounded",
    "norm": "Gardner normalization shift exact",
    "gain2": "gain squared exact",
    "gerr": "Gardner error times gain squared exact",
    "prop": "proportional term exact",
    "integ": "integral term exact",
    "all": "every item above exact",
}

# loop structure and gains, on the bit-true path: error delay in symbols, added timing shifts,
# integral path on
STRUCTURE = {
    "own": ("each Gardner error applied in its own symbol", 0, 0, True),
    "delay2": ("each Gardner error applied two symbols late", 2, 0, True),
    "kp+1": ("timing proportional shift one more", 1, 1, True),
    "kp+2": ("timing proportional shift two more", 1, 2, True),
    "nointeg": ("timing integral path off", 1, 0, False),
    "resetrow": ("timing shifts of the reset LOOP_GAINS row of the burst's class", 1, 0, True),
}

# references without the loop: the matched filter's on-time outputs, and the bit-true
# interpolator held at the timing where the burst's mean Gardner error from symbol SETTLE is zero
REFERENCE = {
    "input": "matched filter's on-time outputs, the engine's input",
    "fixed": "interpolator held at the burst's own Gardner zero, no loop",
}


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def clamp(value, low, high):
    return low if value < low else high if value > high else value


# TABLES AND SETTINGS FROM THE RTL
def read_coef_table():
    """The interpolator's coefficient rows as the RTL holds them, tap 0 first."""
    path = os.path.join(ROOT, "rtl", "loops", "jh_loops_coef_table.sv")
    rows = {}
    for match in re.finditer(r"8'd(\d+):\s+value = 104'h([0-9a-f]+);", open(path).read()):
        word = int(match.group(2), 16)
        rows[int(match.group(1))] = [signed(word >> (13 * m), 13) for m in range(TAPS)]
    assert len(rows) == PHASES, "coefficient table incomplete"
    return np.array([rows[i] for i in range(PHASES)], dtype=np.int64)


def read_gain_rows():
    """The testbench's LOOP_GAINS row, which it writes to every row outside its stage cases."""
    text = open(os.path.join(HERE, "tb_loops.sv")).read()
    word = int(re.search(r"LOOP_GAINS_ROW = 32'h([0-9A-Fa-f_]+);", text).group(1).replace("_", ""), 16)
    return [[word for _ in LENGTH_CLASSES] for _ in range(3)]


def read_reset_rows():
    """LOOP_GAINS reset words, [modulation][class - 7]."""
    text = open(os.path.join(ROOT, "rtl", "jh_pkg.sv")).read()
    body = text[text.index("LOOP_GAINS_RESET = '{"):]
    body = body[: body.index("};")]
    words = [int(w.replace("_", ""), 16) for w in re.findall(r"32'h([0-9A-Fa-f_]+)", body)]
    assert len(words) == 18, "gain table incomplete"
    # modulation 2 first, and within each class 12 first
    lines = [words[6 * k: 6 * k + 6] for k in range(3)]
    return [[lines[2 - m][12 - c] for c in LENGTH_CLASSES] for m in range(3)]


def length_class(length):
    return clamp(length.bit_length() - 1, 7, 12)


def switch_symbols(length):
    data = length - PREAMBLE_LEN
    return 3 * data // 16, 3 * data // 4


def stage_shift(base, stage):
    return min(31, base + stage)


def rc_pulse(t):
    """Raised cosine, t in symbols."""
    t = np.asarray(t, dtype=float)
    den = 1 - (2 * ROLLOFF * t) ** 2
    edge = np.abs(den) < 1e-9
    out = np.sinc(t) * np.cos(np.pi * ROLLOFF * t) / np.where(edge, 1.0, den)
    out[edge] = np.pi / 4 * np.sinc(1 / (2 * ROLLOFF))
    return out


# INPUTS
def read_bursts(path):
    """Per context: length, modulation and labels."""
    lines = open(path).read().split("\n")
    count = int(lines[0].split()[0], 16)
    bursts = []
    for b in range(count):
        head = [int(v, 16) for v in lines[1 + 3 * b].split()]
        labels = [int(v, 16) for v in lines[3 + 3 * b].split()]
        bursts.append(dict(ctx=head[0], length=head[13], modulation=head[14], labels=labels))
    return bursts


def read_trace(path):
    """Per (pipe, slot): the records of each kind, keyed by sample index."""
    contexts = {}
    for line in open(path):
        kind, *fields = line.split()
        values = [int(v) for v in fields]
        key = (values[0], values[1])
        entry = contexts.setdefault(key, {k: {} for k in "AYGUE"})
        entry[kind][values[2]] = values[3:]
    return contexts


# TIMING PATH
class TimingPath:
    def __init__(self, table, exact):
        self.table = table
        self.exact = exact
        self.cache = {}

    def on(self, name):
        return self.exact in (name, "all")

    def taps(self, fraction, index):
        """Taps for x[b - 3 + m] at b + fraction."""
        if not self.on("phase") and not self.on("coef"):
            return self.table[index]
        mu = fraction if self.on("phase") else (index + 0.5) / PHASES
        key = round(mu * 2**TAU_FRAC)
        if key not in self.cache:
            taps = gen_tables.interp_taps(mu) * 4096
            if not self.on("coef"):
                taps = np.round(taps).astype(np.int64)
                taps[3] += 4096 - int(np.sum(taps))
            self.cache[key] = taps
        return self.cache[key]

    def interpolate(self, x, i, tau):
        """Interpolated sample of issue i at the timing state tau, in quarter select units."""
        if isinstance(tau, float):
            base = math.floor(tau / 2**TAU_FRAC)
            fraction = tau / 2**TAU_FRAC - base
        else:
            base = tau >> TAU_FRAC
            fraction = (tau & ((1 << TAU_FRAC) - 1)) / 2**TAU_FRAC
        index = (int(fraction * 2**TAU_FRAC) >> (TAU_FRAC - 8)) & 0xFF
        b = i - 5 + base
        if self.on("table"):
            # windowed sinc over the burst's whole sample stream
            k = np.arange(-IDEAL_HALF + 1, IDEAL_HALF + 1)
            window = np.kaiser(2 * IDEAL_HALF, 8.0)
            weights = np.sinc(k - fraction) * window
            weights /= np.sum(weights)
            idx = b + k
            ok = (idx >= 0) & (idx < len(x))
            total = np.sum(weights[ok] * x[idx[ok]] * 4096)
        else:
            taps = self.taps(fraction, index)
            total = 0
            for m in range(TAPS):
                n = b - 3 + m
                # samples before the first are the zeroed delay line
                if n >= 0 and n > i - 1 - LINE:
                    total += taps[m] * x[n]
        if self.on("ysum") or self.on("coef") or self.on("table"):
            return complex(total) / 4096
        total = complex(total)
        re_part = (int(total.real) + 2048) >> COEF_FRAC
        im_part = (int(total.imag) + 2048) >> COEF_FRAC
        return complex(signed(re_part, Y_W), signed(im_part, Y_W))

    # A sample or error made exact upstream is no longer whole, and each step that is not made
    # exact keeps its own floor on it.
    def gardner(self, previous, middle, current, gexp):
        diff = previous - current
        total = diff.real * middle.real + diff.imag * middle.imag
        shift = 2 * gexp - 4
        limit = (1 << (EN_W - 1)) - 1
        if self.on("norm"):
            value = total * 2.0**shift
        elif float(total).is_integer():
            total = int(total)
            value = total >> -shift if shift < 0 else total << shift
        else:
            value = math.floor(total * 2.0**shift)
        return clamp(value, -limit, limit)

    def gain_square(self, gm):
        return gm * gm / 2**14 if self.on("gain2") else (gm * gm) >> 14

    def error(self, norm, square):
        product = norm * square
        if self.on("gerr"):
            value = product / 2**(30 - TAU_FRAC)
        else:
            value = math.floor(product / 2**(30 - TAU_FRAC))
            if float(product).is_integer():
                value = int(product) >> (30 - TAU_FRAC)
        return clamp(value, -GARD_MAX, GARD_MAX)

    def term(self, error, shift, name):
        if self.on(name):
            return error / 2**shift
        half = (1 << (shift - 1)) if shift else 0
        if float(error).is_integer():
            return (int(error) + half) >> shift
        return math.floor((error + half) / 2**shift)


def run_context(path, x, pad, gm, gexp, length, row, count, delay=1, kp_add=0, integral=True):
    """One context over count issues; returns the per-issue records."""
    stage1, stage2 = switch_symbols(length)
    timing_kp = ((row >> 16) & 0x1F) + kp_add
    timing_ki = (row >> 24) & 0x1F
    tau = 0
    drift = 0
    errors = [0, 0, 0]  # this symbol's Gardner error and the two before
    yprev = 0j
    ymid = 0j
    out = dict(tau={}, y={}, gard={}, square={}, terms={}, err={}, shifts={})
    for i in range(count):
        out["tau"][i] = tau
        y = path.interpolate(x, i, tau)
        out["y"][i] = y
        square = path.gain_square(gm[i])
        out["square"][i] = square
        if i % 2 == 1:
            norm = path.gardner(yprev, ymid, y, gexp)
            yprev = y
        else:
            norm = None
            ymid = y
        if i % 2 == 1 and i >= FIRST_DATA and not pad[i]:
            symbol = (i - FIRST_DATA) >> 1
            stage = 0 if symbol < stage1 else 1 if symbol < stage2 else 2
            kp = stage_shift(timing_kp, stage)
            ki = stage_shift(timing_ki, stage)
            errors = [path.error(norm, square)] + errors[:-1]
            terr = errors[delay]
            prop = path.term(terr, kp, "prop")
            integ = path.term(terr, ki, "integ") if integral else 0
            out["gard"][i] = norm
            out["terms"][i] = (tau, drift, prop, integ)
            out["shifts"][i] = (kp, ki)
            tau_sum = tau + drift + prop
            drift_sum = drift + integ
            tau = clamp(tau_sum, TAU_MIN, TAU_MAX)
            drift = clamp(drift_sum, -DRIFT_MAX, DRIFT_MAX)
            out["err"][i] = errors[0]
    return out


# CHECK AGAINST THE TRACE
def compare(name, model, trace, keys):
    """Number of issues where the model differs, and the first of them."""
    wrong = [k for k in keys if model(k) != trace(k)]
    first = None if not wrong else (wrong[0], model(wrong[0]), trace(wrong[0]))
    return name, len(keys), len(wrong), first


def check(contexts, bursts, table, rows):
    path = TimingPath(table, "none")
    failures = 0
    for b in bursts:
        key = (b["ctx"] // 8, b["ctx"] % 8)
        entry = contexts[key]
        count = max(entry["A"]) + 1
        if count != 2 * b["length"] - 116 or len(entry["A"]) != count:
            print(f"ctx {b['ctx']}: trace holds {len(entry['A'])} issues, the burst has {2 * b['length'] - 116}")
            failures += 1
            continue
        x = np.array([complex(entry["A"][i][1], entry["A"][i][2]) for i in range(count)])
        pad = [entry["A"][i][0] for i in range(count)]
        gm = [entry["A"][i][4] for i in range(count)]
        gexp = signed(entry["A"][0][5], 6)
        row = rows[b["modulation"]][length_class(b["length"]) - 7]
        out = run_context(path, x, pad, gm, gexp, b["length"], row, count)
        updates = sorted(out["err"])
        results = [
            compare("tau", lambda i: out["tau"][i], lambda i: entry["A"][i][3], range(count)),
            compare("y", lambda i: out["y"][i], lambda i: complex(*entry["Y"][i]), range(count)),
            compare("gardner", lambda i: out["gard"][i], lambda i: entry["G"][i][0], updates),
            compare("gain2", lambda i: out["square"][i], lambda i: entry["G"][i][1], updates),
            compare("terms", lambda i: out["terms"][i], lambda i: tuple(entry["U"][i][1:5]), updates),
            compare("shifts", lambda i: out["shifts"][i], lambda i: tuple(entry["U"][i][5:7]), updates),
            compare("error", lambda i: out["err"][i], lambda i: entry["E"][i][0], updates),
        ]
        flags = [entry["U"][i][0] for i in range(count)]
        if [i for i in range(count) if flags[i]] != updates:
            results.append(("updates", count, 1, None))
        bad = sum(r[2] for r in results)
        failures += bad
        summary = ", ".join(f"{r[0]} {r[1] - r[2]}/{r[1]}" for r in results)
        print(f"ctx {b['ctx']}: {count} issues, {len(updates)} updates; {summary}")
        for r in results:
            if r[2]:
                print(f"  {r[0]} first differs at issue {r[3][0]}: model {r[3][1]}, trace {r[3][2]}")
    return failures


# LOCK POINT
def symbol_stream(burst):
    points = np.array([point(burst["modulation"], v) for v in burst["labels"]])
    return points


def lock_point(y, burst):
    """Timing of the on-time samples against the sent symbols, in symbols, and their MER.

    The on-time sample of data symbol n is fitted as c s(n) + d s'(n), where s is the sent
    symbols through a raised cosine, so that d / c is the sample's lateness. The MER compares
    the samples after the fitted gain with the sent points alone, as the loops' symbols are.
    """
    points = symbol_stream(burst)
    count = len(points)
    n = np.arange(SETTLE, count)
    span = np.arange(-40, 41)
    s = np.zeros(len(n), dtype=complex)
    ds = np.zeros(len(n), dtype=complex)
    delta = 1e-4
    for shift in span:
        j = n + shift
        ok = (j >= 0) & (j < count)
        s[ok] += points[j[ok]] * rc_pulse(np.array([-shift], dtype=float))[0]
        ds[ok] += points[j[ok]] * (rc_pulse(np.array([-shift + delta]))[0] -
                                   rc_pulse(np.array([-shift - delta]))[0]) / (2 * delta)
    samples = np.array([y[FIRST_DATA + 2 * k] for k in n])
    basis = np.stack([s, ds], axis=1)
    fit = np.linalg.lstsq(basis, samples, rcond=None)[0]
    late = (fit[1] / fit[0]).real
    gain = np.vdot(points[n], samples) / np.vdot(points[n], points[n])
    error = samples - gain * points[n]
    mer = 10 * math.log10(np.sum(np.abs(gain * points[n]) ** 2) / np.sum(np.abs(error) ** 2))
    return late, mer


def gardner_zero(path, x, gexp, length):
    """Timing state where the mean Gardner error from symbol SETTLE is zero, by bisection."""
    def mean_error(tau):
        y = [path.interpolate(x, i, tau) for i in range(len(x))]
        count = length - PREAMBLE_LEN
        return np.mean([path.gardner(y[i - 2], y[i - 1], y[i], gexp)
                        for i in (FIRST_DATA + 2 * k for k in range(SETTLE, count))])

    low, high = -(1 << (TAU_FRAC - 5)), 1 << (TAU_FRAC - 5)  # 1/32 sample
    low_error = mean_error(low)
    while high - low > 1 << (TAU_FRAC - 12):
        middle = (low + high) // 2
        middle_error = mean_error(middle)
        if (middle_error > 0) == (low_error > 0):
            low, low_error = middle, middle_error
        else:
            high = middle
    return (low + high) // 2


def measure_reference(contexts, bursts, table, item):
    path = TimingPath(table, "none")
    results = []
    for b in bursts:
        entry = contexts[(b["ctx"] // 8, b["ctx"] % 8)]
        count = max(entry["A"]) + 1
        x = np.array([complex(entry["A"][i][1], entry["A"][i][2]) for i in range(count)])
        if item == "input":
            tau = 0
            y = {i: x[i - 5] if i >= 5 else 0j for i in range(count)}
        else:
            tau = gardner_zero(path, x, signed(entry["A"][0][5], 6), b["length"])
            y = {i: path.interpolate(x, i, tau) for i in range(count)}
        late, mer = lock_point(y, b)
        results.append((b["ctx"], late, mer, tau / 2**(TAU_FRAC + 1), 0.0))
    return results


def measure(contexts, bursts, table, rows, item):
    if item in REFERENCE:
        return measure_reference(contexts, bursts, table, item)
    exact, delay, kp_add, integral = item, 1, 0, True
    if item in STRUCTURE:
        exact = "none"
        delay, kp_add, integral = STRUCTURE[item][1:]
    path = TimingPath(table, exact)
    if item == "resetrow":
        rows = read_reset_rows()
    results = []
    for b in bursts:
        entry = contexts[(b["ctx"] // 8, b["ctx"] % 8)]
        count = max(entry["A"]) + 1
        x = np.array([complex(entry["A"][i][1], entry["A"][i][2]) for i in range(count)])
        pad = [entry["A"][i][0] for i in range(count)]
        gm = [entry["A"][i][4] for i in range(count)]
        gexp = signed(entry["A"][0][5], 6)
        row = rows[b["modulation"]][length_class(b["length"]) - 7]
        out = run_context(path, x, pad, gm, gexp, b["length"], row, count, delay, kp_add, integral)
        late, mer = lock_point(out["y"], b)
        taus = np.array([out["tau"][FIRST_DATA + 2 * k]
                         for k in range(SETTLE, b["length"] - PREAMBLE_LEN)], dtype=float)
        taus /= 2**(TAU_FRAC + 1)
        results.append((b["ctx"], late, mer, float(np.mean(taus)), float(np.std(taus))))
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("rundir", help="run folder of loops_floor with +timing_trace")
    parser.add_argument("--measure", default="",
                        help="comma list of EXACT and STRUCTURE items to measure, or every")
    args = parser.parse_args()
    bursts = read_bursts(os.path.join(args.rundir, "bursts.txt"))
    contexts = read_trace(os.path.join(args.rundir, "timing.txt"))
    table = read_coef_table()
    rows = read_gain_rows()
    truth = {}
    truth_path = os.path.join(args.rundir, "truth.txt")
    if os.path.exists(truth_path):
        for line in open(truth_path):
            ctx, position = line.split()
            truth[int(ctx)] = float(position)
    failures = check(contexts, bursts, table, rows)
    print(f"model against trace: {failures} differences")
    every = list(REFERENCE) + list(EXACT) + list(STRUCTURE)
    items = every if args.measure == "every" else [e for e in args.measure.split(",") if e]
    unknown = [e for e in items if e not in every]
    if unknown:
        parser.error(f"unknown items {unknown}")
    if items:
        print(f"symbols {SETTLE} on, lateness against the sent symbols, MER with ideal carrier and gain")
        print(f"{'item':<8} {'mean late':>10} {'min':>8} {'max':>8} {'mean tau':>9} {'tau rms':>8} "
              f"{'MER mean':>8} {'min':>6} {'under 45':>8}")
    for item in items:
        results = measure(contexts, bursts, table, rows, item)
        late = np.array([r[1] for r in results])
        mer = np.array([r[2] for r in results])
        tau = np.array([r[3] for r in results])
        jitter = np.array([r[4] for r in results])
        print(f"{item:<8} {np.mean(late):+10.5f} {np.min(late):+8.5f} {np.max(late):+8.5f} "
              f"{np.mean(tau):+9.5f} {np.mean(jitter):8.5f} {np.mean(mer):8.2f} {np.min(mer):6.2f} "
              f"{int(np.sum(mer < 45.0)):>4} of {len(mer)}  "
              f"{({**REFERENCE, **EXACT}[item]) if item not in STRUCTURE else STRUCTURE[item][0]}")
        if item == "input" and truth:
            # the filter's outputs are late by minus the symbols' position past its grid
            misses = [abs(r[1] + truth[r[0]] / 2) for r in results]
            print(f"{'':8} fitted lateness of the filter's outputs within {max(misses):.5f} symbol "
                  f"of the generator's timing")
        if item == "none":
            for r in results:
                print(f"  ctx {r[0]}: late {r[1]:+.5f} symbol, MER {r[2]:.2f} dB, mean tau {r[3]:+.5f} symbol")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
