#!/usr/bin/env python3
"""Bursts of the gain stage edge test with the carrier integral gain alone in the gained stage.

An integral gain of one (shift 0) first turns the phase on the symbol after the first symbol of
its stage, as the proportional gain does. An integrator alone never settles, and over a few symbols
it can reach a quarter turn a symbol and lock there, so the gained stage lasts one symbol and every
stage after it runs a damped loop, which brings the integrator back to the residual frequency
before the burst's frequency report. A round whose gained stage has no
symbols first moves on the symbol after the damped stage's first.
"""
import sys

import gen

STAGE_OFF = gen.STAGE_TIMING | 0x1F | (0x1F << 8)
STAGE_INTEGRAL = gen.STAGE_TIMING | 0x1F
STAGE_DAMPED = gen.STAGE_TIMING | (0x03 << 8)

# first symbols of stages 1 and 2, and the stage that carries the integral gain alone
ROUNDS = [
    (20, 21, 1),
    (60, 61, 1),
    (0, 1, 1),
    (1, 120, 0),
    (1, 1, 0),
    (100, 101, 1),
    (0, 5, 0),
    (50, 50, 1),
    (0, 0, 1),
]


def stage_rounds(length):
    data_symbols = length - gen.PREAMBLE_LEN
    rows = []
    for first_one, first_two, gained in ROUNDS:
        words = [STAGE_OFF if s < gained else STAGE_INTEGRAL if s == gained else STAGE_DAMPED for s in range(3)]
        moving = [n for n in range(data_symbols) if gen.stage_of(n, first_one, first_two) >= gained]
        moved = moving[0] + 1 if moving and moving[0] + 1 < data_symbols else -1
        symbols = (first_two << 16) | first_one
        rows.append(f"{symbols:x} {words[0]:x} {words[1]:x} {words[2]:x} {gen.STAGE_MISC:x} {moved}")
    return rows


gen.stage_rounds = stage_rounds
gen.CASES["stage_edges"] = dict(gen.CASES["stage_edges"], rounds=len(ROUNDS), seed=29)

if __name__ == "__main__":
    sys.argv = [sys.argv[0], "--case", "stage_edges"] + sys.argv[1:]
    gen.main()
