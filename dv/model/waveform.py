from dataclasses import dataclass, field

import numpy as np

# SIGNAL CONSTANTS
F_TICK = 2e9 / 3  # ticks per second
F_BIN = F_TICK / 16
ROLLOFF = 0.2
PULSE_SPAN = 12  # symbols each side of the centre
PREAMBLE_DEFAULT = 0xF63035966FCBD51F
FULL_SCALE = 2048.0
ADC_MAX = 2047
ADC_MIN = -2048


def symbol_ticks(rate):
    return 1000.0 / (3 << rate)


def symbol_rate(rate):
    return 2e6 * (1 << rate)


def rrc(t, alpha=ROLLOFF):
    """Root raised cosine of unit energy per symbol, t in symbols."""
    t = np.asarray(t, dtype=float)
    out = np.empty_like(t)
    near_zero = np.abs(t) < 1e-9
    edge = np.abs(np.abs(4 * alpha * t) - 1.0) < 1e-9
    regular = ~(near_zero | edge)
    tr = t[regular]
    out[regular] = (np.sin(np.pi * tr * (1 - alpha)) + 4 * alpha * tr * np.cos(np.pi * tr * (1 + alpha))) / (
        np.pi * tr * (1 - (4 * alpha * tr) ** 2))
    out[near_zero] = 1 - alpha + 4 * alpha / np.pi
    out[edge] = alpha / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * alpha))
                                      + (1 - 2 / np.pi) * np.cos(np.pi / (4 * alpha)))
    return out


def raised_cosine(t, alpha=ROLLOFF):
    t = np.asarray(t, dtype=float)
    denominator = 1 - (2 * alpha * t) ** 2
    safe = np.abs(denominator) > 1e-9
    out = np.where(safe, np.sinc(t) * np.cos(np.pi * alpha * t) / np.where(safe, denominator, 1.0),
                   np.pi / 4 * np.sinc(1 / (2 * alpha)))
    return out


def rrc_spectrum(f, alpha=ROLLOFF):
    """Fourier transform of rrc, f in symbol rates; 1 in the passband."""
    f = np.abs(np.asarray(f, dtype=float))
    edge = (1 - alpha) / 2
    roll = np.cos(np.pi / (2 * alpha) * np.clip(f - edge, 0, alpha))
    return np.where(f <= edge, 1.0, np.where(f < (1 + alpha) / 2, roll, 0.0))


def preamble_symbols(preamble=PREAMBLE_DEFAULT):
    bits = np.array([(preamble >> k) & 1 for k in range(64)])
    return (1 - 2 * bits) * (1 + 1j) / np.sqrt(2)


def qpsk_symbols(bits):
    """Gray QPSK, bit 0 on the in-phase sign, bit 1 on the quadrature sign."""
    bits = np.asarray(bits).reshape(-1, 2)
    return ((1 - 2 * bits[:, 0]) + 1j * (1 - 2 * bits[:, 1])) / np.sqrt(2)


# MODULATIONS
QPSK, PSK8, QAM16 = range(3)
BITS_PER_SYMBOL = (2, 3, 4)
MODULATION_NAMES = ("QPSK", "8PSK", "16QAM")


def bits_per_symbol(modulation):
    return BITS_PER_SYMBOL[modulation]


def psk8_symbols(bits):
    """8PSK at pi/8 + k pi/4; b0 and b1 set the signs, b2 puts the larger magnitude on the quadrature rail."""
    bits = np.asarray(bits).reshape(-1, 3)
    near, far = np.cos(np.pi / 8), np.sin(np.pi / 8)
    u = np.where(bits[:, 2] == 1, far, near)
    v = np.where(bits[:, 2] == 1, near, far)
    return (1 - 2 * bits[:, 0]) * u + 1j * (1 - 2 * bits[:, 1]) * v


def qam16_symbols(bits):
    """16QAM on (a + j c) / sqrt(10); b0 and b1 set the signs, b2 and b3 pick magnitude 3."""
    bits = np.asarray(bits).reshape(-1, 4)
    a = (1 - 2 * bits[:, 0]) * (1 + 2 * bits[:, 2])
    c = (1 - 2 * bits[:, 1]) * (1 + 2 * bits[:, 3])
    return (a + 1j * c) / np.sqrt(10)


def data_symbols(bits, modulation=QPSK):
    """Symbol i takes bits m i to m i + m - 1 as its b0 to b(m-1)."""
    return (qpsk_symbols, psk8_symbols, qam16_symbols)[modulation](bits)


def constellation(modulation):
    """Every point of a modulation with its label bits, point k labelled by the bits of k."""
    m = bits_per_symbol(modulation)
    labels = (np.arange(1 << m)[:, None] >> np.arange(m)) & 1
    return data_symbols(labels.reshape(-1), modulation), labels


def hard_bits(symbols, modulation=QPSK):
    """Label bits of the nearest point of each symbol, m per symbol in order."""
    points, labels = constellation(modulation)
    nearest = np.argmin(np.abs(np.asarray(symbols)[:, None] - points[None, :]), axis=1)
    return labels[nearest].reshape(-1)


@dataclass
class Burst:
    """One transmitted burst; ticks and frequencies on the case timebase."""
    bin: int
    offset: int  # planned offset word, f_bin / 2^32
    rate: int
    length: int  # symbols, preamble included
    arrival: float  # tick of the centre of preamble symbol 0
    amplitude: float  # RMS symbol amplitude in ADC steps
    freq_error: float = 0.0  # Hz, actual minus planned carrier
    phase: float = 0.0
    bits: np.ndarray = None
    preamble: int = PREAMBLE_DEFAULT
    tags: dict = field(default_factory=dict)
    modulation: int = QPSK

    def planned_frequency(self):
        centre = self.bin if self.bin < 16 else self.bin - 32
        return centre * F_TICK / 32 + self.offset * F_BIN / 2.0 ** 32

    def carrier(self):
        return self.planned_frequency() + self.freq_error

    def symbols(self):
        return np.concatenate([preamble_symbols(self.preamble), data_symbols(self.bits, self.modulation)])

    def end_tick(self):
        return self.arrival + (self.length - 1) * symbol_ticks(self.rate)


