#!/usr/bin/env python3
"""Acquisition sums from synthetic noisy preambles, with float estimates and the truth."""
import math
import sys

import numpy as np

SEED = 20261220
CASES = 240
ROLLOFF = 0.2
PREAMBLE = 0xF63035966FCBD51F
GAIN_REF = 560
SUM_MAX = 2**23 - 1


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
        nu = np.linspace(-0.6 - abs(freq), 0.6 + abs(freq), 1201) - freq
        weight = rrc_spectrum(nu) * rrc_spectrum(nu + freq) * (nu[1] - nu[0])
        _SPECTRA[key] = (nu, weight[:, None] * np.exp(1j * np.pi * np.multiply.outer(nu, half_steps)))
    nu, by_step = _SPECTRA[key]
    return np.exp(-2j * np.pi * nu * delta) @ by_step


SIGNS = np.array([-1.0 if (PREAMBLE >> k) & 1 else 1.0 for k in range(64)])
DIAG = (1 + 1j) / math.sqrt(2)
SLOPE_WEIGHTS = np.array([7, 12, 15, 16, 15, 12, 7]) / 16  # parabolic, over the seven segment steps


def burst_samples(rng, amp, phase, freq, delta, sigma, data_len=24):
    """Samples n = 0..127 from the on-time sample of preamble symbol 0, two per symbol."""
    data = (rng.choice([-1, 1], data_len) + 1j * rng.choice([-1, 1], data_len)) / math.sqrt(2)
    symbols = np.concatenate([SIGNS * DIAG, data])
    t = np.arange(128) / 2 - delta
    # sample n against symbol k sits at a whole number of half symbols, less the delay
    half_steps = np.arange(128)[:, None] - 2 * np.arange(len(symbols))[None, :]
    first = half_steps.min()
    pulse = offset_pulse(np.arange(first, half_steps.max() + 1), delta, freq)
    pulses = pulse[half_steps - first]
    clean = amp * np.exp(1j * (phase + 2 * np.pi * freq * t)) * (pulses @ symbols)
    noise = sigma * (rng.standard_normal(128) + 1j * rng.standard_normal(128)) / math.sqrt(2)
    return clean + noise


def sums(x):
    on = x[0::2]
    mid = x[1::2]
    ref = SIGNS * DIAG
    weights = np.zeros(64, dtype=complex)
    weights[:63] = (ref[:63] - ref[1:]) / 2
    seg_on = np.array([np.sum(on[8 * k : 8 * k + 8] * np.conj(ref[8 * k : 8 * k + 8])) for k in range(8)])
    seg_mid = np.array([np.sum(mid[8 * k : 8 * k + 8] * np.conj(weights[8 * k : 8 * k + 8])) for k in range(8)])
    energy = float(np.sum(np.abs(x) ** 2))
    return seg_on, seg_mid, energy


# FLOAT ESTIMATORS
def timing_curve(freq=0.0):
    """Noiseless ratio and on-time gain against delay, on the rising part around zero delay."""
    deltas = np.linspace(-0.5, 0.5, 201)
    ratios = []
    gains = []
    for d in deltas:
        x = burst_samples(np.random.default_rng(1), 1.0, 0.0, freq, d, 0.0, data_len=0)
        on, mid, _ = sums(x)
        ratios.append(np.sum(np.real(mid * np.conj(on))) / np.sum(np.abs(on) ** 2))
        gains.append(abs(np.sum(on)) / 64)
    ratios = np.array(ratios)
    low = high = len(deltas) // 2
    while low > 0 and ratios[low - 1] < ratios[low]:
        low -= 1
    while high < len(deltas) - 1 and ratios[high + 1] > ratios[high]:
        high += 1
    return deltas[low:high + 1], ratios[low:high + 1], np.array(gains)[low:high + 1]


def window_fraction():
    rng = np.random.default_rng(2)
    return np.mean([sums(burst_samples(rng, 1.0, 0.0, 0.0, 0.0, 0.0))[2] / 128 for _ in range(200)])


