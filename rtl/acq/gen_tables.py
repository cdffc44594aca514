#!/usr/bin/env python3
"""Write the constant tables of the acquisition estimators."""
import math
import os
import sys

import numpy as np

ROLLOFF = 0.2
PREAMBLE = 0xF63035966FCBD51F
CORDIC_ITER = 16
CORDIC_GAIN = math.prod(math.sqrt(1 + 2.0 ** (-2 * i)) for i in range(CORDIC_ITER))


def preamble_signs():
    return np.array([-1.0 if (PREAMBLE >> k) & 1 else 1.0 for k in range(64)])


def rrc_spectrum(nu):
    """Root raised cosine spectrum of unit energy."""
    nu = np.abs(nu)
    edge = (1 - ROLLOFF) / 2
    roll = 0.5 * (1 + np.cos(np.pi / ROLLOFF * (nu - edge)))
    return np.sqrt(np.where(nu <= edge, 1.0, np.where(nu <= (1 + ROLLOFF) / 2, roll, 0.0)))


def nearest_hypothesis(cell):
    """The start-of-burst hypothesis whose sums acquisition receives for a cell."""
    return -1 if cell <= -5 else (1 if cell >= 5 else 0)


def offset_pulse(steps, deltas, freq):
    """Matched-filter output of a symbol on a carrier offset of freq cycles per symbol, less the
    carrier of the sampling instant, at each step less each delay, in symbols. At zero offset it
    is the raised cosine."""
    nu = np.linspace(-0.6 - abs(freq), 0.6 + abs(freq), 2401)
    weight = rrc_spectrum(nu) * rrc_spectrum(nu + freq) * (nu[1] - nu[0])
    by_delay = np.exp(-2j * np.pi * np.multiply.outer(deltas, nu)) * weight
    return by_delay @ np.exp(2j * np.pi * np.multiply.outer(nu, steps))


def preamble_samples(deltas, freq):
    """Noiseless on-time and mid samples of the preamble, symbol j centred at j + delta."""
    deltas = np.asarray(deltas, dtype=float)
    signs = preamble_signs()
    span = np.arange(-8, 72)
    pre = np.array([signs[i] if 0 <= i < 64 else 0.0 for i in span])
    j = np.arange(64)
    lags = j[:, None] - span[None, :]
    steps = np.arange(lags.min(), lags.max() + 1)
    on_pulse = offset_pulse(steps, deltas, freq)[:, lags - lags.min()]
    mid_pulse = offset_pulse(steps + 0.5, deltas, freq)[:, lags - lags.min()]
    x_on = (on_pulse @ pre) * np.exp(2j * np.pi * freq * (j - deltas[:, None]))
    x_mid = (mid_pulse @ pre) * np.exp(2j * np.pi * freq * (j + 0.5 - deltas[:, None]))
    return x_on, x_mid


def start_sums(x_on, x_mid, hypothesis):
    """Segment sums as the start-of-burst search forms them, derotated by the hypothesis."""
    signs = preamble_signs()
    j = np.arange(64)
    turn = np.exp(-2j * np.pi * hypothesis * j / 16)
    weights = np.zeros(64)
    weights[:63] = (signs[:63] - signs[1:]) / 2
    on = (x_on * turn * signs).reshape(-1, 8, 8).sum(axis=2)
    mid = (x_mid * turn * weights).reshape(-1, 8, 8).sum(axis=2)
    return on, mid


def timing_ratios(deltas, freq=0.0):
    """Mid-symbol against on-time segment correlation ratio for a noiseless preamble, at each
    delay. The carrier offset freq, in cycles per symbol, turns inside each segment and changes
    the pulse, so it changes the ratio, evenly in freq."""
    x_on, x_mid = preamble_samples(deltas, freq)
    on, mid = start_sums(x_on, x_mid, nearest_hypothesis(round(freq * 128)))
    return np.sum(np.real(mid * np.conj(on)), axis=1) / np.sum(np.abs(on) ** 2, axis=1)


def timing_ratio(delta, freq=0.0):
    return timing_ratios([delta], freq)[0]