# PULSE SYNTHESIS
# Three symbols span a whole number of ticks at every rate, so a tick takes the same pulse taps
# as the tick one such cycle earlier, with the symbols moved on by three. The taps of one cycle
# are worked out once and the whole burst is one matrix product of symbols and taps, which
# einsum forms without the threaded BLAS that a full make pool would oversubscribe. A tick
# whose nearest symbol is not the one the cycle predicts (a tie at half a symbol, decided by the
# rounding of its position) is worked out on its own.
PULSE_SHIFTS = np.arange(-PULSE_SPAN, PULSE_SPAN + 1)
PULSE_CYCLE_SYMBOLS = 3


def pulse_taps(position, nearest):
    return rrc(position[:, None] - (nearest[:, None] + PULSE_SHIFTS))


def add_burst(signal, burst):
    """Add the burst to a complex tick-rate signal whose index 0 is tick 0."""
    period = symbol_ticks(burst.rate)
    symbols = burst.symbols()
    first = max(0, int(np.floor(burst.arrival - PULSE_SPAN * period)))
    last = min(len(signal), int(np.ceil(burst.end_tick() + PULSE_SPAN * period)) + 1)
    if last <= first:
        return
    ticks = np.arange(first, last, dtype=float)
    position = (ticks - burst.arrival) / period
    nearest = np.round(position).astype(int)
    cycle = int(round(PULSE_CYCLE_SYMBOLS * period))
    assert abs(PULSE_CYCLE_SYMBOLS * period - cycle) < 1e-9, "no whole tick cycle at rate %d" % burst.rate

    # taps of the first cycle, one column per tick
    cycle_position = (np.arange(first, first + cycle, dtype=float) - burst.arrival) / period
    cycle_nearest = np.round(cycle_position).astype(int)
    base = cycle_nearest.min() - PULSE_SPAN
    width = cycle_nearest.max() - base + PULSE_SPAN + 1
    taps = np.zeros((width, cycle))
    taps[cycle_nearest[:, None] + PULSE_SHIFTS - base, np.arange(cycle)[:, None]] = pulse_taps(
        cycle_position, cycle_nearest)

    # symbols of every cycle, zero past either end of the burst
    cycles = -(-len(ticks) // cycle)
    padded = np.zeros(len(symbols) + 2 * width + PULSE_CYCLE_SYMBOLS * cycles, dtype=complex)
    padded[width:width + len(symbols)] = symbols
    index = width + base + PULSE_CYCLE_SYMBOLS * np.arange(cycles)[:, None] + np.arange(width)
    ahead = padded[index]
    rails = np.einsum("ck,kt->ct", np.concatenate([ahead.real, ahead.imag]), taps)
    wave = (rails[:cycles] + 1j * rails[cycles:]).ravel()[:len(ticks)]

    step = np.arange(len(ticks))
    odd = np.flatnonzero(nearest != cycle_nearest[step % cycle] + PULSE_CYCLE_SYMBOLS * (step // cycle))
    if len(odd):
        neighbours = padded[width + nearest[odd, None] + PULSE_SHIFTS]
        wave[odd] = np.sum(neighbours * pulse_taps(position[odd], nearest[odd]), axis=1)
    carrier = np.exp(1j * (2 * np.pi * burst.carrier() / F_TICK * ticks + burst.phase))
    signal[first:last] += burst.amplitude * wave * carrier


def synthesize(cycles, bursts, noise_rms, rng):
    """Tick-rate amplifier input in ADC steps, before rounding."""
    signal = np.zeros(2 * cycles, dtype=complex)
    if noise_rms > 0:
        signal += noise_rms / np.sqrt(2) * (rng.standard_normal(2 * cycles) + 1j * rng.standard_normal(2 * cycles))
    for burst in bursts:
        add_burst(signal, burst)
    return signal


def quantize(signal):
    """12-bit rounding and clipping of both rails; returns the complex samples and the clip count."""
    re = np.clip(np.round(signal.real), ADC_MIN, ADC_MAX)
    im = np.clip(np.round(signal.imag), ADC_MIN, ADC_MAX)
    clipped = int(np.sum((np.abs(np.round(signal.real)) > ADC_MAX) | (np.abs(np.round(signal.imag)) > ADC_MAX)))
    return re + 1j * im, clipped


def adc_lines(samples):
    """adc.hex lines, {s1.im, s1.re, s0.im, s0.re} in 12-bit two's complement each."""
    re = samples.real.astype(np.int64) & 0xFFF
    im = samples.imag.astype(np.int64) & 0xFFF
    words = (im[1::2] << 36) | (re[1::2] << 24) | (im[0::2] << 12) | re[0::2]
    return ["%012x" % int(word) for word in words]


def esn0_db(burst, noise_rms):
    """Es/N0 at the matched filter from the amplitude and the white noise, ADC rounding included."""
    noise_power = noise_rms ** 2 + 2.0 / 12
    return 10 * np.log10(burst.amplitude ** 2 * symbol_ticks(burst.rate) / noise_power)


def amplitude_for_esn0(esn0, rate, noise_rms):
    noise_power = noise_rms ** 2 + 2.0 / 12
    return np.sqrt(10 ** (esn0 / 10) * noise_power / symbol_ticks(rate))
