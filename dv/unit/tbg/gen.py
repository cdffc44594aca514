#!/usr/bin/env python3
"""Test bursts for the generator testbench, shaped by a floating-point reading of the specification."""

import math
import random
import sys
from pathlib import Path

PREAMBLE_DEFAULT = 0xF63035966FCBD51F
BIN_MAX = (1 << 17) - 1

# kind: 0 sent and checked to its last soft bit, 1 late, 2 aborted, 3 datapath reset,
# 4 sent and checked until the context's release, 5 sent with no context armed
# flip: TBG_FLIP, None for a random word; channel: soft-bit signs the channel inverts
BURSTS = [
    dict(kind=0, rate=3, length=128, bin=5, offset=0, level=1000, fixed=0, pattern=0, flip=0, channel=5),
    dict(kind=0, rate=0, length=130, bin=31, offset=0x01234567, level=300, fixed=1, pattern=0xA5C30F1E,
         flip=0xFFFFFFFF, channel=0),
    dict(kind=0, rate=1, length=200, bin=0, offset=-0x00876543, level=65535, fixed=0, pattern=0,
         flip=0x00020000, channel=0),
    dict(kind=4, rate=2, length=160, bin=16, offset=0x7FFFFFFF, level=4000, fixed=0, pattern=0,
         flip=None, channel=5),
    dict(kind=1, rate=3, length=128, bin=9, offset=0, level=2000, fixed=0, pattern=0, flip=None, channel=5),
    dict(kind=2, rate=3, length=300, bin=12, offset=0x00400000, level=1500, fixed=1, pattern=0x0000FFFF,
         flip=None, channel=5),
    dict(kind=3, rate=2, length=140, bin=20, offset=-5, level=800, fixed=0, pattern=0, flip=None, channel=5),
    dict(kind=0, rate=3, length=4096, bin=3, offset=0x00100000, level=700, fixed=0, pattern=0,
         flip=None, channel=5),
    dict(kind=0, rate=3, length=141, bin=7, offset=0x00012345, level=900, fixed=0, pattern=0,
         flip=0x00000004, channel=0),
    dict(kind=0, rate=2, length=1000, bin=26, offset=-0x00200000, level=1200, fixed=1, pattern=0x3C5A9617,
         flip=None, channel=0),
    dict(kind=0, rate=3, length=207, bin=14, offset=0, level=600, fixed=0, pattern=0, flip=None, channel=7),
    dict(kind=5, rate=1, length=150, bin=11, offset=0x00300000, level=500, fixed=0, pattern=0, flip=None, channel=0),
    dict(kind=5, rate=3, length=128, bin=2, offset=0, level=800, fixed=1, pattern=0x12345678, flip=0, channel=0),
]


def round_away(x):
    return int(math.floor(abs(x) + 0.5)) * (1 if x >= 0 else -1)


def pulse(t, beta=0.2):
    """Root raised cosine of unit symbol period."""
    if t == 0.0:
        return 1.0 - beta + 4.0 * beta / math.pi
    if abs(abs(t) - 1.0 / (4.0 * beta)) < 1e-12:
        return (beta / math.sqrt(2.0)) * (
            (1 + 2 / math.pi) * math.sin(math.pi / (4 * beta)) + (1 - 2 / math.pi) * math.cos(math.pi / (4 * beta))
        )
    num = math.sin(math.pi * t * (1 - beta)) + 4 * beta * t * math.cos(math.pi * t * (1 + beta))
    return num / (math.pi * t * (1 - (4 * beta * t) ** 2))


COEF = [[round_away(2048 * pulse(i - 6 + p / 64.0) / pulse(0.0)) for i in range(12)] for p in range(65)]


def payload_bits(burst, count):
    if burst["fixed"]:
        return [(burst["pattern"] >> (n % 32)) & 1 for n in range(count)]
    history = [1] * 15  # b(n-15) .. b(n-1)
    bits = []
    for _ in range(count):
        bit = history[-15] ^ history[-14]
        bits.append(bit)
        history.append(bit)
    return bits


