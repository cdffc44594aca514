#!/usr/bin/env python3
"""MER of a case's bursts stage by stage, block against an ideal receiver on the same input.

Usage: measure_stages.py CASE RUN_DIR [--keys F/I ...]

RUN_DIR holds a run of the case with +stage_probe (stage_*.txt, symbols_out.txt,
symbol_records.txt and records_out.txt). The case is generated again from its seed, so the input
is the run's own. Every MER is in dB against the transmitted data symbols:

  adc      the ADC samples through a root raised cosine on the exact carrier and symbol centres
  chan     the block's bins against the float channelizer on the chip's prototype (all of the
           bin's content, not the burst alone)
  bins     the block's bins through the same root raised cosine
  wide     select's wideband samples into the hold buffer, the same way
  mf       the loops' matched-filter outputs, on-time samples as they are
  loops    the loops' symbols
  one gain the loops' symbols with one gain and phase over the burst, as the Es/N0 reading takes
           them, over all data symbols and over the first 64
  reading  the record's Es/N0
  acq df   acquisition's frequency error, block and model, in 1e-5 cycles per symbol
  timing   the timing of the wideband samples, the matched filter's on-time samples and the
           loops' symbols in symbols, late positive: the shift of the ideal receiver on the ADC
           samples that each matches best (the wideband figure on its own grid of 0.001 symbol)

adc to loops take a gain and phase from the symbols around each one (16 each side), so a slow
carrier or gain error does not count there, and the first four take the best timing within
0.02 symbol. make stages STAGE_CASE=<case> runs the case and this script.
"""

import argparse
import importlib.util
import math
import os
import sys
import tempfile

import numpy as np

TESTS_DIR = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.join(TESTS_DIR, "..", "..")
sys.path.insert(0, os.path.join(TESTS_DIR, "..", "model"))
sys.path.insert(0, TESTS_DIR)

import control  # noqa: E402
import generate  # noqa: E402
import receiver  # noqa: E402
import waveform  # noqa: E402

BIN_FRAME_TICKS = 16
BIN_TICK_OFFSET = 15 - 255.5  # a bin sample of frame f stands for tick 16 f + 15 - 255.5
HOLD_HISTORY = 8
WINDOW = 16  # symbols each side of the genie's gain and phase estimate


