#!/usr/bin/env python3

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import control  # noqa: E402
import receiver  # noqa: E402
import waveform  # noqa: E402

GUARD = 256
FRAME_START = 4000
NOISE_RMS = 100.0


def run(bursts, ebn0, rate, seed):
    rng = np.random.default_rng(seed)
    period = waveform.symbol_ticks(rate)
    length = 128
    entry = control.Entry(tick=2000, rate=rate, length=length, bin=3)
    amplitude = waveform.amplitude_for_esn0(ebn0 + 10 * np.log10(2), rate, NOISE_RMS)
    cycles = int(FRAME_START + 2000 + (length + 30) * period) // 2
    detected = false = 0
    for _ in range(bursts):
        burst = waveform.Burst(bin=3, offset=0, rate=rate, length=length,
                               arrival=FRAME_START + 2000 + rng.uniform(-0.5, 0.5) * period,
                               amplitude=amplitude, freq_error=rng.uniform(-0.1, 0.1) * waveform.symbol_rate(rate),
                               phase=rng.uniform(0, 2 * np.pi), bits=rng.integers(0, 2, 2 * (length - 64)))
        samples, _ = waveform.quantize(waveform.synthesize(cycles, [burst], NOISE_RMS, rng))
        detected += receiver.demodulate(samples, entry, FRAME_START, GUARD, loops=False) is not None
        empty, _ = waveform.quantize(waveform.synthesize(cycles, [], NOISE_RMS, rng))
        false += receiver.demodulate(empty, entry, FRAME_START, GUARD, loops=False) is not None
    return detected, false


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--bursts", type=int, default=4000)
    parser.add_argument("--ebn0", type=float, default=2.0)
    parser.add_argument("--rate", type=int, default=3)
    parser.add_argument("--seed", type=int, default=2)
    args = parser.parse_args()
    detected, false = run(args.bursts, args.ebn0, args.rate, args.seed)
    print("Eb/N0 %.1f dB, rate %d, %d bursts: detected %.2f%%, false detections %.3f%% of empty apertures"
          % (args.ebn0, args.rate, args.bursts, 100.0 * detected / args.bursts, 100.0 * false / args.bursts))


if __name__ == "__main__":
    main()
