#!/usr/bin/env python3
"""Acquisition sums from synthetic noisy preambles, with float estimates, the truth and limits."""
import math
import os
import sys

# one thread, so the generator does not contend with simulations running beside it
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

SEED = 20261220
ROLLOFF = 0.2
PREAMBLE = 0xF63035966FCBD51F
GAIN_REF = 560
SUM_MAX = 2**23 - 1
N = 64  # preamble symbols
RANGE_CASES = 160  # levels and Es/N0 over a wide range, for the fixed-point checks
GROUP_CASES = 96  # per Es/N0 group
# (name, Es/N0 in dB, carrier offset in symbol rates, alternately plus and minus, or None for the
# usual mix, and the quantities judged). At 35 dB the noise no longer hides an estimator's own
# error at 10% offset, so that group judges phase and frequency. Its timing, amplitude and noise
# are set by the result's steps (1/256 symbol, the share table) more than by the estimators.
ALL_JUDGED = (1, 1, 1, 1, 1)
GROUPS = (("esn0_10", 10.0, None, ALL_JUDGED),
          ("ebn0_2", 2.0 + 10 * math.log10(2), None, ALL_JUDGED),
          ("esn0_35_offset", 35.0, 0.1, (1, 1, 0, 0, 0)))
SPREAD_TRIALS = 500
OUTLIER_SPREADS = 5.0  # a case's error against the truth, in the model's RMS at its Es/N0
RMS_FACTOR = 1.25  # the design's RMS against the truth over the model's
CRB_FACTOR = 2.0  # the model's RMS over the bound at Es/N0 10 dB
XI = 1 / 12 + ROLLOFF**2 * (1 / 4 - 2 / math.pi**2)  # mean square bandwidth of the pulse


def rrc_spectrum(nu):
    nu = np.abs(nu)
    edge = (1 - ROLLOFF) / 2
    roll = 0.5 * (1 + np.cos(np.pi / ROLLOFF * (nu - edge)))
    return np.sqrt(np.where(nu <= edge, 1.0, np.where(nu <= (1 + ROLLOFF) / 2, roll, 0.0)))


_SPECTRA = {}


def offset_pulse(half_steps, delta, freq):
    """Matched-filter output of one symbol on a carrier offset of freq cycles per symbol, less the
    carrier of the sampling instant, at half_steps / 2 - delta symbols."""
    key = (freq, half_steps[0], len(half_steps))
    if key not in _SPECTRA:
        if len(_SPECTRA) > 64:
            _SPECTRA.clear()
        nu = np.linspace(-0.6 - abs(freq), 0.6 + abs(freq), 1201) - freq
        weight = rrc_spectrum(nu) * rrc_spectrum(nu + freq) * (nu[1] - nu[0])
        _SPECTRA[key] = (nu, weight[:, None] * np.exp(1j * np.pi * np.multiply.outer(nu, half_steps)))
    nu, by_step = _SPECTRA[key]
    return np.exp(-2j * np.pi * np.multiply.outer(delta, nu)) @ by_step


SIGNS = np.array([-1.0 if (PREAMBLE >> k) & 1 else 1.0 for k in range(N)])
DIAG = (1 + 1j) / math.sqrt(2)
SLOPE_WEIGHTS = np.array([7, 12, 15, 16, 15, 12, 7]) / 16  # parabolic, over the seven segment steps
FIRST = -1  # samples from one before the nominal start
COUNT = 130


def pulse_matrix(freq, delta, symbols):
    """Pulse of each symbol at each sample n = FIRST .. FIRST + COUNT - 1 from the nominal
    start, two per symbol, with preamble symbol 0 centred at n = 2 delta."""
    n = np.arange(FIRST, FIRST + COUNT)
    half_steps = n[:, None] - 2 * np.arange(symbols)[None, :]
    first = half_steps.min()
    pulse = offset_pulse(np.arange(first, half_steps.max() + 1), delta, freq)
    return pulse[..., half_steps - first]


def burst_samples(rng, amp, phase, freq, delta, sigma, data_len=24):
    data = (rng.choice([-1, 1], data_len) + 1j * rng.choice([-1, 1], data_len)) / math.sqrt(2)
    symbols = np.concatenate([SIGNS * DIAG, data])
    t = np.arange(FIRST, FIRST + COUNT) / 2 - delta
    clean = amp * np.exp(1j * (phase + 2 * np.pi * freq * t)) * (pulse_matrix(freq, delta, len(symbols)) @ symbols)
    noise = sigma * (rng.standard_normal(COUNT) + 1j * rng.standard_normal(COUNT)) / math.sqrt(2)
    return clean + noise


# START-OF-BURST SEARCH, AS SPECIFIED
def nearest_hypothesis(cell):
    return -1 if cell <= -5 else (1 if cell >= 5 else 0)


