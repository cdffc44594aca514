from dataclasses import dataclass

import numpy as np

import channelizer
import constellation
import waveform
from waveform import F_TICK, FULL_SCALE, PREAMBLE_DEFAULT, preamble_symbols, raised_cosine, rrc, rrc_spectrum

PREAMBLE_LEN = 64
SEGMENTS = 8
SEGMENT_LEN = 8
HYPOTHESES = (-1, 0, 1)  # segment twiddles in Rs / 16
CELL_OFFSETS = np.arange(-8, 8)  # cross-segment cells of one hypothesis, Rs / 128
MATCHED_SPAN = 10  # symbols each side
LLR_MAX = 31

# The specification gives the loop shifts without the scale of what they act on. The model
# reads the carrier shifts as gains on the phase error in radians, the carrier detector output
# over its slope of sqrt(2) at lock, the timing shifts as gains on the Gardner output normalized
# to symbols, and the gain loop's shift as a gain on the relative gain error.
CARRIER_SLOPE = np.sqrt(2)
GAIN_SLOPE = np.sqrt(2)
SHIFT_MAX = 31
LOOP_CLASS_MIN = 7
LOOP_CLASSES = 6
STAGE1_SIXTEENTHS = 3
STAGE2_SIXTEENTHS = 12

# LOOP_GAINS reset rows, 6 x modulation + length class - 7, as gains_design.txt gives them
LOOP_GAINS_RESET = (
    0x11070904, 0x12070A04, 0x12090B05,
    0x12080D06, 0x160B0E06, 0x150C1007,
    0x11070A04, 0x12070A05, 0x160C0A04,
    0x11090C04, 0x11080B04, 0x13070C04,
    0x11070A04, 0x160B0903, 0x13080A04,
    0x140C0B04, 0x12070A03, 0x13080A03,
)


@dataclass
class Settings:
    preamble: int = PREAMBLE_DEFAULT
    threshold_low: float = 0x1800 / 32768
    threshold_high: float = 0x2000 / 32768
    search_steps: int = 8
    gain_ref: int = 512
    loop_gains: tuple = LOOP_GAINS_RESET
    gain_shift: int = 6  # LOOP_MISC 20:16
    stage_symbols: tuple = None  # first symbols of stages 1 and 2 in place of the length rule
    soft_decisions: tuple = (False, False, False)  # posterior-mean decisions in the loops, by modulation


def gains_row(modulation, length):
    return LOOP_CLASSES * modulation + int(length).bit_length() - 1 - LOOP_CLASS_MIN


def word_shifts(word):
    """Carrier kp, carrier ki, timing kp and timing ki of a LOOP_GAINS word."""
    return tuple((int(word) >> lsb) & 0x1F for lsb in (0, 8, 16, 24))


def shifts_word(carrier_kp, carrier_ki, timing_kp, timing_ki):
    return carrier_kp | (carrier_ki << 8) | (timing_kp << 16) | (timing_ki << 24)


# SELECT
FRACTION_STEPS = 256  # matched-filter delay resolution per tick
_PULSE_TABLES = {}


def pulse_table(period):
    """Matched-filter taps for every delay in steps of 1/256 tick."""
    if period not in _PULSE_TABLES:
        width = int(np.ceil(MATCHED_SPAN * period))
        taps = np.arange(-width, width + 1)
        fraction = np.arange(FRACTION_STEPS + 1) / FRACTION_STEPS
        table = rrc((fraction[:, None] - taps[None, :]) / period) / period
        _PULSE_TABLES[period] = (taps, table)
    return _PULSE_TABLES[period]


