import numpy as np

from waveform import ROLLOFF, F_TICK, raised_cosine, symbol_rate


def pulse_bandwidth(alpha=ROLLOFF):
    """Normalized mean square bandwidth of a root raised cosine pulse."""
    return 1.0 / 12 + alpha ** 2 * (0.25 - 2 / np.pi ** 2)


def crb_phase(esn0, symbols):
    """Phase variance in rad^2, esn0 linear."""
    return 1.0 / (2 * symbols * esn0)


def crb_frequency(esn0, symbols):
    """Frequency variance in (cycles per symbol)^2."""
    return 6.0 / ((2 * np.pi) ** 2 * esn0 * symbols * (symbols ** 2 - 1))


def crb_timing(esn0, symbols, alpha=ROLLOFF):
    """Timing variance in symbols^2 (modified bound, known symbols)."""
    return 1.0 / (8 * np.pi ** 2 * pulse_bandwidth(alpha) * symbols * esn0)


def crb_amplitude_db(esn0, symbols):
    """Variance of 20 log10 of the amplitude in dB^2."""
    relative = 1.0 / (2 * symbols * esn0)
    return (20 / np.log(10)) ** 2 * relative


def esn0_estimate_db_std(esn0, data_symbols):
    """Spread of a decision-directed Es/N0 estimate in dB, noise variance over data symbols."""
    relative = np.sqrt(1.0 / data_symbols + 2.0 / (data_symbols * esn0))
    return 10 / np.log(10) * relative


def frequency_units(cycles_per_symbol, rate):
    """Cycles per symbol to the record's f_tick / 2^32 units."""
    return cycles_per_symbol * symbol_rate(rate) / F_TICK * 2.0 ** 32


# UNKNOWN DATA
QUADRATURE_NODES = 48


def _noise_quadrature(noise, nodes=QUADRATURE_NODES):
    """Complex Gaussian noise values of variance noise and their weights, by Gauss-Hermite."""
    t, w = np.polynomial.hermite.hermgauss(nodes)
    scale = np.sqrt(noise / 2) * np.sqrt(2)
    values = scale * (t[:, None] + 1j * t[None, :])
    weights = w[:, None] * w[None, :] / np.pi
    return values.reshape(-1), weights.reshape(-1)


def derivative_isi(alpha=ROLLOFF, span=4000):
    """Sum over m != 0 of the squared slope of the raised cosine at m symbols."""
    m = np.arange(1, span)
    step = 1e-5
    slope = (raised_cosine(m + step, alpha) - raised_cosine(m - step, alpha)) / (2 * step)
    return 2 * np.sum(slope ** 2)


def data_factors(points, esn0, nodes=QUADRATURE_NODES, alpha=ROLLOFF):
    """Fisher information of one unknown equiprobable symbol over that of a known one, in a long burst.

    With z = a + n at unit mean energy, the marginal log-likelihood has the phase score
    (2 / N0) Im(z m*), m being the posterior mean of a, and the timing score
    (2 / N0) sum over k of Re(m_k w_k*), w_k the output of the pulse's derivative filter. The
    expected squares are integrated over the noise with Gauss-Hermite nodes and averaged over the
    points. For timing the data symbols interact through the pulse's derivative at the other symbol
    times, which takes (1 - E|m|^2) S / (N0 d) off the single symbol's E|m|^2, S being the
    squared slopes of the raised cosine at the other symbol times and d its curvature at zero.
    Returns the phase (and frequency) factor, the timing factor and the single symbol's E|m|^2.
    """
    noise = 1.0 / esn0
    values, weights = _noise_quadrature(noise, nodes)
    phase = power = 0.0
    for a in points:
        z = a + values
        metric = -np.abs(z[:, None] - points[None, :]) ** 2 / noise
        likelihood = np.exp(metric - np.max(metric, axis=1, keepdims=True))
        mean = np.sum(likelihood * points, axis=1) / np.sum(likelihood, axis=1)
        score = 2 / noise * np.imag(z * np.conj(mean))
        phase += np.sum(weights * score ** 2)
        power += np.sum(weights * np.abs(mean) ** 2)
    phase /= len(points) * 2 * esn0
    power /= len(points)
    curvature = 4 * np.pi ** 2 * pulse_bandwidth(alpha)
    timing = power - (1 - power) * derivative_isi(alpha) / (noise * curvature)
    return phase, timing, power


def burst_information(esn0, length, factor, preamble=64):
    """Per-symbol weights of the preamble (known) and the data (factor times known)."""
    weights = np.full(length, factor)
    weights[:preamble] = 1.0
    return weights


def crb_frequency_burst(esn0, length, factor, preamble=64):
    """Frequency variance in (cycles per symbol)^2 over the preamble and the data, phase unknown."""
    k = np.arange(length)
    weights = burst_information(esn0, length, factor, preamble) * 2 * esn0
    omega = 2 * np.pi * k
    information = np.array([[np.sum(weights), np.sum(weights * omega)],
                            [np.sum(weights * omega), np.sum(weights * omega ** 2)]])
    return np.linalg.inv(information)[1, 1]


def crb_timing_burst(esn0, length, factor, preamble=64, alpha=ROLLOFF):
    """Timing variance in symbols^2 over the preamble and the data."""
    symbols = np.sum(burst_information(esn0, length, factor, preamble))
    return 1.0 / (8 * np.pi ** 2 * pulse_bandwidth(alpha) * symbols * esn0)