def sums(x, hypothesis):
    """Segment sums of one window, derotated by hypothesis / 16 of a turn per symbol."""
    turn = np.exp(-2j * np.pi * hypothesis * np.arange(N) / 16)
    on = x[0::2] * turn
    mid = x[1::2] * turn
    ref = SIGNS * DIAG
    weights = np.zeros(N, dtype=complex)
    weights[:63] = (ref[:63] - ref[1:]) / 2
    seg_on = (on * np.conj(ref)).reshape(8, 8).sum(axis=1)
    seg_mid = (mid * np.conj(weights)).reshape(8, 8).sum(axis=1)
    return seg_on, seg_mid, float(np.sum(np.abs(x) ** 2))


CELL_TURNS = np.exp(-2j * np.pi * np.outer(np.arange(-8, 8), np.arange(8)) / 16)  # [r + 8][k]


def search(x):
    """Step of the three around the nominal start and cell with the largest normalized cell."""
    best = None
    for shift in (-1, 0, 1):
        window = x[shift - FIRST:shift - FIRST + 2 * N]
        energy = float(np.sum(np.abs(window) ** 2))
        for hypothesis in (-1, 0, 1):
            seg_on = sums(window, hypothesis)[0]
            power = np.abs(CELL_TURNS @ seg_on) ** 2 / energy
            r = int(np.argmax(power)) - 8
            if best is None or power[r + 8] > best[0]:
                best = (power[r + 8], shift, 8 * hypothesis + r)
    _, shift, cell = best
    window = x[shift - FIRST:shift - FIRST + 2 * N]
    return shift, cell, sums(window, nearest_hypothesis(cell))


# FLOAT ESTIMATORS
_CURVES = {}


def timing_curve(row):
    """Noiseless ratio and on-time gain against delay, for the carrier of a cell row, on the
    rising part around zero delay."""
    if row not in _CURVES:
        freq = row / 128
        hypothesis = nearest_hypothesis(row)
        deltas = np.linspace(-0.5, 0.5, 201)
        pulses = pulse_matrix(freq, deltas, N)  # [delta][sample][symbol]
        t = np.arange(FIRST, FIRST + COUNT)[None, :] / 2 - deltas[:, None]
        x = np.exp(2j * np.pi * freq * t) * (pulses @ (SIGNS * DIAG))
        ratios = []
        gains = []
        turn = np.exp(-2j * np.pi * freq * np.arange(N))
        for window in x[:, -FIRST:-FIRST + 2 * N]:
            on, mid, _ = sums(window, hypothesis)
            ratios.append(np.sum(np.real(mid * np.conj(on))) / np.sum(np.abs(on) ** 2))
            gains.append(abs(np.sum(window[0::2] * turn * np.conj(SIGNS * DIAG))) / N)
        ratios = np.array(ratios)
        low = high = len(deltas) // 2
        while low > 0 and ratios[low - 1] < ratios[low]:
            low -= 1
        while high < len(deltas) - 1 and ratios[high + 1] > ratios[high]:
            high += 1
        _CURVES[row] = (deltas[low:high + 1], ratios[low:high + 1], np.array(gains)[low:high + 1])
    return _CURVES[row]


_SHARES = {}


def window_share(row):
    """Mean signal power of a window's samples over the symbol power, for a cell row, with
    random data after the preamble."""
    if row not in _SHARES:
        pulses = pulse_matrix(row / 128, 0.0, 120)[-FIRST:-FIRST + 2 * N]
        preamble = np.abs(pulses[:, :N] @ (SIGNS * DIAG)) ** 2
        data = np.sum(np.abs(pulses[:, N:]) ** 2, axis=1)
        _SHARES[row] = float(np.mean(preamble + data))
    return _SHARES[row]


_BIASES = {}


def bias_curve(row):
    """Noiseless phase and frequency errors of the estimates against delay, for the carrier of a
    positive cell row, as estimate() makes them before it removes them."""
    if row not in _BIASES:
        freq = row / 128
        deltas = np.arange(-128, 128) / 256
        pulses = pulse_matrix(freq, deltas, N)
        t = np.arange(FIRST, FIRST + COUNT)[None, :] / 2 - deltas[:, None]
        x = np.exp(2j * np.pi * freq * t) * (pulses @ (SIGNS * DIAG))
        phase_errors, freq_errors = [], []
        for window in x[:, -FIRST:-FIRST + 2 * N]:
            seg_on, seg_mid, energy = sums(window, nearest_hypothesis(row))
            phase, half_freq = estimate(seg_on, seg_mid, energy, row, unbiased=False)[:2]
            phase_errors.append(math.remainder(phase, 2 * math.pi))
            freq_errors.append(2 * half_freq - freq)
        _BIASES[row] = (deltas, np.array(phase_errors), np.array(freq_errors))
    return _BIASES[row]


