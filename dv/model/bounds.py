"""Cramer-Rao bounds of the data-aided estimators over known symbols."""

import numpy as np

from waveform import ROLLOFF, F_TICK, symbol_rate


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
