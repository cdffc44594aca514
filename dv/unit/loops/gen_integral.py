#!/usr/bin/env python3
"""Bursts of the carrier term case: 20 dB bursts of the edge lengths, whose every loop update the
testbench checks for the carrier proportional and integral shifts of its stage.

The stage 0 shifts are 2 and 5, so stages 1 and 2 take 3 and 7, then 4 and 9, and the integral
term, two steps apart between stages, is told apart from its neighbours' by any carrier error that
is not zero.
"""
import sys

import gen

INTEGRAL_GAINS = gen.STAGE_TIMING | (0x05 << 8) | 0x02
INTEGRAL_MISC = 0x0006_0106


def integral_rounds(lengths):
    return [f"{INTEGRAL_GAINS:x} {INTEGRAL_MISC:x}" for _ in lengths]


gen.integral_rounds = integral_rounds
gen.CASES["stage_integral"] = dict(gen.CASES["stage_edges"], seed=29)

if __name__ == "__main__":
    sys.argv = [sys.argv[0], "--case", "stage_integral"] + sys.argv[1:]
    gen.main()