def symbols(burst, bits):
    out = []
    for k in range(burst["length"]):
        if k < 64:
            b = (burst["preamble"] >> k) & 1
            out.append((b, b))
        else:
            m = k - 64
            out.append((bits[2 * m], bits[2 * m + 1]))
    return out


def saturate(x):
    return max(-BIN_MAX - 1, min(BIN_MAX, x))


def shape(burst, syms):
    start = burst["start"]
    d = 8 >> burst["rate"]
    n = burst["length"]
    # sixths of a tick: t_f = 16 f - 240.5, window S - 6T <= t_f < S + (N + 5) T
    f0 = -((-(6 * start - 1500 * d + 1443)) // 96)
    f_end = -((-(6 * start + 250 * d * (n + 5) + 1443)) // 96)
    samples = []
    offset = burst["offset"] & 0xFFFFFFFF
    for f in range(f0, f_end):
        pos = 96 * f - 1443 - 6 * start + 1500 * d
        k0 = pos // (250 * d) - 6
        a = pos % (250 * d)
        p = (64 * a + 125 * d) // (250 * d)
        s_re = s_im = 0
        for i in range(12):
            k = k0 + 6 - i
            if 0 <= k < n:
                b_re, b_im = syms[k]
                s_re += COEF[p][i] * (1 - 2 * b_re)
                s_im += COEF[p][i] * (1 - 2 * b_im)
        level = burst["level"]
        v_re = (level * s_re + 1024) >> 11
        v_im = (level * s_im + 1024) >> 11
        phase = (offset * (f - f0)) % (1 << 32)
        q = ((phase + (1 << 21)) >> 22) % 1024
        c = round_away(32767 * math.cos(2 * math.pi * q / 1024))
        s = round_away(32767 * math.sin(2 * math.pi * q / 1024))
        y_re = saturate((v_re * c - v_im * s + (1 << 14)) >> 15)
        y_im = saturate((v_re * s + v_im * c + (1 << 14)) >> 15)
        samples.append((f, y_re, y_im))
    return samples


def main():
    outdir = Path(sys.argv[1])
    rng = random.Random(7)
    lines = []
    for index, burst in enumerate(BURSTS):
        burst = dict(burst)
        burst["preamble"] = PREAMBLE_DEFAULT if index != 3 else rng.getrandbits(64)
        burst["start"] = rng.randrange(1 << 20, 1 << 40)
        if burst["flip"] is None:
            burst["flip"] = rng.getrandbits(32)
        # The symbol list is written unflipped, and the samples are shaped from the sent bits.
        bits = payload_bits(burst, 2 * (burst["length"] - 64))
        sent = [b ^ ((burst["flip"] >> (n % 32)) & 1) for n, b in enumerate(bits)]
        syms = symbols(burst, bits)
        samples = shape(burst, symbols(burst, sent))
        flips = sorted(rng.sample(range(len(bits)), burst["channel"]))
        lines.append(
            f"{burst['kind']} {burst['start']:012x} {burst['length']} {burst['rate']} {burst['bin']} "
            f"{burst['offset'] & 0xFFFFFFFF:08x} {burst['level']} {burst['fixed']} {burst['pattern']:08x} "
            f"{burst['preamble']:016x} {burst['flip']:08x} {len(samples)} {len(syms)} {len(bits)} {len(flips)}"
        )
        lines.extend(f"{f:011x} {re} {im}" for f, re, im in samples)
        lines.extend(f"{b_re | (b_im << 1)}" for b_re, b_im in syms)
        lines.append("".join(str(b) for b in bits))
        lines.extend(str(i) for i in flips)
    (outdir / "bursts.txt").write_text("\n".join(lines) + "\n")
    print(f"{len(BURSTS)} bursts")


if __name__ == "__main__":
    main()
