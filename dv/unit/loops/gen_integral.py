#!/usr/bin/env python3
"""Bursts of the carrier term case: 20 dB bursts of the stage edge lengths, whose every loop update
the testbench checks for the carrier proportional and integral shifts of its stage."""
import sys

import gen

if __name__ == "__main__":
    sys.argv = [sys.argv[0], "--case", "stage_integral"] + sys.argv[1:]
    gen.main()