def select(samples, frequency, first_tick, period, count, spacing=None):
    """Matched-filter outputs at first_tick + n period / 2 after removing the carrier.

    samples is the complex tick-rate input indexed by tick, frequency in Hz.
    The filter is the root raised cosine of unity DC gain.
    """
    spacing = period / 2 if spacing is None else spacing
    taps, table = pulse_table(period)
    centre = first_tick + np.arange(count) * spacing
    base = np.floor(centre).astype(np.int64)
    phase = np.round((centre - base) * FRACTION_STEPS).astype(np.int64)

    # mix the span once
    low = max(0, int(base[0] + taps[0]))
    high = min(len(samples), int(base[-1] + taps[-1]) + 1)
    ticks = np.arange(low, high)
    baseband = np.zeros(high - low + 2 * len(taps) + 2, dtype=complex)
    offset = len(taps)
    baseband[offset:offset + len(ticks)] = samples[low:high] * np.exp(-2j * np.pi * frequency / F_TICK * ticks)

    out = np.zeros(count, dtype=complex)
    for start in range(0, count, 256):
        n = np.arange(start, min(count, start + 256))
        index = base[n, None] + taps[None, :] - low + offset
        index = np.clip(index, 0, len(baseband) - 1)
        out[n] = np.sum(baseband[index] * table[phase[n]], axis=1)
    return out


def select_bins(bin_samples, bin_ticks, offset, first_tick, period, count, spacing=None):
    """The same matched filter run on channelizer output, offset in Hz from the bin centre."""
    spacing = period / 2 if spacing is None else spacing
    centre = first_tick + np.arange(count) * spacing
    step = channelizer.DECIMATION
    width = int(np.ceil(MATCHED_SPAN * period / step)) + 1
    derotated = bin_samples * np.exp(-2j * np.pi * offset / F_TICK * bin_ticks)
    nearest = np.round((centre - bin_ticks[0]) / step).astype(np.int64)
    taps = np.arange(-width, width + 1)
    index = nearest[:, None] + taps[None, :]
    valid = (index >= 0) & (index < len(bin_samples))
    index = np.clip(index, 0, len(bin_samples) - 1)
    weight = rrc((centre[:, None] - bin_ticks[index]) / period) * step / period
    return np.sum(np.where(valid, derotated[index] * weight, 0), axis=1)


class Source:
    """Matched-filter outputs of one carrier, from the wideband samples or through the channelizer.

    The carrier is removed as exp(-j (2 pi frequency tick / f_tick + phase)). The channel path keeps
    the bin of the planned carrier, so a residual added to the frequency never moves it to another bin.
    """

    _bins = {}  # channelized bins of the last sample array

    def __init__(self, samples, frequency, path="wideband", phase=0.0, bin=None):
        self.samples = samples
        self.frequency = frequency
        self.path = path
        self.phase = phase
        if path == "channel":
            if bin is None:
                bin = int(np.round(frequency / (F_TICK / channelizer.NUM_BINS))) % channelizer.NUM_BINS
            self.bin = bin
            self.offset = frequency - channelizer.bin_centre(self.bin)
            if Source._bins.get("samples") is not samples:
                Source._bins = {"samples": samples}
            if self.bin not in Source._bins:
                Source._bins[self.bin] = channelizer.channelize(samples, self.bin)
            self.bin_samples, self.bin_ticks = Source._bins[self.bin]

    def shifted(self, residual, phase, reference_tick):
        """The same input with the carrier moved by residual Hz, at carrier phase phase on reference_tick."""
        frequency = self.frequency + residual
        start = phase - 2 * np.pi * residual / F_TICK * reference_tick
        return Source(self.samples, frequency, self.path, self.phase + start, getattr(self, "bin", None))

    def __call__(self, first_tick, period, count, spacing=None):
        if self.path == "channel":
            out = select_bins(self.bin_samples, self.bin_ticks, self.offset, first_tick, period, count, spacing)
        else:
            out = select(self.samples, self.frequency, first_tick, period, count, spacing)
        return out * np.exp(-1j * self.phase) if self.phase else out