def estimate(seg_on, seg_mid, energy, cell, unbiased=True):
    hypothesis = nearest_hypothesis(cell)
    r = cell - 8 * hypothesis
    row = min(abs(cell), 15)
    curve = timing_curve(row)
    slope = np.sum(SLOPE_WEIGHTS * seg_on[1:] * np.conj(seg_on[:-1]))
    step = np.clip(np.angle(slope * np.exp(-2j * np.pi * r / 16)), -np.pi / 16, np.pi / 16)
    omega = 2 * np.pi * cell / 128 + step / 8
    residual = 2 * np.pi * r / 128 + step / 8
    rotated = np.sum(seg_on * np.exp(-2j * np.pi * r * np.arange(8) / 16))
    ratio = np.sum(np.real(seg_mid * np.conj(seg_on))) / np.sum(np.abs(seg_on) ** 2)
    delta = float(np.interp(ratio, curve[1], curve[0]))
    seg_loss = math.sin(4 * residual) / (8 * math.sin(residual / 2)) if residual != 0 else 1.0
    slope_loss = abs(math.sin(4 * step) / (8 * math.sin(step / 2))) if step != 0 else 1.0
    phase = np.angle(rotated) - 3.5 * 2 * np.pi * r / 128 - 31.5 * step / 8
    if seg_loss < 0:
        phase += np.pi
    amp = abs(rotated) / (64 * abs(seg_loss) * slope_loss * np.interp(delta, curve[0], curve[2]))
    noise = max(energy / (128 * amp**2) - window_share(row), 2.0**-14)
    freq = omega / (2 * np.pi) / 2

    # The pulse of an offset carrier leaves the slope and the phase carried back to symbol 0 off
    # by an amount that follows the delay; the noiseless errors at the estimated delay are removed.
    if unbiased:
        deltas, phase_errors, freq_errors = bias_curve(row)
        sign = -1.0 if cell < 0 else 1.0
        at = np.clip(round(delta * 256) / 256, deltas[0], deltas[-1])
        phase -= sign * float(np.interp(at, deltas, phase_errors))
        freq -= sign * float(np.interp(at, deltas, freq_errors)) / 2
    return phase, freq, delta, amp, noise


def draw(rng, esn0_db, amp, offset=None):
    """One burst through the search and the float estimators, with its errors against the truth."""
    sigma = amp / math.sqrt(10 ** (esn0_db / 10))
    freq = rng.uniform(-0.1, 0.1) if offset is None else offset
    phase = rng.uniform(-np.pi, np.pi)
    arrival = rng.uniform(-0.5, 0.5)  # symbols from the nominal start
    x = burst_samples(rng, amp, phase, freq, arrival, sigma)
    shift, cell, (seg_on, seg_mid, energy) = search(x)
    delta = arrival - shift / 2
    q = lambda v: int(np.clip(round(v), -SUM_MAX - 1, SUM_MAX))
    on_i = [(q(v.real), q(v.imag)) for v in seg_on]
    mid_i = [(q(v.real), q(v.imag)) for v in seg_mid]
    energy_i = int(round(energy))
    seg_on_q = np.array([complex(a, b) for a, b in on_i])
    seg_mid_q = np.array([complex(a, b) for a, b in mid_i])
    est = estimate(seg_on_q, seg_mid_q, energy_i, cell)
    truth = (phase, freq / 2, delta, amp, (sigma / amp) ** 2)
    return shift, cell, on_i, mid_i, energy_i, est, truth


def errors(est, truth):
    """Phase in radians, frequency in cycles per symbol, timing in symbols, relative amplitude
    and relative noise."""
    return (math.remainder(est[0] - truth[0], 2 * math.pi), 2 * (est[1] - truth[1]),
            est[2] - truth[2], est[3] / truth[3] - 1, est[4] / truth[4] - 1)


def bounds(esn0_db):
    """Modified Cramer-Rao bounds, as RMS, for the preamble alone: phase of symbol 0 with the
    frequency unknown, frequency, timing and relative amplitude."""
    snr = 10 ** (esn0_db / 10)
    return (math.sqrt((2 * N - 1) / (N * (N + 1) * snr)),
            math.sqrt(3 / (2 * math.pi**2 * N * (N**2 - 1) * snr)),
            math.sqrt(1 / (8 * math.pi**2 * XI * N * snr)),
            math.sqrt(1 / (2 * N * snr)))


