import sys
from fractions import Fraction
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "rtl" / "select"))
import gen_select_tables as tables  # noqa: E402

HALFBAND = tables.halfband_taps()
RRC_TABLE = tables.rrc_table() / float(tables.RRC_SCALE)
FRAME_TICKS = 16
CHANNEL_DELAY = Fraction(481, 2)  # frame f stands for tick 16 f + 15 - 255.5
HISTORY_FRAMES = (160, 68, 24, 3)  # lead for full filter history, rate codes 0 to 3
START_MARGIN = 2  # frames a context may start before the frame of its arm tick
SEL_FLUSH = 8  # samples fed past the first sample at or after close
MF_HISTORY = 20  # wideband samples past the newest position of the last output window's centre
RRC_LOOKAHEAD = 16  # newest wideband sample of an output's window, from the sample at its position


def decimation(rate):
    return 8 >> rate


def sample_tick6(open_tick, rate, index):
    """Tick of output sample n, times six."""
    return 6 * open_tick + 125 * decimation(rate) * index


def last_index(open_tick, close_tick, rate):
    """Index of the sample flagged last."""
    n = 0
    while sample_tick6(open_tick, rate, n) < 6 * close_tick:
        n += 1
    return n + SEL_FLUSH


def output_count(open_tick, close_tick, rate):
    return last_index(open_tick, close_tick, rate) + 1


def feed_end_tick(open_tick, close_tick, rate):
    """First tick at or after the last sample."""
    tick6 = sample_tick6(open_tick, rate, last_index(open_tick, close_tick, rate))
    return -(-tick6 // 6)


def mixer_index(k, offset):
    phase = (k * (offset & 0xFFFFFFFF)) & 0xFFFFFFFF
    return ((phase + (1 << 21)) >> 22) & 1023


def start_lead(open_tick, arm_tick, rate):
    """Frames between the first frame a context uses and the frame of its open tick.

    A late arm rounds the lead down to a whole number of decimated samples, so the wideband
    grid keeps the same phase against the open tick at every lead."""
    ahead = open_tick // FRAME_TICKS - arm_tick // FRAME_TICKS
    d = decimation(rate)
    return min(HISTORY_FRAMES[rate], (ahead + START_MARGIN) // d * d)


def wide_phase768(open_tick, rate):
    """Wideband position of output 0, in 1/768 of a wideband sample past wideband sample 0."""
    d = decimation(rate)
    return (48 * (open_tick % FRAME_TICKS) + 24 + (768 if d > 1 else 0)) // d


def wide_tick6(open_tick, rate, m):
    """Tick that wideband sample m stands for, times six."""
    d = decimation(rate)
    tick6 = Fraction(6 * 16 * d) * (m - Fraction(wide_phase768(open_tick, rate), 768)) + 6 * open_tick
    assert tick6.denominator == 1
    return int(tick6)


def context_output(bins, open_tick, close_tick, rate, bin_index, offset, arm_tick, extra_history=0):
    """Return the complex outputs of one context, the first frame it used, its wideband samples
    and the position of output 0 past wideband sample 0 in 1/768 sample.

    extra_history frames (a multiple of the decimation) are fed before the frame the start rule
    gives, with the NCO run back from its zero phase on that frame, for a reference with a
    longer filter history. A negative value feeds fewer frames."""
    stages = 3 - rate
    rule_frame = open_tick // FRAME_TICKS - start_lead(open_tick, arm_tick, rate)
    first_frame = rule_frame - extra_history
    frames = bins.shape[0]
    x = np.zeros(frames - first_frame, dtype=complex)
    lo = max(first_frame, 0)
    x[lo - first_frame :] = bins[lo:, bin_index]
    k = np.arange(len(x)) - extra_history
    index = np.array([mixer_index(int(i), offset) for i in k])
    y = x * np.exp(-2j * np.pi * index / 1024.0)

    # sample times: start and spacing in ticks
    start = Fraction(FRAME_TICKS * first_frame) - CHANNEL_DELAY
    spacing = Fraction(FRAME_TICKS)
    centre = (len(HALFBAND) - 1) // 2
    for _ in range(stages):
        y = np.convolve(y, HALFBAND)[: len(y)][1::2]
        # output m is computed at input 2m + 1 and stands for input 2m + 1 - centre
        start = start + spacing * (1 - centre)
        spacing = spacing * 2

    count = output_count(open_tick, close_tick, rate)
    out = np.zeros(count, dtype=complex)
    whole0 = frac0 = whole = None
    for n in range(count):
        t = Fraction(sample_tick6(open_tick, rate, n), 6)
        position = (t - start) / spacing * 768
        if position.denominator != 1:
            raise ValueError("position off the grid")
        position = int(position)
        whole, frac = divmod(position, 768)
        if n == 0:
            whole0, frac0 = whole, frac
        phase = frac // 12
        newest = whole + 16
        if newest >= len(y):
            raise ValueError("not enough frames for the last output")
        acc = 0j
        for i in range(32):
            j = newest - i
            if j >= 0:
                acc += RRC_TABLE[phase][i] * y[j]
        out[n] = acc

    # wideband feed: sample m is y[whole0 + m], up to MF_HISTORY past the last output's sample
    wide_last = whole + MF_HISTORY
    if wide_last >= len(y):
        raise ValueError("not enough frames for the wideband tail")
    wide = y[whole0 : wide_last + 1].copy()
    return out, first_frame, wide, frac0


def rrc_from_wide(wide, phase768, n):
    """Output n filtered from the wideband samples at position n x 125 / 96 plus the phase."""
    position = n * 1000 + phase768
    whole, frac = divmod(position, 768)
    newest = whole + RRC_LOOKAHEAD
    acc = 0j
    for i in range(32):
        j = newest - i
        if 0 <= j < len(wide):
            acc += RRC_TABLE[frac // 12][i] * wide[j]
    return acc


def tracker_exponents(samples, slack=0.0):
    """Exponents of the power tracker on integer samples whose magnitude is moved by slack LSB."""
    power = 0
    result = []
    for n, value in enumerate(samples):
        size = max(abs(value) + slack, 0.0)
        scaled = value / abs(value) * size if abs(value) > 0 else complex(size, 0)
        re = int(np.round(scaled.real))
        im = int(np.round(scaled.imag))
        magnitude = re * re + im * im
        if n == 0:
            power = magnitude
        else:
            power = power + ((magnitude - power) >> 3)
        length = int(power).bit_length()
        result.append(min(8, max(0, 13 - length // 2)))
    return result


def exponent_bounds(samples, slack=2.0):
    """Exponent range that output errors of up to slack LSB can give."""
    low = tracker_exponents(samples, slack)
    high = tracker_exponents(samples, -slack)
    return list(zip(low, high))


def rrc_pulse(t_symbols):
    return tables.rrc(t_symbols)