class Grid:
    """Matched-filter outputs on a fine grid, read between points by cubic interpolation."""

    POINTS_PER_SYMBOL = 16

    def __init__(self, source, first_tick, period, symbols):
        self.first = first_tick
        self.spacing = period / self.POINTS_PER_SYMBOL
        count = int(np.ceil(symbols * self.POINTS_PER_SYMBOL)) + 4
        self.values = source(first_tick, period, count, self.spacing)

    def __call__(self, tick):
        position = (tick - self.first) / self.spacing
        base = int(np.floor(position))
        if base < 1 or base + 2 >= len(self.values):
            return 0j
        t = position - base
        p0, p1, p2, p3 = self.values[base - 1:base + 3]
        return p1 + 0.5 * t * (p2 - p0 + t * (2 * p0 - 5 * p1 + 4 * p2 - p3 + t * (3 * (p1 - p2) + p3 - p0)))


# START OF BURST
def cell_sums(window_on, preamble):
    """The 48 cells of the coherent preamble sum, formed from segment sums and DFTs.

    Each of the three hypotheses twiddles the segments by h Rs / 16 and takes the 16
    cross-segment cells nearest to it, so the cells of neighbouring hypotheses overlap.
    Returns the sums and the frequency of each cell in Rs / 128.
    """
    z = window_on * np.conj(preamble)
    segments = z.reshape(SEGMENTS, SEGMENT_LEN)
    inner = np.arange(SEGMENT_LEN)
    outer = np.arange(SEGMENTS)
    sums = []
    cells = []
    for hypothesis in HYPOTHESES:
        partial = segments @ np.exp(-2j * np.pi * 8 * hypothesis / 128 * inner)
        for offset in CELL_OFFSETS:
            cell = 8 * hypothesis + offset
            sums.append(np.sum(partial * np.exp(-2j * np.pi * cell / 128 * SEGMENT_LEN * outer)))
            cells.append(cell)
    return np.array(sums), np.array(cells)


def metric(y, step, preamble):
    window = y[step:step + 2 * PREAMBLE_LEN]
    sums, cells = cell_sums(window[0::2], preamble)
    best = int(np.argmax(np.abs(sums)))
    energy = np.sum(np.abs(window) ** 2)
    value = np.abs(sums[best]) ** 2 / (32 * energy) if energy > 0 else 0.0
    return value, cells[best]


def search(y, eligible_last, settings):
    """Hybrid max and double-threshold decision over steps -1 to eligible_last + 1.

    y holds the samples from sample 0 at the aperture open. Step -1 starts one sample before
    it, where the context has no sample, so its window takes a zero there. Returns (step,
    metric, cell) or None for a miss.
    """
    preamble = preamble_symbols(settings.preamble)
    padded = np.concatenate([[0j], y])
    last_step = min(eligible_last + 1, len(y) - 2 * PREAMBLE_LEN)
    metrics = {step: metric(padded, step + 1, preamble) for step in range(-1, last_step + 1)}
    step = -1
    while step <= eligible_last:
        if metrics[step][0] > settings.threshold_low:
            end = min(step + settings.search_steps, last_step + 1)
            best = max(range(step, end), key=lambda s: metrics[s][0])
            if 0 <= best <= eligible_last and metrics[best][0] > settings.threshold_high:
                return best, metrics[best][0], metrics[best][1]
            step = end
        else:
            step += 1
    return None


# ACQUISITION
OFFSET_STEPS = 512  # tables per cycle per symbol of carrier residual
LAG_STEPS = 256  # pulse samples per symbol
LAG_SPAN = 512  # symbols, the period of the computed pulse
_TIMING_TABLES = {}


def offset_pulse(freq):
    """Lags and response of the matched filter to one symbol on a carrier freq cycles per symbol off.

    A symbol centred on t_j with carrier phase 2 pi freq t_j gives exp(2j pi freq t_j) g(t - t_j) at
    the filter output. g is the raised cosine for freq 0; off the carrier it is narrower in the
    spectrum and turns with half the residual.
    """
    count = LAG_SPAN * LAG_STEPS
    frequencies = np.fft.fftfreq(count, d=1.0 / LAG_STEPS)
    spectrum = rrc_spectrum(frequencies) * rrc_spectrum(frequencies - freq)
    lags = np.fft.fftshift(np.fft.fftfreq(count) * count) / LAG_STEPS
    return lags, np.fft.fftshift(np.fft.ifft(spectrum)) * count / LAG_SPAN


