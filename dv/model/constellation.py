import numpy as np

import waveform

QPSK, PSK8, QAM16 = 0, 1, 2
NAMES = ("QPSK", "8PSK", "16QAM")
BITS_PER_SYMBOL = (2, 3, 4)
QAM_STEP = 1 / np.sqrt(10)  # d, half the spacing of the 16QAM grid


def _qpsk():
    labels = np.array([[b0, b1] for b1 in (0, 1) for b0 in (0, 1)])
    points = ((1 - 2 * labels[:, 0]) + 1j * (1 - 2 * labels[:, 1])) / np.sqrt(2)
    return points, labels


def _psk8():
    # going round from k = 0
    labels = np.array([[int(c) for c in text] for text in ("000", "001", "101", "100", "110", "111", "011", "010")])
    points = np.exp(1j * (np.pi / 8 + np.arange(8) * np.pi / 4))
    return points, labels


def _qam16():
    levels = {(0, 0): 1, (0, 1): 3, (1, 0): -1, (1, 1): -3}  # (sign bit, outer bit) to a or c
    labels = np.array([[b0, b1, b2, b3] for b0 in (0, 1) for b1 in (0, 1) for b2 in (0, 1) for b3 in (0, 1)])
    points = np.array([levels[(b0, b2)] + 1j * levels[(b1, b3)] for b0, b1, b2, b3 in labels]) * QAM_STEP
    return points, labels


POINTS, LABELS = zip(_qpsk(), _psk8(), _qam16())


def map_bits(bits, modulation):
    """Symbols of a bit sequence, b0 first in every symbol."""
    m = BITS_PER_SYMBOL[modulation]
    bits = np.asarray(bits).reshape(-1, m)
    index = {tuple(label): k for k, label in enumerate(LABELS[modulation])}
    return POINTS[modulation][[index[tuple(b)] for b in bits]]


def modulated_burst(modulation, **fields):
    """A waveform burst whose data symbols are mapped in the given modulation."""
    burst = waveform.Burst(**fields)
    burst.symbols = lambda: np.concatenate([waveform.preamble_symbols(burst.preamble),
                                            map_bits(burst.bits, modulation)])
    burst.tags["modulation"] = modulation
    return burst


# SLICER
def slice_symbols(y, modulation):
    """Nearest points by the loops' constant thresholds, for a symbol at unit mean energy."""
    u, v = np.real(y), np.imag(y)
    su = np.where(u >= 0, 1.0, -1.0)
    sv = np.where(v >= 0, 1.0, -1.0)
    if modulation == QPSK:
        return (su + 1j * sv) / np.sqrt(2)
    if modulation == PSK8:
        near, far = np.cos(np.pi / 8), np.sin(np.pi / 8)
        steep = np.abs(v) > np.abs(u)
        return np.where(steep, su * far + 1j * sv * near, su * near + 1j * sv * far)
    a = np.where(np.abs(u) > 2 * QAM_STEP, 3.0, 1.0) * su
    c = np.where(np.abs(v) > 2 * QAM_STEP, 3.0, 1.0) * sv
    return (a + 1j * c) * QAM_STEP


def posterior_mean(y, modulation, noise):
    """E[a | y] over equiprobable points, noise the variance over unit symbol power."""
    points = POINTS[modulation]
    y = np.asarray(y)
    metric = -np.abs(y[..., None] - points) ** 2 / np.asarray(noise)[..., None]
    weights = np.exp(metric - np.max(metric, axis=-1, keepdims=True))
    return np.sum(weights * points, axis=-1) / np.sum(weights, axis=-1)


# DEMAPPER
def max_log_llr(y, modulation, noise):
    """(min over S1 of |y - s|^2 - min over S0 of |y - s|^2) / N0 for every bit, b0 first."""
    points, labels = POINTS[modulation], LABELS[modulation]
    distance = np.abs(np.asarray(y)[:, None] - points[None, :]) ** 2
    out = np.empty((len(distance), labels.shape[1]))
    for bit in range(labels.shape[1]):
        ones = labels[:, bit] == 1
        out[:, bit] = np.min(distance[:, ones], axis=1) - np.min(distance[:, ~ones], axis=1)
    return out / noise
