#!/usr/bin/env python3
"""Two-sample-per-symbol QPSK bursts with residual offsets for the loop engines."""
import math
import sys

import numpy as np

SEED = 77
ROLLOFF = 0.2
PREAMBLE = 0xF63035966FCBD51F
LENGTH = 600
HISTORY = 8
SPAN = 12
RATE = 3  # 16 Msym/s
AMP = 2000.0
# pipe and slot of every burst, eight on pipe 0 and two on pipe 5
CONTEXTS = [(0, s) for s in range(8)] + [(5, 2), (5, 6)]
ROUNDS = 2  # the second round reuses every context


def rc_pulse(t):
    t = np.asarray(t, dtype=float)
    den = 1 - (2 * ROLLOFF * t) ** 2
    near = np.abs(den) < 1e-9
    out = np.sinc(t) * np.cos(np.pi * ROLLOFF * t) / np.where(near, 1.0, den)
    return np.where(near, np.pi / 4 * np.sinc(1 / (2 * ROLLOFF)), out)


def main():
    out = sys.argv[1]
    rng = np.random.default_rng(SEED)
    signs = np.array([-1.0 if (PREAMBLE >> k) & 1 else 1.0 for k in range(64)])
    pops = 2 * LENGTH - 116
    lines = [f"{ROUNDS * len(CONTEXTS):x} {pops:x} {LENGTH:x}"]
    for number, (pipe, slot) in enumerate(CONTEXTS * ROUNDS):
        pull_in = number % len(CONTEXTS) == 0  # large initial errors for the loops to remove
        esn0_db = 30.0 if pull_in else 20.0 if number % 3 != 2 else 10.0
        # residual after select, up to the full offset of the specification in the second round
        span = 0.002 if number < len(CONTEXTS) else 0.1
        freq = rng.uniform(-span, span)  # cycles per symbol
        phase = rng.uniform(-np.pi, np.pi)
        delta = rng.uniform(-0.2, 0.2)  # symbols
        drift = rng.uniform(-2e-5, 2e-5)
        amp = AMP * 10 ** (rng.uniform(-2, 2) / 20)

        # acquisition estimates with errors
        # about three times the rms error of the acquisition estimates
        est_phase = phase + rng.uniform(-0.15, 0.15)
        est_freq = freq + rng.uniform(-0.0006, 0.0006)
        est_delta = delta + rng.uniform(-0.04, 0.04)
        est_amp = amp * 10 ** (rng.uniform(-1, 1) / 20)
        if pull_in:
            est_phase = phase + 0.2
            est_freq = freq + 0.0006
            est_delta = delta + 0.15

        data_bits = rng.integers(0, 4, LENGTH - 64)
        data = ((1 - 2 * (data_bits & 1)) + 1j * (1 - 2 * (data_bits >> 1))) / math.sqrt(2)
        symbols = np.concatenate([signs * (1 + 1j) / math.sqrt(2), data])
        i = np.arange(pops + 4)
        t = (i + 128 - HISTORY) / 2 * (1 + drift) - delta
        near = np.round(t).astype(int)
        x = np.zeros(len(t), dtype=complex)
        for offset in range(-SPAN, SPAN + 1):
            k = near + offset
            ok = (k >= 0) & (k < LENGTH)
            x[ok] += symbols[k[ok]] * rc_pulse(t[ok] - k[ok])
        sigma = amp / math.sqrt(10 ** (esn0_db / 10))
        noise = sigma * (rng.standard_normal(len(t)) + 1j * rng.standard_normal(len(t))) / math.sqrt(2)
        x = amp * np.exp(1j * (phase + 2 * np.pi * freq * t)) * x + noise

        gain = 512 / est_amp
        exponent = math.floor(math.log2(gain))
        mant = min(4095, round(gain / 2**exponent * 2048))
        tau = round(est_delta * 256)
        acq_phase = round(est_phase / (2 * np.pi) * 65536) % 65536
        acq_freq = round(est_freq / 2 * 2**32)
        d = 8 >> RATE
        report = round(freq / 2 * 2**32 * 6 / (125 * d))
        report_tol = round(0.0005 / 2 * 2**32 * 6 / (125 * d))  # 0.05 percent of the symbol rate
        ctx = pipe * 8 + slot
        head = [ctx, tau & 0x1FF, acq_phase, acq_freq & 0xFFFFFFFF, mant, exponent & 0x3F]
        head += [report & 0xFFFFFFFF, report_tol, 2 if pull_in else 1 if esn0_db >= 20 else 0]
        lines.append(" ".join(f"{v:x}" for v in head))
        re = np.clip(np.round(x.real), -32768, 32767).astype(int)
        im = np.clip(np.round(x.imag), -32768, 32767).astype(int)
        lines.append(" ".join(f"{(a & 0xFFFF):x} {(b & 0xFFFF):x}" for a, b in zip(re, im)))
        lines.append(" ".join(f"{b:x}" for b in data_bits))
    with open(f"{out}/bursts.txt", "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"{ROUNDS * len(CONTEXTS)} bursts of {LENGTH} symbols, {pops} samples each")


if __name__ == "__main__":
    main()