def load_chan_prototype():
    spec = importlib.util.spec_from_file_location("chan_coeffs", os.path.join(ROOT, "rtl", "chan",
                                                                              "gen_chan_coeffs.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module.prototype()


def read_rows(path):
    rows = []
    with open(path) as f:
        for line in f:
            if line.strip() and not line.startswith("#"):
                rows.append([int(v) for v in line.split()])
    return rows


# GENIE
def genie_mer(values, sent):
    """MER after a gain and phase taken from the sent symbols around each one, the symbol left out.

    A sliding window of 2 WINDOW symbols follows a slow phase or gain drift, and leaving the symbol
    out keeps its own noise out of its reference.
    """
    ratio = values * np.conj(sent)
    kernel = np.ones(2 * WINDOW + 1)
    kernel[WINDOW] = 0
    total = np.convolve(ratio, kernel, mode="same")
    count = np.convolve(np.ones(len(ratio)), kernel, mode="same")
    gain = total / count
    error = values - gain * sent
    return 10 * math.log10(np.mean(np.abs(gain * sent) ** 2) / np.mean(np.abs(error) ** 2))


def genie_timing(values, samples, sample_ticks, burst, carrier, span=0.02, steps=21):
    """Timing of a stage's symbols in symbols, as the shift of an ideal receiver on the given
    samples that they match best, refined by a parabola through the error powers of the best
    three shifts, which grow with the square of the timing error."""
    period = waveform.symbol_ticks(burst.rate)
    centres = burst.arrival + period * np.arange(control.PREAMBLE_LEN, burst.length)
    shifts = np.linspace(-span, span, steps)
    scores = []
    for shift in shifts:
        ideal = rrc_at(samples, sample_ticks, centres + shift * period, period, carrier)
        scores.append(10 ** (-genie_mer(values, ideal / math.sqrt(np.mean(np.abs(ideal) ** 2))) / 10))
    scores = np.array(scores)
    k = int(np.clip(np.argmin(scores), 1, steps - 2))
    a, b, c = scores[k - 1:k + 2]
    bend = a - 2 * b + c
    step = shifts[1] - shifts[0]
    return shifts[k] + (0.5 * step * (a - c) / bend if bend > 0 else 0.0)


def one_gain_mer(values, sent):
    gain = np.vdot(sent, values) / np.vdot(sent, sent)
    error = values - gain * sent
    return 10 * math.log10(abs(gain) ** 2 / np.mean(np.abs(error) ** 2))


def rrc_at(samples, sample_ticks, centres, period, carrier):
    """Root raised cosine of unity DC gain at the given ticks, on samples at the given ticks."""
    spacing = sample_ticks[1] - sample_ticks[0]
    width = int(math.ceil(receiver.MATCHED_SPAN * period / spacing)) + 1
    nearest = np.round((centres - sample_ticks[0]) / spacing).astype(np.int64)
    taps = np.arange(-width, width + 1)
    index = nearest[:, None] + taps[None, :]
    valid = (index >= 0) & (index < len(samples))
    index = np.clip(index, 0, len(samples) - 1)
    ticks = sample_ticks[index]
    mixed = samples[index] * np.exp(-2j * np.pi * carrier / waveform.F_TICK * ticks)
    weight = waveform.rrc((centres[:, None] - ticks) / period) * spacing / period
    return np.sum(np.where(valid, mixed * weight, 0), axis=1)


def best_genie(samples, sample_ticks, burst, carrier, sent, span=0.02, steps=9):
    """Genie MER at the data symbols' centres, the timing refined over a small span of symbols."""
    period = waveform.symbol_ticks(burst.rate)
    centres = burst.arrival + period * np.arange(control.PREAMBLE_LEN, burst.length)
    best = (-np.inf, 0.0)
    for shift in np.linspace(-span, span, steps):
        values = rrc_at(samples, sample_ticks, centres + shift * period, period, carrier)
        best = max(best, (genie_mer(values, sent), shift))
    return best


# STAGES
def ideal_bins(samples, bin, prototype, newest):
    """Float channelizer on the chip's prototype at the given newest ticks, bin centre referred
    to the tick."""
    from scipy import signal as sps
    ticks = np.arange(len(samples))
    centre = (bin if bin < 16 else bin - 32) * waveform.F_TICK / 32
    mixed = samples * np.exp(-2j * np.pi * centre / waveform.F_TICK * ticks)
    filtered = sps.lfilter(prototype, 1.0, mixed)
    return filtered[newest]


def fit_scale(block, ideal):
    gain = np.vdot(ideal, block) / np.vdot(ideal, ideal)
    error = block - gain * ideal
    return gain, 10 * math.log10(np.sum(np.abs(gain * ideal) ** 2) / np.sum(np.abs(error) ** 2))


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("case")
    parser.add_argument("run")
    parser.add_argument("--keys", nargs="*", default=None, help="frame/index of the bursts, all by default")
    args = parser.parse_args()
    run = args.run

    case = generate.CASES[args.case]()
    with tempfile.TemporaryDirectory() as folder:
        model, samples, _ = case.finish(folder)
    entries = {(r.frame, r.index): r for r in model.records}

    arms = {(r[2], r[3]): r for r in read_rows(os.path.join(run, "stage_arm.txt"))}
    acqs = read_rows(os.path.join(run, "stage_acq.txt"))
    bins_rows = read_rows(os.path.join(run, "stage_bins.txt"))
    wide_rows = np.array(read_rows(os.path.join(run, "stage_wide.txt")), dtype=np.int64)
    mf_rows = np.array(read_rows(os.path.join(run, "stage_mf.txt")), dtype=np.int64)
    symbol_rows = np.array(read_rows(os.path.join(run, "symbols_out.txt")), dtype=np.int64)
    records = {(r[0], r[1]): r for r in read_rows(os.path.join(run, "symbol_records.txt"))}
    esn0_out = {}
    for line in open(os.path.join(run, "records_out.txt")):
        fields = line.split()
        if len(fields) >= 9 and fields[8] != "x":
            esn0_out[(int(fields[1]), int(fields[2]))] = int(fields[8]) / 16

    prototype = load_chan_prototype()
    keys = sorted(case.bursts)
    if args.keys is not None:
        keys = [tuple(int(v) for v in k.split("/")) for k in args.keys]
    print("%-6s %4s %5s %6s %6s %6s %6s %6s %6s %6s %15s %7s %13s %27s" % (
        "burst", "rate", "len", "built", "adc", "chan", "bins", "wide", "mf", "loops", "one gain (64)",
        "reading", "acq df, model", "timing: wide, mf, loops"))
    for key in keys:
        burst = case.bursts[key]
        if key not in arms or key not in records:
            print("%s: not armed or no record" % (key,))
            continue
        arm = arms[key]
        ctx = arm[1]
        period = waveform.symbol_ticks(burst.rate)
        sent = waveform.qpsk_symbols(burst.bits)
        record = entries[key]
        open_case = record.frame_start + record.entry.tick - case.guard
        tick_offset = arm[7] - open_case  # block timebase minus case ticks

        # ideal: the amplifier samples through a root raised cosine on the exact carrier
        ticks = np.arange(len(samples), dtype=float)
        adc_mer, _ = best_genie(samples, ticks, burst, burst.carrier(), sent)

        # bins: block against the float channelizer on the chip's prototype, then the genie
        rows = np.array([r for r in bins_rows if r[1] == burst.bin], dtype=np.int64)
        first = burst.arrival - (receiver.MATCHED_SPAN + 2) * period
        last = burst.end_tick() + (receiver.MATCHED_SPAN + 2) * period
        block_ticks = BIN_FRAME_TICKS * rows[:, 0] + BIN_TICK_OFFSET - tick_offset
        keep = (block_ticks >= first) & (block_ticks <= last)
        block_bins = rows[keep, 2] + 1j * rows[keep, 3]
        block_ticks = block_ticks[keep]
        newest = np.round(block_ticks + (len(prototype) - 1) / 2).astype(np.int64)
        _, chan_snr = fit_scale(block_bins, ideal_bins(samples, burst.bin, prototype, newest))
        centre = (burst.bin if burst.bin < 16 else burst.bin - 32) * waveform.F_TICK / 32
        bins_mer, _ = best_genie(block_bins, block_ticks, burst, burst.carrier() - centre, sent)

        # wideband: sample m stands for tick open + 16 D (m - phi), on the planned carrier
        d = 1 << (3 - burst.rate)
        open_block = arm[7]
        low = open_block % 16
        phi = (48 * low + 24) / 768 if burst.rate == 3 else (48 * low + 792) / (768 * d)
        rows = context_run(wide_rows, arms, key)
        wide_ticks = open_case + 16 * d * (rows[:, 1] - phi)
        keep = (wide_ticks >= first) & (wide_ticks <= last)
        order = np.argsort(rows[keep, 1])
        wide_values = (rows[keep, 2] + 1j * rows[keep, 3])[order]
        wide_ticks = wide_ticks[keep][order]
        wide_mer, wide_shift = best_genie(wide_values, wide_ticks, burst, burst.freq_error, sent, steps=41)

        # matched filter: odd outputs from HOLD_HISTORY on are the data symbols' on-time samples
        rows = context_run(mf_rows, arms, key)
        count = len(sent)
        on_time = {int(r[1]): r[2] + 1j * r[3] for r in rows}
        mf_values = np.array([on_time.get(HOLD_HISTORY + 2 * n, 0j) for n in range(count)])
        mf_mer = genie_mer(mf_values, sent)
        mf_shift = genie_timing(mf_values, samples, ticks, burst, burst.carrier())

        # loops: the symbols of the record's context, in order
        rows = symbol_rows[symbol_rows[:, 1] == records[key][3]]
        loops_mer = one = first = loops_shift = float("nan")
        starts = np.nonzero(rows[:, 2] == 1)[0]
        ends = np.nonzero(rows[:, 3] == 1)[0]
        for s in starts:
            e = ends[ends >= s][0]
            if e - s + 1 == count and rows[s, 0] > burst.arrival / 2:
                values = rows[s:e + 1, 4] + 1j * rows[s:e + 1, 5]
                loops_mer = genie_mer(values, sent)
                one = one_gain_mer(values, sent)
                first = one_gain_mer(values[:64], sent[:64])
                loops_shift = genie_timing(values, samples, ticks, burst, burst.carrier())
                break

        # acquisition: frequency of the context's result against the burst and the model's
        result = [r for r in acqs if r[1] == ctx and r[0] > arm[0]][0]
        truth = burst.freq_error / waveform.symbol_rate(burst.rate)
        block_df = 2 * result[5] / 2**32 - truth
        found = receiver.demodulate(samples, record.entry, record.frame_start, case.guard, loops=False,
                                    path="channel")
        model_df = found["acq"]["freq"] - truth if found else float("nan")
        print("%-6s %4d %5d %6.2f %6.2f %6.2f %6.2f %6.2f %6.2f %6.2f %7.2f %7.2f %7.2f %6.1f %6.1f %8.4f %8.4f %8.4f" % (
            "%d/%d" % key, burst.rate, burst.length, waveform.esn0_db(burst, case.noise_rms), adc_mer,
            chan_snr, bins_mer, wide_mer, mf_mer, loops_mer, one, first, esn0_out.get(key, float("nan")),
            1e5 * block_df, 1e5 * model_df, wide_shift, mf_shift, loops_shift))
    return 0


def context_run(rows, arms, key):
    """Rows of the context's use that serves the entry, by the order of the arms of the context.

    Every use of a context numbers its samples from 0 again, so a drop of the index starts a run.
    """
    ctx = arms[key][1]
    turn = sorted(k for k, arm in arms.items() if arm[1] == ctx and arm[0] <= arms[key][0])
    mine = rows[rows[:, 0] == ctx]
    starts = [0] + [k for k in range(1, len(mine)) if mine[k, 1] < mine[k - 1, 1]] + [len(mine)]
    return mine[starts[len(turn) - 1]:starts[len(turn)]]


if __name__ == "__main__":
    sys.exit(main())