def main():
    out = sys.argv[1]
    rng = np.random.default_rng(SEED)
    rows = []
    ctx_plan = {}
    failures = []
    limits = []

    # the model's own spread at each group's Es/N0, on bursts of its own
    spreads = []
    for name, esn0_db, offset, _ in GROUPS:
        spread_rng = np.random.default_rng(SEED + 1 + len(spreads))
        offsets = [None if offset is None else offset * (1 - 2 * (k % 2))
                   for k in range(SPREAD_TRIALS)]
        errs = np.array([errors(*draw(spread_rng, esn0_db, 1000.0, o)[5:]) for o in offsets])
        rms = np.sqrt(np.mean(errs**2, axis=0))
        crb = bounds(esn0_db)
        spreads.append(rms)
        print(f"{name}: model RMS phase {rms[0]:.4f} rad, freq {rms[1]:.2e} Rs, timing {rms[2]:.4f} T, "
              f"amplitude {rms[3]:.4f}, noise {rms[4]:.4f}; bound {crb[0]:.4f}, {crb[1]:.2e}, "
              f"{crb[2]:.4f}, {crb[3]:.4f}")
        if esn0_db == 10.0:
            for label, k in (("frequency", 1), ("timing", 2)):
                if rms[k] > CRB_FACTOR * crb[k]:
                    failures.append(f"model {label} RMS {rms[k]:.3g} over {CRB_FACTOR} x bound {crb[k]:.3g}")

    # cases: the wide range first, then the two groups
    plan = [(-1, None, None)] * RANGE_CASES
    for g in range(len(GROUPS)):
        for i in range(GROUP_CASES):
            if GROUPS[g][2] is not None:
                offset = GROUPS[g][2] * (1 - 2 * (i % 2))
            else:
                offset = (0.1, -0.1)[i % 2] if i % 8 < 2 else None
            plan.append((g, GROUPS[g][1], offset))
    for case, (group, esn0_db, offset) in enumerate(plan):
        pipe = case % 8
        ctx = pipe * 8 + (case // 8) % 8
        amp = float(np.exp(rng.uniform(np.log(40), np.log(3000))))
        if group < 0:
            esn0_db = rng.uniform(8, 30)
        start = int(rng.integers(40, 2000))
        guard, rate = ctx_plan.setdefault(ctx, (int(rng.integers(0, 4000)), int(rng.integers(0, 4))))
        shift, cell, on_i, mid_i, energy_i, est, truth = draw(rng, esn0_db, amp, offset)
        start += shift
        e_phase, e_freq, e_delta, e_amp, e_noise = est
        d = 8 >> rate
        guard_term = guard * 768 / (125 * d)
        model = {
            "phase": round(e_phase / (2 * np.pi) * 65536) % 65536,
            "freq": round(e_freq * 2**32),
            "tau": round(e_delta * 256),
            "amp": e_amp,
            "noise": e_noise,
            "power": 320 * math.log10(e_amp / 2048) - (GAIN_REF - 512),
            "arrival": 128 * start + e_delta * 256 - guard_term,
        }
        fields = [pipe, ctx, start, cell & 0x3F, guard, rate]
        for a, b in on_i:
            fields += [a & 0xFFFFFF, b & 0xFFFFFF]
        for a, b in mid_i:
            fields += [a & 0xFFFFFF, b & 0xFFFFFF]
        fields.append(energy_i)
        fields += [model["phase"], model["freq"] & 0xFFFFFFFF, model["tau"] & 0x1FF]
        fields += [round(model["amp"] * 256), round(512 / model["amp"] * 2**20), round(model["noise"] * 2**24)]
        fields += [round(model["power"]) & 0xFFFF, round(model["arrival"]) & 0xFFFFFF]
        # the truth, in the result's units, with its group
        fields += [round(truth[0] / (2 * np.pi) * 2**24) % 2**24, round(truth[1] * 2**32) & 0xFFFFFFFF]
        fields += [round(truth[2] * 2**16) & 0xFFFFFF, round(truth[3] * 256), round(truth[4] * 2**24)]
        fields += [group + 1]
        rows.append(" ".join(f"{v:x}" for v in fields))

    # limits per group: outliers against the model's spread, and the model's RMS for the RMS check
    for rms, group in zip(spreads, GROUPS):
        limits.append(" ".join(f"{v:.6e}" for v in list(OUTLIER_SPREADS * rms) + list(rms)) + " " +
                      " ".join(str(flag) for flag in group[3]))
    with open(f"{out}/cases.txt", "w") as handle:
        handle.write(f"{len(rows):x}\n")
        handle.write("\n".join(rows) + "\n")
    with open(f"{out}/limits.txt", "w") as handle:
        handle.write(f"{len(limits)} {RMS_FACTOR}\n")
        handle.write("\n".join(limits) + "\n")
    print(f"{len(rows)} cases")
    if failures:
        sys.exit("; ".join(failures))


if __name__ == "__main__":
    main()
