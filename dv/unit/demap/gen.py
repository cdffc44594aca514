#!/usr/bin/env python3
"""Stimulus and expected LLRs and Es/N0 for the demapper test."""

import math
import pathlib
import sys

import numpy as np

SYM_ONE = 512
SYM_MAX = 2047
LLR_MAX = 31
NUM_CTX = 64


def ufloat(value):
    exponent = math.floor(math.log2(value))
    mant = int(round(value / 2.0**exponent * 2048))
    if mant == 4096:
        mant, exponent = 2048, exponent + 1
    return mant, exponent


def ufloat_value(mant, exponent):
    return mant / 2048 * 2.0**exponent


def llr_model(y, mant, exponent):
    if mant < 2048:
        return int(np.sign(y)) * LLR_MAX
    noise = ufloat_value(mant, exponent)
    value = math.floor(4 * math.sqrt(2) * y / SYM_ONE / noise + 0.5)
    return max(-LLR_MAX, min(LLR_MAX, value))


def esn0_model(symbols):
    """Decision-directed Es/N0 of the signal model: the signal is the mean of each symbol times
    its conjugate hard decision, the noise what is left of the mean power. A zero rail decides
    positive."""
    sign = lambda v: -1 if v < 0 else 1
    count = len(symbols)
    proj = sum(abs(re) + abs(im) for re, im in symbols)
    quad = sum(im * sign(re) - re * sign(im) for re, im in symbols)
    power = sum(re * re + im * im for re, im in symbols)
    signal = proj * proj + quad * quad
    noise = 2 * count * power - signal
    return round(160 * math.log10(max(signal, 1) / max(noise, 1)))


