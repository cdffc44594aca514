"""Floating-point model of the 32-bin channelizer, bin by bin."""

import numpy as np
from scipy import signal as sps

from waveform import F_TICK

NUM_BINS = 32
DECIMATION = 16
TAPS = 512
GROUP_DELAY = (TAPS - 1) / 2
PASS_EDGE = 11.5e6  # 16 Msym/s at roll-off 0.2 with a 10% offset
STOP_EDGE = 20.5e6

_PROTOTYPE = None


def prototype():
    """Linear-phase prototype of unity DC gain; the model's own design, not the chip's table."""
    global _PROTOTYPE
    if _PROTOTYPE is None:
        taps = sps.remez(TAPS, [0, PASS_EDGE, STOP_EDGE, F_TICK / 2], [1, 0], weight=[1, 30], fs=F_TICK)
        _PROTOTYPE = taps / np.sum(taps)
    return _PROTOTYPE


def bin_centre(bin):
    return (bin if bin < 16 else bin - 32) * F_TICK / NUM_BINS


def channelize(samples, bin, first_frame=0, frames=None):
    """Bin samples of frames first_frame onwards and the tick each stands for.

    Frame f filters the input up to tick 16 f + 15 and stands for tick 16 f + 15 - 255.5.
    The bin centre is removed with its phase referred to the tick, so a tone keeps a
    continuous phase across frames.
    """
    taps = prototype()
    if frames is None:
        frames = (len(samples) - 16 * first_frame) // DECIMATION
    ticks = np.arange(len(samples))
    mixed = samples * np.exp(-2j * np.pi * bin_centre(bin) / F_TICK * ticks)
    filtered = sps.lfilter(taps, 1.0, mixed)
    newest = DECIMATION * (first_frame + np.arange(frames)) + DECIMATION - 1
    newest = newest[newest < len(samples)]
    return filtered[newest], newest - GROUP_DELAY


def frequency_response(frequencies):
    """Gain of the prototype at the given offsets from a bin centre."""
    _, response = sps.freqz(prototype(), worN=np.asarray(frequencies), fs=F_TICK)
    return response
