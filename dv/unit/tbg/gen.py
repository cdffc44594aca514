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
# mod: 0 QPSK, 1 8PSK, 2 16QAM; flip: TBG_FLIP, None for a random word
# channel: soft-bit signs the channel inverts; extra: LLRs sent past the payload
# mixed: LLR groups of 1 to 4 at random instead of one symbol's m
QPSK_BURSTS = [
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

# The 16QAM pattern 0xCCFCFFCF repeats eight outer symbols whose signs follow the pulse closely
# enough at level 65535 to take |v| past 2^17 and the output into saturation.
HIGHER_BURSTS = [
    dict(kind=0, mod=1, rate=3, length=128, bin=6, offset=0, level=1000, fixed=0, pattern=0, flip=0, channel=5),
    dict(kind=0, mod=1, rate=0, length=131, bin=30, offset=0x0ABCDEF1, level=300, fixed=1, pattern=0x5A0FC396,
         flip=0xFFFFFFFF, channel=0),
    dict(kind=0, mod=1, rate=1, length=250, bin=1, offset=-0x00345678, level=65535, fixed=0, pattern=0,
         flip=None, channel=3, extra=6, mixed=1),
    dict(kind=4, mod=1, rate=2, length=170, bin=17, offset=0x7FFFFFFF, level=4000, fixed=0, pattern=0,
         flip=None, channel=5),
    dict(kind=3, mod=1, rate=2, length=140, bin=21, offset=-5, level=800, fixed=0, pattern=0, flip=None, channel=5),
    dict(kind=0, mod=2, rate=3, length=128, bin=8, offset=0, level=1000, fixed=0, pattern=0, flip=0x00010001,
         channel=5),
    dict(kind=0, mod=2, rate=0, length=133, bin=29, offset=0x01234567, level=65535, fixed=1, pattern=0xCCFCFFCF,
         flip=0, channel=0),
    dict(kind=0, mod=2, rate=2, length=1000, bin=25, offset=-0x00200000, level=1200, fixed=1, pattern=0x3C5A9617,
         flip=None, channel=0, extra=5, mixed=1),
    dict(kind=0, mod=2, rate=3, length=4096, bin=4, offset=0x00100000, level=700, fixed=0, pattern=0,
         flip=None, channel=7),
    dict(kind=2, mod=2, rate=3, length=300, bin=13, offset=0x00400000, level=1500, fixed=1, pattern=0x0000FFFF,
         flip=None, channel=5),
    dict(kind=1, mod=2, rate=3, length=128, bin=10, offset=0, level=2000, fixed=0, pattern=0, flip=None, channel=5),
    dict(kind=5, mod=2, rate=1, length=150, bin=12, offset=0x00300000, level=500, fixed=0, pattern=0, flip=None,
         channel=0),
    dict(kind=4, mod=2, rate=1, length=222, bin=19, offset=0x00050000, level=2500, fixed=0, pattern=0,
         flip=None, channel=4, mixed=1),
    dict(kind=0, mod=1, rate=3, length=512, bin=27, offset=0x00012345, level=900, fixed=0, pattern=0,
         flip=0x00000004, channel=0),
]

BURSTS = [dict(mod=0, **burst) for burst in QPSK_BURSTS] + HIGHER_BURSTS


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

BITS_PER_SYMBOL = [2, 3, 4]


def constellations():
    """Unit-energy points by label, label bit j being b_j, from the specification's Modulations."""
    qpsk = {}
    for label in range(4):
        qpsk[label] = complex(1 - 2 * (label & 1), 1 - 2 * (label >> 1 & 1)) / math.sqrt(2)
    psk = {}
    ring = ["000", "001", "101", "100", "110", "111", "011", "010"]  # b0 b1 b2 from k = 0
    for k, text in enumerate(ring):
        label = sum(int(bit) << j for j, bit in enumerate(text))
        psk[label] = complex(math.cos(math.pi / 8 + k * math.pi / 4), math.sin(math.pi / 8 + k * math.pi / 4))
    qam = {}
    for a in (-3, -1, 1, 3):
        for c in (-3, -1, 1, 3):
            label = int(a < 0) | int(c < 0) << 1 | int(abs(a) == 3) << 2 | int(abs(c) == 3) << 3
            qam[label] = complex(a, c) / math.sqrt(10)
    return [qpsk, psk, qam]


def rails_by_label():
    """Integer rails X with X / 256 the point scaled so that a QPSK rail is 1."""
    tables = []
    for m, points in zip(BITS_PER_SYMBOL, constellations()):
        assert sorted(points) == list(range(1 << m))
        energy = sum(abs(z) ** 2 for z in points.values()) / len(points)
        assert abs(energy - 1.0) < 1e-12
        # b0 and b1 are the signs, and the 8PSK b2 marks |v| > |u|
        for label, z in points.items():
            assert (label & 1, label >> 1 & 1) == (int(z.real < 0), int(z.imag < 0))
            if m == 3:
                assert label >> 2 == int(abs(z.imag) > abs(z.real))
        scale = 256 * math.sqrt(2)
        tables.append({label: (round_away(scale * z.real), round_away(scale * z.imag)) for label, z in points.items()})
    # the magnitudes the specification lists
    assert {abs(x) for rails in tables[0].values() for x in rails} == {256}
    assert {abs(x) for rails in tables[1].values() for x in rails} == {334, 139}
    assert {abs(x) for rails in tables[2].values() for x in rails} == {114, 343}
    return tables


RAILS = rails_by_label()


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
    """Label of every symbol, b_j in bit j. A preamble symbol's bit stands on b0 and b1."""
    m = BITS_PER_SYMBOL[burst["mod"]]
    out = []
    for k in range(burst["length"]):
        if k < 64:
            b = (burst["preamble"] >> k) & 1
            out.append(b | b << 1)
        else:
            i = k - 64
            out.append(sum(bits[m * i + j] << j for j in range(m)))
    return out


def rails(burst, label, k):
    if k < 64:
        return (256 * (1 - 2 * (label & 1)), 256 * (1 - 2 * (label >> 1 & 1)))
    return RAILS[burst["mod"]][label]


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
                x_re, x_im = rails(burst, syms[k], k)
                s_re += COEF[p][i] * x_re
                s_im += COEF[p][i] * x_im
        level = burst["level"]
        v_re = (level * s_re + (1 << 18)) >> 19
        v_im = (level * s_im + (1 << 18)) >> 19
        PEAKS["v"] = max(PEAKS["v"], abs(v_re), abs(v_im))
        phase = (offset * (f - f0)) % (1 << 32)
        q = ((phase + (1 << 21)) >> 22) % 1024
        c = round_away(32767 * math.cos(2 * math.pi * q / 1024))
        s = round_away(32767 * math.sin(2 * math.pi * q / 1024))
        y_re = (v_re * c - v_im * s + (1 << 14)) >> 15
        y_im = (v_re * s + v_im * c + (1 << 14)) >> 15
        if saturate(y_re) != y_re or saturate(y_im) != y_im:
            PEAKS["saturated"] += 1
        y_re, y_im = saturate(y_re), saturate(y_im)
        samples.append((f, y_re, y_im))
    return samples


PEAKS = {"v": 0, "saturated": 0}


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
        bits = payload_bits(burst, BITS_PER_SYMBOL[burst["mod"]] * (burst["length"] - 64))
        sent = [b ^ ((burst["flip"] >> (n % 32)) & 1) for n, b in enumerate(bits)]
        syms = symbols(burst, bits)
        samples = shape(burst, symbols(burst, sent))
        flips = sorted(rng.sample(range(len(bits)), burst["channel"]))
        lines.append(
            f"{burst['kind']} {burst['start']:012x} {burst['length']} {burst['rate']} {burst['bin']} "
            f"{burst['offset'] & 0xFFFFFFFF:08x} {burst['level']} {burst['fixed']} {burst['pattern']:08x} "
            f"{burst['preamble']:016x} {burst['flip']:08x} {len(samples)} {len(syms)} {len(bits)} {len(flips)} "
            f"{burst['mod']} {burst.get('extra', 0)} {burst.get('mixed', 0)}"
        )
        lines.extend(f"{f:011x} {re} {im}" for f, re, im in samples)
        lines.extend(str(label) for label in syms)
        lines.append("".join(str(b) for b in bits))
        lines.extend(str(i) for i in flips)
    (outdir / "bursts.txt").write_text("\n".join(lines) + "\n")
    # The 19-bit scaled sample and the output saturation must both be reached.
    assert PEAKS["v"] >= 1 << 17, PEAKS
    assert PEAKS["saturated"] > 0, PEAKS
    print(f"{len(BURSTS)} bursts, largest |v| {PEAKS['v']}, {PEAKS['saturated']} saturated samples")


if __name__ == "__main__":
    main()