def kay_weights(count):
    j = np.arange(count - 1)
    w = 1.5 * count / (count ** 2 - 1) * (1 - ((j - (count / 2 - 1)) / (count / 2)) ** 2)
    return w


def preamble_sums(on, mid, preamble, cell):
    """The 1997 estimator on the on-time and mid-symbol samples of one preamble.

    Returns the frequency in cycles per symbol, the phase of the derotated sum, and the
    on-time and mid-symbol sums.
    """
    z = on * np.conj(preamble)
    k = np.arange(PREAMBLE_LEN)

    # frequency: coarse cell, then the weighted phase steps of the segment sums
    coarse = cell / 128
    segments = (z * np.exp(-2j * np.pi * coarse * k)).reshape(SEGMENTS, SEGMENT_LEN).sum(axis=1)
    steps = segments[1:] * np.conj(segments[:-1])
    fine = np.sum(kay_weights(SEGMENTS) * np.angle(steps)) / (2 * np.pi * SEGMENT_LEN)
    freq = coarse + fine

    # phase and on-time sum
    total = np.sum(z * np.exp(-2j * np.pi * freq * k))
    phase = np.angle(total)
    on_sum = np.real(total * np.exp(-1j * phase))

    # mid-symbol sum over the preamble transitions
    weights = np.conj(preamble[:-1] - preamble[1:]) / 2
    mid_sum = np.real(np.sum(mid * weights * np.exp(-1j * (phase + 2 * np.pi * freq * (k[:-1] + 0.5)))))
    return freq, phase, on_sum, mid_sum


def timing_table(preamble_word, freq=0.0):
    """The estimator's noiseless outcome against the timing offset, on a carrier freq off the filter.

    For offsets of the first on-time sample from preamble symbol 0 it gives the ratio of the
    mid-symbol to the on-time sum, the on-time sum, the frequency estimate's error and the phase
    estimate's offset from the carrier phase at symbol 0. Off the filter's carrier the pulse is
    narrower and turns with half the residual, so every one of them moves with the offset.
    """
    freq = round(freq * OFFSET_STEPS) / OFFSET_STEPS
    key = (preamble_word, freq)
    if key in _TIMING_TABLES:
        return _TIMING_TABLES[key]
    pulse_lags, response = offset_pulse(freq)
    pulse = lambda t: (np.interp(t, pulse_lags, response.real, left=0, right=0)
                       + 1j * np.interp(t, pulse_lags, response.imag, left=0, right=0))
    preamble = preamble_symbols(preamble_word)
    offsets = np.linspace(-0.75, 0.75, 301)
    k = np.arange(PREAMBLE_LEN)
    lags = np.arange(-PREAMBLE_LEN + 1, PREAMBLE_LEN)[None, :] - offsets[:, None]
    spread = k[:, None] - k[None, :] + PREAMBLE_LEN - 1
    symbols = preamble * np.exp(2j * np.pi * freq * (k[None, :] + offsets[:, None]))
    on = np.einsum("tkj,tj->tk", pulse(lags)[:, spread], symbols)
    mid = np.einsum("tkj,tj->tk", pulse(lags + 0.5)[:, spread[:-1]], symbols)

    cell = int(np.clip(np.round(freq * 128), CELL_OFFSETS[0] - 8, CELL_OFFSETS[-1] + 8))
    table = np.zeros((4, len(offsets)))
    for n in range(len(offsets)):
        estimate, phase, on_sum, mid_sum = preamble_sums(on[n], mid[n], preamble, cell)
        carrier = 2 * np.pi * freq * offsets[n]
        table[:, n] = (mid_sum / on_sum, on_sum, estimate - freq, np.angle(np.exp(1j * (phase - carrier))))

    # Keep the span around zero offset where the ratio rises. Near three quarters of a symbol the
    # two sample phases swap roles and the frequency estimate fails.
    centre = len(offsets) // 2
    rising = np.diff(table[0]) > 0
    first = centre - int(np.argmin(rising[centre - 1::-1])) if not rising[:centre].all() else 0
    last = centre + int(np.argmin(rising[centre:])) if not rising[centre:].all() else len(offsets) - 1
    _TIMING_TABLES[key] = (offsets[first:last + 1],) + tuple(table[:, first:last + 1])
    return _TIMING_TABLES[key]


