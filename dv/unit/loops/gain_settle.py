#!/usr/bin/env python3
"""Settle point of the decision-directed gain loop over random symbols and noise."""
import argparse
import math

import numpy as np

MODULATION_NAMES = ["QPSK", "8PSK", "16QAM"]


def constellation(modulation):
    """Points of a modulation at unit mean energy."""
    if modulation == 0:
        return np.array([1 + 1j, 1 - 1j, -1 + 1j, -1 - 1j]) / math.sqrt(2)
    if modulation == 1:
        return np.exp(1j * (np.pi / 8 + np.arange(8) * np.pi / 4))
    levels = np.array([-3.0, -1.0, 1.0, 3.0])
    return (levels[:, None] + 1j * levels[None, :]).ravel() / math.sqrt(10)


def nearest(modulation, y):
    points = constellation(modulation)
    return points[np.argmin(np.abs(y[:, None] - points[None, :]), axis=1)]


def mean_error(modulation, y):
    """Mean gain detector output sqrt(2) (|a|^2 - Re(y a*)), a the nearest point."""
    a = nearest(modulation, y)
    return float(np.mean(math.sqrt(2) * (np.abs(a) ** 2 - np.real(y * np.conj(a)))))


def settle(modulation, esn0_db, count=400_000, seed=1):
    """Gain g at which the mean error of y = g (s + n) is zero, and the mean energy of y there.

    The mean error falls through zero once near unit gain, so a bisection finds it."""
    rng = np.random.default_rng(seed)
    points = constellation(modulation)
    s = points[rng.integers(0, len(points), count)]
    sigma = math.sqrt(10 ** (-esn0_db / 10) / 2)
    x = s + sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    low, high = 0.5, 1.5
    if mean_error(modulation, low * x) <= 0 or mean_error(modulation, high * x) >= 0:
        raise RuntimeError(f"no settle point of {MODULATION_NAMES[modulation]} in {low} to {high}")
    for _ in range(40):
        middle = (low + high) / 2
        if mean_error(modulation, middle * x) > 0:
            low = middle
        else:
            high = middle
    gain = (low + high) / 2
    energy = float(np.mean(np.abs(gain * x) ** 2))
    return gain, energy


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--esn0", type=float, nargs="+", default=[8.0, 14.0])
    args = parser.parse_args()
    print("modulation  Es/N0 dB  signal gain  signal dB  symbol energy dB")
    for esn0 in args.esn0:
        for modulation, name in enumerate(MODULATION_NAMES):
            gain, energy = settle(modulation, esn0)
            print(
                f"{name:<10}  {esn0:8.1f}  {gain:11.4f}  {20 * math.log10(gain):9.3f}"
                f"  {10 * math.log10(energy):16.3f}"
            )


if __name__ == "__main__":
    main()