def on_time_gains(deltas, freq=0.0):
    """Coherent on-time sum over 64 at each timing offset, derotated by the carrier, for a unit
    symbol."""
    x_on, _ = preamble_samples(deltas, freq)
    j = np.arange(64)
    return np.abs(np.sum(x_on * np.exp(-2j * np.pi * freq * j) * preamble_signs(), axis=1)) / 64


def window_energy_fraction(freq=0.0):
    """Mean signal power of the 128 window samples over the symbol power, with random data
    after the preamble."""
    x_on, x_mid = preamble_samples([0.0], freq)
    data = 0.0
    for half in (0.0, 0.5):
        lags = np.arange(64)[:, None] + half - np.arange(64, 120)[None, :]
        pulse = offset_pulse(lags.ravel(), [0.0], freq)
        data += np.sum(np.abs(pulse) ** 2)
    return (np.sum(np.abs(x_on) ** 2) + np.sum(np.abs(x_mid) ** 2) + data) / 128


SLOPE_WEIGHTS = np.array([7, 12, 15, 16, 15, 12, 7]) / 16


def estimator_errors(deltas, row):
    """Noiseless frequency and symbol-0 phase errors of the estimators, in cycles per symbol and
    turns, at each delay for the carrier of a cell row. The pulse of an offset carrier carries
    a preamble-dependent phase from segment to segment that moves with the delay, so the segment
    slope and the phase carried back from the window centre are off by a delay-dependent amount.
    """
    freq = row / 128
    hypothesis = nearest_hypothesis(row)
    residual = row - 8 * hypothesis
    x_on, x_mid = preamble_samples(deltas, freq)
    on, _ = start_sums(x_on, x_mid, hypothesis)
    slope = np.sum(SLOPE_WEIGHTS * on[:, 1:] * np.conj(on[:, :-1]), axis=1)
    step = np.angle(slope) / (2 * np.pi) - residual / 16
    step = np.clip(step, -1 / 32, 1 / 32)
    freq_error = row / 128 + step / 8 - freq
    rotated = on @ np.exp(-2j * np.pi * residual * np.arange(8) / 16)
    phase = np.angle(rotated) / (2 * np.pi) - residual * 3.5 / 128 - step * 63 / 16
    return freq_error, np.remainder(phase + 0.5, 1.0) - 0.5


def emit(path, name, index_w, value_w, values, script):
    lines = [f"// Generated by {script}, do not edit.", f"// Constant table {name}."]
    digits = max(len(str(index_w - 1)), len(str(value_w - 1)))
    idx = f"logic [{index_w - 1:>{digits}}:0]"
    val = f"logic [{value_w - 1:>{digits}}:0]"
    lines += [f"module {name} (", f"    input  {idx} index,", f"    output {val} value", ");", ""]
    lines += ["  always_comb begin", "    unique case (index)"]
    for i, v in values:
        key = i & ((1 << index_w) - 1)
        word = v & ((1 << value_w) - 1)
        lines.append(f"      {index_w}'h{key:0{(index_w + 3) // 4}x}: value = {value_w}'h{word:0{(value_w + 3) // 4}x};")
    lines += ["    endcase", "  end", "", "endmodule", ""]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