def acquire(y, step, cell, settings):
    """Open-loop estimates from the on-time and mid-symbol samples of the winning step.

    The table of the acquired frequency turns the ratio of the sums into the timing offset and
    removes the estimator's own error at that offset from the amplitude, frequency and phase.
    """
    preamble = preamble_symbols(settings.preamble)
    on = y[step:step + 2 * PREAMBLE_LEN:2]
    mid = y[step + 1:step + 2 * PREAMBLE_LEN - 1:2]
    estimate, phase, on_sum, mid_sum = preamble_sums(on, mid, preamble, cell)
    offsets, ratios, on_sums, freq_errors, phase_errors = timing_table(settings.preamble, estimate)
    tau = float(np.interp(mid_sum / on_sum, ratios, offsets)) if on_sum > 0 else 0.0
    amplitude = on_sum / float(np.interp(tau, offsets, on_sums))
    freq = estimate - float(np.interp(tau, offsets, freq_errors))
    carrier = phase - float(np.interp(tau, offsets, phase_errors))

    k = np.arange(PREAMBLE_LEN)
    residual = on * np.conj(preamble) * np.exp(-1j * (phase + 2 * np.pi * estimate * k)) - on_sum / PREAMBLE_LEN
    noise = np.mean(np.abs(residual) ** 2) / amplitude ** 2 if amplitude > 0 else np.inf
    return {"tau": tau, "phase": phase, "freq": freq, "amplitude": amplitude, "noise": noise,
            "carrier_phase": carrier}


# LOOPS AND DEMAPPER
def gardner_slope():
    """Slope of the Gardner detector's mean output at zero timing error, unit symbol power."""
    m = np.arange(-80, 81)
    curve = lambda t: np.sum((raised_cosine(m - 1 + t) - raised_cosine(m + t)) * raised_cosine(m - 0.5 + t))
    return (curve(0.005) - curve(-0.005)) / 0.01


GARDNER_SLOPE = gardner_slope()