def main():
    outdir = pathlib.Path(sys.argv[1])
    rng = np.random.default_rng(20261220)

    # bursts: two rounds over every context
    bursts = []
    for round_index in range(2):
        for ctx in rng.permutation(NUM_CTX):
            count = int(rng.integers(64, 160))
            esn0_db = float(rng.uniform(-6, 12))
            noise = 10 ** (-esn0_db / 10)
            mant, exponent = ufloat(noise)
            kind = rng.integers(0, 20)
            if kind == 0:
                mant = int(rng.integers(0, 2048))  # no leading one: saturate
            elif kind == 1:
                exponent = -20
            elif kind == 2:
                exponent = 12
            bits = rng.integers(0, 2, size=(count, 2))
            clean = (1 - 2 * bits) * SYM_ONE / math.sqrt(2)
            sigma = math.sqrt(10 ** (-esn0_db / 10) / 2) * SYM_ONE
            noisy = clean + rng.normal(0, sigma, size=(count, 2))
            if rng.integers(0, 8) == 0:
                noisy *= 5  # drive the rails into clipping
            symbols = [
                (int(np.clip(round(re), -SYM_MAX - 1, SYM_MAX)),
                 int(np.clip(round(im), -SYM_MAX - 1, SYM_MAX)))
                for re, im in noisy
            ]
            bursts.append(
                {"ctx": int(ctx), "mant": mant, "exp": exponent, "symbols": symbols,
                 "round": round_index}
            )

    # high Es/N0 up to noiseless symbols, and long bursts at full-scale rails, so that the Es/N0
    # sums reach their widest and the noise term its smallest
    high = np.random.default_rng(20261221)
    for k, ctx in enumerate(high.permutation(NUM_CTX)[:24]):
        count = int(high.integers(64, 600)) if k < 20 else 4032
        bits = high.integers(0, 2, size=(count, 2))
        clean = (1 - 2 * bits) * SYM_ONE / math.sqrt(2)
        if k < 16:
            esn0_db = float(high.uniform(20, 70))
            noisy = clean + high.normal(0, math.sqrt(10 ** (-esn0_db / 10) / 2) * SYM_ONE, size=(count, 2))
        elif k < 20:
            noisy = clean
        else:
            noisy = (1 - 2 * bits) * (SYM_MAX - high.integers(0, 3, size=(count, 2)))
        mant, exponent = ufloat(1e-3)
        symbols = [
            (int(np.clip(round(re), -SYM_MAX - 1, SYM_MAX)),
             int(np.clip(round(im), -SYM_MAX - 1, SYM_MAX)))
            for re, im in noisy
        ]
        bursts.append(
            {"ctx": int(ctx), "mant": mant, "exp": exponent, "symbols": symbols, "round": 2}
        )

    # cycle schedule: a context is armed, gets its acquisition result and then
    # its symbols on its pipe, interleaved with the other contexts of the pipe
    stim = []
    expected_llr = {lane: [] for lane in range(4)}
    expected_esn0 = {lane: [] for lane in range(4)}
    pending = list(bursts)
    active = {pipe: [] for pipe in range(8)}
    busy = set()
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
                events.append(f"A {burst['ctx']}")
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
            lane = pipe >> 1
            expected_llr[lane].append(
                (burst["ctx"], first, last, llr_model(re, burst["mant"], burst["exp"]),
                 llr_model(im, burst["mant"], burst["exp"]))
            )
            burst["next"] += 1
            # the loops give a context one sample per 10 cycles, two per symbol
            burst["ready"] = cycle + int(rng.integers(20, 26))
            if last:
                expected_esn0[lane].append((burst["ctx"], esn0_model(burst["symbols"])))
                active[pipe].remove(burst)
                burst["done_cycle"] = cycle
        # a context is free again well after its last symbol
        for burst in bursts:
            if burst.get("done_cycle") is not None and cycle - burst["done_cycle"] == 20:
                busy.discard(burst["ctx"])
        stim.extend(events)
        stim.append("C")
        cycle += 1

    # reset in the middle of a burst, then a burst from the first cycle after it
    for _ in range(40):
        stim.append("C")
    stim.append("I")
    lane_ctx = 21
    stim.append(f"A {lane_ctx}")
    stim.append(f"Q {lane_ctx} 3000 {(-3) & 63}")
    stim.append("C")
    for k in range(30):
        stim.append(f"S {lane_ctx >> 3} {lane_ctx} {int(k == 0)} 0 {int(rng.integers(-600, 600))} "
                    f"{int(rng.integers(-600, 600))}")
        stim.append("C")
    stim.append("R")
    mant, exponent = ufloat(0.3)
    stim.append(f"A {lane_ctx}")
    stim.append(f"Q {lane_ctx} {mant} {exponent & 63}")
    stim.append("C")
    symbols = [(int(rng.integers(-700, 700)), int(rng.integers(-700, 700))) for _ in range(70)]
    lane = lane_ctx >> 4
    for k, (re, im) in enumerate(symbols):
        last = int(k == len(symbols) - 1)
        stim.append(f"S {lane_ctx >> 3} {lane_ctx} {int(k == 0)} {last} {re} {im}")
        expected_llr[lane].append(
            (lane_ctx, int(k == 0), last, llr_model(re, mant, exponent), llr_model(im, mant, exponent))
        )
        stim.append("C")
    expected_esn0[lane].append((lane_ctx, esn0_model(symbols)))

    (outdir / "stim.txt").write_text("\n".join(stim) + "\n")
    with open(outdir / "llr.txt", "w") as out:
        for lane in range(4):
            for ctx, first, last, llr0, llr1 in expected_llr[lane]:
                out.write(f"{lane} {ctx} {first} {last} {llr0} {llr1}\n")
    with open(outdir / "esn0.txt", "w") as out:
        for lane in range(4):
            for ctx, value in expected_esn0[lane]:
                out.write(f"{lane} {ctx} {value}\n")
    saturated = sum(abs(e[3]) == LLR_MAX for lane in expected_llr.values() for e in lane)
    total = sum(len(v) for v in expected_llr.values())
    print(f"{cycle} cycles, {total} symbols, {saturated} saturated in-phase LLRs")


if __name__ == "__main__":
    main()
