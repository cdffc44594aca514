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
    """Frames between the first frame a context uses and the frame of its open tick."""
    ahead = open_tick // FRAME_TICKS - arm_tick // FRAME_TICKS
    return min(HISTORY_FRAMES[rate], ahead + START_MARGIN)


def context_output(bins, open_tick, close_tick, rate, bin_index, offset, arm_tick):
    """Return the complex outputs of one context and the first frame it used."""
    stages = 3 - rate
    first_frame = open_tick // FRAME_TICKS - start_lead(open_tick, arm_tick, rate)
    frames = bins.shape[0]
    x = np.zeros(frames - first_frame, dtype=complex)
    lo = max(first_frame, 0)
    x[lo - first_frame :] = bins[lo:, bin_index]
    k = np.arange(len(x))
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
    for n in range(count):
        t = Fraction(sample_tick6(open_tick, rate, n), 6)
        position = (t - start) / spacing * 768
        if position.denominator != 1:
            raise ValueError("position off the grid")
        position = int(position)
        whole, frac = divmod(position, 768)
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
    return out, first_frame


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