def stage_edges(data_symbols, settings=None):
    """First data symbols of stages 1 and 2."""
    if settings is not None and settings.stage_symbols is not None:
        return tuple(settings.stage_symbols)
    return (STAGE1_SIXTEENTHS * data_symbols // 16, STAGE2_SIXTEENTHS * data_symbols // 16)


def stage(symbol, edges):
    if symbol >= edges[1]:
        return 2
    if symbol >= edges[0]:
        return 1
    return 0


def stage_shifts(word, index):
    """Shifts of a stage from the stage 0 word: s added to both proportional shifts and the timing
    integral shift, 2 s to the carrier integral shift, saturating."""
    carrier_kp, carrier_ki, timing_kp, timing_ki = word_shifts(word)
    return tuple(min(shift, SHIFT_MAX) for shift in (carrier_kp + index, carrier_ki + 2 * index,
                                                      timing_kp + index, timing_ki + index))


class GridBatch:
    """Several grids of one spacing, read together at one tick each."""

    def __init__(self, grids, repeat=1):
        """Every grid is read by repeat neighbouring entries of the batch."""
        self.rows = np.repeat(np.arange(len(grids)), repeat)
        self.first = np.array([grid.first for grid in grids])[self.rows]
        self.spacing = grids[0].spacing
        width = max(len(grid.values) for grid in grids)
        self.values = np.zeros((len(grids), width), dtype=complex)
        self.limit = np.array([len(grid.values) for grid in grids])[self.rows]
        for row, grid in enumerate(grids):
            self.values[row, :len(grid.values)] = grid.values

    def __call__(self, tick):
        position = (tick - self.first) / self.spacing
        base = np.floor(position).astype(np.int64)
        inside = (base >= 1) & (base + 2 < self.limit)
        base = np.where(inside, base, 1)
        t = position - base
        p0, p1, p2, p3 = (self.values[self.rows, base + shift] for shift in (-1, 0, 1, 2))
        value = p1 + 0.5 * t * (p2 - p0 + t * (2 * p0 - 5 * p1 + 4 * p2 - p3 + t * (3 * (p1 - p2) + p3 - p0)))
        return np.where(inside, value, 0j)


def track_batch(grid, start_tick, period, scale, data_symbols, modulation, words, gain_shift=6, noise=None,
                soft=False, edges=None):
    """Carrier, timing and gain loops over the data symbols of several bursts at once.

    grid is a GridBatch on the acquired carrier, start_tick, scale (one over the acquired
    amplitude), words (stage 0 LOOP_GAINS words) and noise have one entry per burst. Every loop
    starts from zero residual. Soft decisions take the posterior mean under the noise estimate
    in place of the nearest point. Returns unit-power symbols and the carrier integrator in
    cycles per symbol.
    """
    count = len(grid.first)
    start_tick = np.broadcast_to(np.asarray(start_tick, dtype=float), (count,))
    scale = np.broadcast_to(np.asarray(scale, dtype=float), (count,))
    words = np.broadcast_to(np.asarray(words), (count,))
    edges = edges or stage_edges(data_symbols)
    gains = np.array([[[2.0 ** -shift for shift in stage_shifts(word, index)] for index in range(3)]
                      for word in words])
    gain_step = 2.0 ** -gain_shift
    phase = np.zeros(count)
    integrator = np.zeros(count)
    timing = np.zeros(count)
    timing_integrator = np.zeros(count)
    gain = np.ones(count)
    out = np.zeros((count, data_symbols), dtype=complex)
    previous = None
    for n in range(data_symbols):
        k = PREAMBLE_LEN + n
        tick = start_tick + (k + timing) * period
        level = scale * gain
        mid = grid(tick - 0.5 * period) * level * np.exp(-1j * (phase - 0.5 * integrator))
        on = grid(tick) * level * np.exp(-1j * phase)
        out[:, n] = on
        if soft:
            decision = constellation.posterior_mean(on, modulation, noise)
        else:
            decision = constellation.slice_symbols(on, modulation)
        product = on * np.conj(decision)
        carrier_error = np.sqrt(2) * product.imag
        gain_error = np.sqrt(2) * (np.abs(decision) ** 2 - product.real)

        index = stage(n, edges)
        carrier_kp, carrier_ki, timing_kp, timing_ki = (gains[:, index, field] for field in range(4))
        error = carrier_error / CARRIER_SLOPE
        integrator += error * carrier_ki
        phase += integrator + error * carrier_kp
        gain *= 1 + gain_error / GAIN_SLOPE * gain_step
        if previous is not None:
            late = np.real((previous - on) * np.conj(mid)) / GARDNER_SLOPE
            timing_integrator -= late * timing_ki
            timing += timing_integrator - late * timing_kp
        previous = on
    return out, integrator / (2 * np.pi)


def track(grid, start_tick, period, acq, data_symbols, settings, modulation=0, length=None):
    """The loops over one burst, with the stage 0 word of its modulation and length class."""
    length = length or data_symbols + PREAMBLE_LEN
    word = settings.loop_gains[gains_row(modulation, length)]
    symbols, integrator = track_batch(GridBatch([grid]), [start_tick], period, [1.0 / acq["amplitude"]],
                                      data_symbols, modulation, [word], settings.gain_shift,
                                      noise=np.array([acq["noise"]]), soft=settings.soft_decisions[modulation],
                                      edges=stage_edges(data_symbols, settings))
    return symbols[0], float(integrator[0])


def demap(symbols, noise, modulation=0):
    """Max-log LLRs in steps of 0.5, saturated, b0 to b(m-1) of each symbol in turn."""
    llr = constellation.max_log_llr(symbols, modulation, noise).reshape(-1)
    return np.clip(np.round(2 * llr), -LLR_MAX, LLR_MAX).astype(int)


def esn0_estimate(symbols, modulation=0):
    """|sum(y d*)|^2 / (sum |d|^2 sum |y|^2 - |sum(y d*)|^2) with d the hard decisions."""
    decisions = constellation.slice_symbols(symbols, modulation)
    correlation = np.abs(np.sum(symbols * np.conj(decisions))) ** 2
    return correlation / (np.sum(np.abs(decisions) ** 2) * np.sum(np.abs(symbols) ** 2) - correlation)


# ONE CONTEXT
def loop_grid(source, entry, result):
    """Matched-filter outputs for the loops, on the acquired carrier and phase."""
    period = waveform.symbol_ticks(entry.rate)
    acq = result["acq"]
    residual = acq["freq"] * waveform.symbol_rate(entry.rate)
    centred = source.shifted(residual, acq["carrier_phase"], result["arrival_tick"])
    return Grid(centred, result["arrival_tick"] + (PREAMBLE_LEN - 2) * period, period,
                entry.length - PREAMBLE_LEN + 4)


def demodulate(samples, entry, frame_start, guard, settings=None, loops=True, path="wideband"):
    """Runs one armed plan entry; returns None for a miss or the measurements.

    path "wideband" filters the ADC samples directly; "channel" goes through the channelizer.
    """
    settings = settings or Settings()
    period = waveform.symbol_ticks(entry.rate)
    scheduled = frame_start + entry.tick
    open_tick = scheduled - guard
    planned = waveform.Burst(bin=entry.bin, offset=entry.offset, rate=entry.rate, length=entry.length,
                             arrival=0, amplitude=0).planned_frequency()
    eligible_last = int(np.floor(4 * guard / period + 1e-9))
    count = eligible_last + 2 + 2 * PREAMBLE_LEN
    source = Source(samples, planned, path)
    y = source(open_tick, period, count)
    found = search(y, eligible_last, settings)
    if found is None:
        return None
    step, value, cell = found
    acq = acquire(y, step, cell, settings)
    arrival_tick = open_tick + (step / 2 + acq["tau"]) * period
    result = {
        "step": step,
        "metric": value,
        "cell": cell,
        "arrival_tick": arrival_tick,
        "arrival": (arrival_tick - scheduled) / period * 256,
        "freq_cycles": acq["freq"],
        "power": 16 * 20 * np.log10(acq["amplitude"] / FULL_SCALE) - (settings.gain_ref - 512),
        "acq": acq,
    }
    result["freq_error"] = acq["freq"] * waveform.symbol_rate(entry.rate) / F_TICK * 2 ** 32
    if loops == "grid":
        result["grid"] = loop_grid(source, entry, result)
    elif loops:
        modulation = entry.modulation
        data_symbols = entry.length - PREAMBLE_LEN
        grid = loop_grid(source, entry, result)
        symbols, integrator = track(grid, arrival_tick, period, acq, data_symbols, settings, modulation,
                                    entry.length)
        result["freq_cycles"] = acq["freq"] + integrator
        result["freq_error"] = result["freq_cycles"] * waveform.symbol_rate(entry.rate) / F_TICK * 2 ** 32
        result["llr"] = demap(symbols, acq["noise"], modulation)
        result["esn0"] = 16 * 10 * np.log10(esn0_estimate(symbols, modulation))
        result["symbols"] = symbols
    return result