def estimate(seg_on, seg_mid, energy, cell, curve, curves, kappa):
    slope = np.sum(SLOPE_WEIGHTS * seg_on[1:] * np.conj(seg_on[:-1]))
    step = np.clip(np.angle(slope * np.exp(-2j * np.pi * cell / 16)), -np.pi / 16, np.pi / 16)
    omega = 2 * np.pi * cell / 128 + step / 8
    rotated = np.sum(seg_on * np.exp(-2j * np.pi * cell * np.arange(8) / 16))
    ratio = np.sum(np.real(seg_mid * np.conj(seg_on))) / np.sum(np.abs(seg_on) ** 2)
    row = curves[min(abs(cell), len(curves) - 1)]
    delta = float(np.interp(ratio, row[1], row[0]))
    seg_loss = math.sin(4 * omega) / (8 * math.sin(omega / 2)) if omega != 0 else 1.0
    slope_loss = abs(math.sin(4 * step) / (8 * math.sin(step / 2))) if step != 0 else 1.0
    phase = np.angle(rotated) - 3.5 * 2 * np.pi * cell / 128 - 31.5 * step / 8 + omega * delta
    if seg_loss < 0:
        phase += np.pi
    amp = abs(rotated) / (64 * abs(seg_loss) * slope_loss * np.interp(delta, curve[0], curve[2]))
    noise = max(energy / (128 * amp**2) - kappa, 2.0**-14)
    return phase, omega / (2 * np.pi) / 2, delta, amp, noise


def main():
    out = sys.argv[1]
    rng = np.random.default_rng(SEED)
    curve = timing_curve()
    curves = [timing_curve(row / 128) for row in range(16)]  # timing curves by start-of-burst cell
    kappa = window_fraction()
    rows = []
    ctx_plan = {}
    for case in range(CASES):
        pipe = case % 8
        ctx = pipe * 8 + (case // 8) % 8
        amp = float(np.exp(rng.uniform(np.log(40), np.log(3000))))
        esn0_db = rng.uniform(8, 30)
        sigma = amp / math.sqrt(10 ** (esn0_db / 10))
        freq = rng.uniform(-0.1, 0.1)
        phase = rng.uniform(-np.pi, np.pi)
        delta = rng.uniform(-0.25, 0.25)
        start = int(rng.integers(40, 2000))
        guard, rate = ctx_plan.setdefault(ctx, (int(rng.integers(0, 4000)), int(rng.integers(0, 4))))
        cell = int(np.clip(round(freq * 128), -24, 23))
        x = burst_samples(rng, amp, phase, freq, delta, sigma)
        seg_on, seg_mid, energy = sums(x)
        q = lambda v: int(np.clip(round(v), -SUM_MAX - 1, SUM_MAX))
        on_i = [(q(v.real), q(v.imag)) for v in seg_on]
        mid_i = [(q(v.real), q(v.imag)) for v in seg_mid]
        energy_i = int(round(energy))
        seg_on_q = np.array([complex(a, b) for a, b in on_i])
        seg_mid_q = np.array([complex(a, b) for a, b in mid_i])
        e_phase, e_freq, e_delta, e_amp, e_noise = estimate(seg_on_q, seg_mid_q, energy_i, cell, curve, curves, kappa)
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
        truth = {
            "phase": round(phase / (2 * np.pi) * 65536) % 65536,
            "freq": round(freq / 2 * 2**32),
            "tau": round(delta * 256),
            "amp": amp,
            "noise": (sigma / amp) ** 2,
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
        fields += [truth["phase"], truth["freq"] & 0xFFFFFFFF, truth["tau"] & 0x1FF]
        fields += [round(truth["amp"] * 256), round(truth["noise"] * 2**24), 1 if abs(freq) <= 0.05 else 0]
        rows.append(" ".join(f"{v:x}" for v in fields))
    with open(f"{out}/cases.txt", "w") as handle:
        handle.write(f"{len(rows):x}\n")
        handle.write("\n".join(rows) + "\n")
    print(f"{len(rows)} cases, window fraction {kappa:.6f}")


if __name__ == "__main__":
    main()