def main():
    out = sys.argv[1] if len(sys.argv) > 1 else os.path.dirname(os.path.abspath(__file__))
    script = "rtl/acq/gen_tables.py"

    # TIMING: index {|cell| up to 15, angle of (den, num) in 2^16 per turn >> 6, clamped to 8 bits}
    deltas = np.linspace(-0.5, 0.5, 1001)
    centre = len(deltas) // 2
    rows = 16
    tau = []
    for row in range(rows):
        angles = np.arctan(timing_ratios(deltas, row / 128)) / (2 * np.pi) * 65536
        # invert over the rising part around zero delay only
        low = centre
        while low > 0 and angles[low - 1] < angles[low]:
            low -= 1
        high = centre
        while high < len(deltas) - 1 and angles[high + 1] > angles[high]:
            high += 1
        for i in range(-128, 128):
            d = np.interp((i + 0.5) * 64, angles[low:high + 1], deltas[low:high + 1])
            tau.append(((row << 8) | (i & 0xFF), int(np.clip(round(d * 256), -255, 255))))
    emit(f"{out}/jh_acq_tau_table.sv", "jh_acq_tau_table", 12, 9, tau, script)

    # SEGMENT LOSS: |omega| per symbol >> 3, 1/(K L) x 16 in UQ8.8, bit 16 marks a negative sum
    seg = []
    for i in range(2048):
        w = (i * 8 + 4) * 2 * np.pi / 65536
        loss = math.sin(4 * w) / (8 * math.sin(w / 2))
        comp = min(16 / (CORDIC_GAIN * max(abs(loss), 1e-6)), 65535 / 256)
        seg.append((i, ((1 if loss < 0 else 0) << 16) | round(comp * 256)))
    emit(f"{out}/jh_acq_segment_table.sv", "jh_acq_segment_table", 11, 17, seg, script)

    # SLOPE LOSS: |phase step per segment| >> 4, 1/L in UQ2.14, half a cell at index 128
    slope = []
    for i in range(256):
        d = (i * 16 + 8) * 2 * np.pi / 65536
        loss = abs(math.sin(4 * d) / (8 * math.sin(d / 2)))
        slope.append((i, round(min(1 / max(loss, 1e-6), 65535 / 16384) * 16384)))
    emit(f"{out}/jh_acq_slope_table.sv", "jh_acq_slope_table", 8, 16, slope, script)

    # RECIPROCAL: 2 / (1.f) in 1.11
    recip = [(i, min(4095, round(2048 * 2 / (1 + (i + 0.5) / 256)))) for i in range(256)]
    emit(f"{out}/jh_acq_recip_table.sv", "jh_acq_recip_table", 8, 12, recip, script)

    # LOGARITHM: 320 log10(1.f) in 1/256 of 1/16 dB
    log = [(i, round(256 * 320 * math.log10(1 + (i + 0.5) / 256))) for i in range(256)]
    emit(f"{out}/jh_acq_log_table.sv", "jh_acq_log_table", 8, 15, log, script)

    # TIMING LOSS: index {|cell| up to 15, |tau| in 1/256 symbol}, 1/gain in UQ2.14
    loss = []
    for row in range(rows):
        gains = on_time_gains(np.arange(256) / 256, row / 128)
        loss += [((row << 8) | i, min(65535, round(16384 / g))) for i, g in enumerate(gains)]
    emit(f"{out}/jh_acq_timing_table.sv", "jh_acq_timing_table", 12, 16, loss, script)

    # ESTIMATOR BIAS: index {|cell| up to 15, tau in 1/256 symbol}, {phase, frequency} to remove
    # Phase in 2^16 per turn and frequency in 2^22 per cycle per symbol, 13 bits each, both for
    # a positive cell; a negative cell takes both negated.
    bias = []
    for row in range(rows):
        freq_error, phase_error = estimator_errors(np.arange(-128, 128) / 256, row)
        for i in range(-128, 128):
            f = int(round(freq_error[i + 128] * 2**22))
            p = int(round(phase_error[i + 128] * 2**16))
            assert abs(f) < 2**12 and abs(p) < 2**12
            bias.append(((row << 8) | (i & 0xFF), ((p & 0x1FFF) << 13) | (f & 0x1FFF)))
    emit(f"{out}/jh_acq_bias_table.sv", "jh_acq_bias_table", 12, 26, bias, script)

    # WINDOW SIGNAL SHARE: |cell| up to 15, window signal power over symbol power in Q.24
    share = [(row, round(window_energy_fraction(row / 128) * 2**24)) for row in range(rows)]
    emit(f"{out}/jh_acq_share_table.sv", "jh_acq_share_table", 4, 25, share, script)

    print(f"cordic gain {CORDIC_GAIN:.8f}")
    print("atan", [round(math.atan(2.0**-i) / (2 * math.pi) * 2**20) for i in range(CORDIC_ITER)])
    print("timing slope near zero", (timing_ratio(0.01) - timing_ratio(-0.01)) / 0.02)


if __name__ == "__main__":
    main()
