#!/usr/bin/env python3
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "rtl" / "chan"))
import gen_chan_coeffs  # noqa: E402  prototype design, floating point

SAMPLE_RATE = 2.0e9 / 3.0
NUM_BINS = 32
TAPS = 512
FRAME_TICKS = 16
BIN_SPACING = SAMPLE_RATE / NUM_BINS
TICK_MASK = (1 << 48) - 1
FRAME_MASK = (1 << 44) - 1
SAMPLE_MAX = (1 << 17) - 1
PASS_EDGE = 11.2e6  # 16 Msym/s, roll-off 0.2, plus 10 % offset
STOP_EDGE = 2 * BIN_SPACING - PASS_EDGE  # first frequency that aliases onto the pass band
SETTLE_FRAMES = TAPS // FRAME_TICKS
BIAS_FRAMES = 4096
BIAS_NOISE_RMS = 20000.0
EXPECT_FRAC = 16


def tone(length, freq, amplitude, start, phase):
    n = np.arange(start, start + length)
    return amplitude * np.exp(1j * (2 * np.pi * freq / SAMPLE_RATE * n + phase))


def main():
    outdir = pathlib.Path(sys.argv[1])
    rng = np.random.default_rng(20261220)
    h = gen_chan_coeffs.prototype()

    # Ticks wrap past 2^48 in the middle of the run.
    cycles_before_wrap = 6000
    start_tick = (1 << 48) - 2 * cycles_before_wrap
    segments = []  # (ticks, samples)
    checks = []  # (first tick, last tick, bin, kind, reference power)
    total = 0

    def add(samples):
        nonlocal total
        segments.append(samples)
        total += len(samples)

    # NOISE
    add(rng.normal(0, 8000, 1600) + 1j * rng.normal(0, 8000, 1600))

    # TONES
    tone_bins = list(rng.permutation(NUM_BINS))
    offsets = [-PASS_EDGE, -6.0e6, 0.0, 5.5e6, PASS_EDGE, 2.4e6]
    seg_len = 44 * FRAME_TICKS * 2
    amplitude = 60000.0
    for number, k in enumerate(tone_bins):
        offset = offsets[number % len(offsets)]
        freq = k * BIN_SPACING + offset
        add(tone(seg_len, freq, amplitude, total, rng.uniform(0, 2 * np.pi)))
        first = total - seg_len + TAPS + 64
        last = total - 1
        for j in range(NUM_BINS):
            distance = abs(((freq - j * BIN_SPACING) + SAMPLE_RATE / 2) % SAMPLE_RATE - SAMPLE_RATE / 2)
            if j == k:
                checks.append((first, last, j, 0, amplitude**2))
            elif distance >= STOP_EDGE:
                checks.append((first, last, j, 1, amplitude**2))

    # SATURATION: square waves at the centre of bin 3 give a fundamental above full scale
    n = np.arange(total, total + 768)
    phase = 2 * np.pi * 3 / NUM_BINS * n
    add(SAMPLE_MAX * (np.sign(np.cos(phase) + 1e-9) + 1j * np.sign(np.sin(phase) + 1e-9)))

    # IMPULSE
    impulse = np.zeros(2048, dtype=complex)
    impulse_at = total + 700
    impulse[700] = 100000 - 70000j
    add(impulse)

    # MULTITONE AND NOISE, WITH A RESET IN THE MIDDLE
    mix_start = total
    length = 2400
    mix = rng.normal(0, 3000, length) + 1j * rng.normal(0, 3000, length)
    for k in range(NUM_BINS):
        mix += tone(length, k * BIN_SPACING + rng.uniform(-PASS_EDGE, PASS_EDGE), 2500, total, rng.uniform(0, 6.3))
    add(mix)

    # NOISE FOR THE MEAN ERROR OF EVERY BIN
    bias_start = total
    length = TAPS + BIAS_FRAMES * FRAME_TICKS
    add(rng.normal(0, BIAS_NOISE_RMS, length) + 1j * rng.normal(0, BIAS_NOISE_RMS, length))

    x = np.concatenate(segments)
    x = np.clip(np.round(x.real), -SAMPLE_MAX, SAMPLE_MAX) + 1j * np.clip(np.round(x.imag), -SAMPLE_MAX, SAMPLE_MAX)
    ticks = len(x)
    cycles = ticks // 2

    # RESET AND VALID
    rst_n = np.ones(cycles, dtype=int)
    valid = np.ones(cycles, dtype=int)
    valid[:5] = 0
    reset_start = (mix_start + 1000) // 2
    rst_n[reset_start : reset_start + 20] = 0
    valid[reset_start : reset_start + 31] = 0
    rst_n[:3] = 0
    good = np.repeat(valid, 2).astype(bool)

    # EXPECTED BINS
    # Frame f stands for ticks up to 16 f + 15; sample tick t is x[t - start_tick].
    first_frame_local = (TAPS - FRAME_TICKS) // FRAME_TICKS
    frames = []
    expected = []
    allowed = []
    required = []
    for local in range(first_frame_local, ticks // FRAME_TICKS - 1):
        newest = local * FRAME_TICKS + FRAME_TICKS - 1
        window = x[newest - TAPS + 1 : newest + 1][::-1]  # index m is tick newest - m
        ticks_abs = newest - np.arange(TAPS)
        folded = np.zeros(NUM_BINS, dtype=complex)
        np.add.at(folded, (start_tick + ticks_abs) % NUM_BINS, h * window)
        y = np.fft.fft(folded)
        expected.append(y)
        ok = bool(np.all(good[newest - TAPS + 1 : newest + 1]))
        allowed.append(ok)
        later = good[newest - TAPS + 1 : min(ticks, newest + 1 + 160)]
        required.append(ok and newest + 160 < ticks and bool(np.all(later)))
        frames.append(local)

    expected = np.array(expected)
    exp_re = np.clip(expected.real, -SAMPLE_MAX, SAMPLE_MAX)
    exp_im = np.clip(expected.imag, -SAMPLE_MAX, SAMPLE_MAX)

    def field(value, width):
        return int(value) & ((1 << width) - 1)

    with open(outdir / "stim.hex", "w") as f:
        for c in range(cycles):
            s0 = x[2 * c]
            s1 = x[2 * c + 1]
            word = (int(rst_n[c]) << 73) | (int(valid[c]) << 72)
            word |= field(s1.imag, 18) << 54 | field(s1.real, 18) << 36 | field(s0.imag, 18) << 18 | field(s0.real, 18)
            f.write(f"{word:019x}\n")
    with open(outdir / "expected.hex", "w") as f:
        for i in range(len(frames)):
            for k in range(NUM_BINS):
                re = int(np.round(exp_re[i, k] * EXPECT_FRAC))
                im = int(np.round(exp_im[i, k] * EXPECT_FRAC))
                f.write(f"{(field(im, 24) << 24) | field(re, 24):012x}\n")
    with open(outdir / "frames.hex", "w") as f:
        for i in range(len(frames)):
            f.write(f"{int(allowed[i]) | (int(required[i]) << 1):x}\n")

    first_frame = ((start_tick >> 4) + first_frame_local) & FRAME_MASK

    def frame_of(local_tick):
        return local_tick // FRAME_TICKS - first_frame_local

    with open(outdir / "checks.txt", "w") as f:
        for first, last, k, kind, power in checks:
            lo = frame_of(first + FRAME_TICKS)
            hi = frame_of(last) - 1
            f.write(f"{lo} {hi} {k} {kind} {power:.1f}\n")
    # frames whose window lies in the noise and that must be delivered
    bias = [i for i, local in enumerate(frames)
            if local * FRAME_TICKS + FRAME_TICKS - TAPS >= bias_start and required[i]]

    with open(outdir / "config.txt", "w") as f:
        f.write(f"{cycles} {len(frames)} {start_tick} {first_frame}\n")
        # impulse tick relative to the newest tick of frame index 0
        relative = impulse_at - (first_frame_local * FRAME_TICKS + FRAME_TICKS - 1)
        lo = frame_of(impulse_at)
        f.write(f"{relative} {lo} {lo + TAPS // FRAME_TICKS + 1}\n")
        f.write(f"{bias[0]} {bias[-1]}\n")
    print(f"cycles {cycles} frames {len(frames)} checks {len(checks)} start_tick {start_tick:x}")


if __name__ == "__main__":
    main()
