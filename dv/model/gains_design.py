#!/usr/bin/env python3

import argparse
import multiprocessing
import os
import pickle
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import bounds  # noqa: E402
import constellation  # noqa: E402
import receiver  # noqa: E402
import waveform  # noqa: E402
from control import Entry  # noqa: E402

ESN0_DB = 10.0
RATE = 3
GUARD = 256
FRAME_START = 4000
NOISE_RMS = 100.0
TODAY = 0x11070904

# simulated lengths, their bursts at full and quick effort, and the class each stands for
LENGTHS = {128: (400, 120), 240: (400, 120), 256: (240, 80), 512: (240, 80), 1024: (100, 40), 2048: (60, 24),
           4096: (80, 30)}
CLASSES = {7: (128, 240), 8: (256,), 9: (512,), 10: (1024,), 11: (2048,), 12: (4096,)}
CARRIER = [(kp, ki) for kp in range(1, 11) for ki in range(2 * kp - 2, 2 * kp + 5) if ki >= kp]
TIMING = [(kp, kp + d) for kp in range(6, 19) for d in range(8, 13)]

# A word is taken only with timing shifts in these ranges. At Es/N0 10 dB the frequency hardly
# depends on the timing loop, but a wider loop than today's raises the symbols' own error floor at
# high Es/N0, and a much narrower one could not follow a symbol clock offset, which the model's
# bursts do not carry.
TIMING_KP_RANGE = (7, 12)
TIMING_KI_RANGE = (17, 22)
OUTPUT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "gains_design.txt")


def prepare(modulation, length, count, seed):
    """Bursts through search and acquisition, with their loop grids."""
    rng = np.random.default_rng(seed)
    period = waveform.symbol_ticks(RATE)
    amplitude = waveform.amplitude_for_esn0(ESN0_DB, RATE, NOISE_RMS)
    entry = Entry(tick=2000, rate=RATE, length=length, bin=3, modulation=modulation)
    bursts, missed = [], 0
    for _ in range(count):
        timing = rng.uniform(-0.5, 0.5)
        freq = rng.uniform(-0.1, 0.1)
        bits = rng.integers(0, 2, constellation.BITS_PER_SYMBOL[modulation] * (length - 64))
        burst = constellation.modulated_burst(modulation, bin=3, offset=0, rate=RATE, length=length,
                                              arrival=FRAME_START + 2000 + timing * period, amplitude=amplitude,
                                              freq_error=freq * waveform.symbol_rate(RATE),
                                              phase=rng.uniform(0, 2 * np.pi), bits=bits)
        cycles = int(burst.end_tick() + 30 * period) // 2
        samples, _ = waveform.quantize(waveform.synthesize(cycles, [burst], NOISE_RMS, rng))
        result = receiver.demodulate(samples, entry, FRAME_START, GUARD, loops="grid")
        if result is None:
            missed += 1
            continue
        bursts.append({"grid": result["grid"], "arrival_tick": result["arrival_tick"],
                       "amplitude": result["acq"]["amplitude"], "noise": result["acq"]["noise"],
                       "acq_freq": result["acq"]["freq"], "freq": freq,
                       "arrival_error": (result["arrival_tick"] - burst.arrival) / period,
                       "sent": burst.symbols()[64:]})
    return bursts, missed


def frequency_errors(bursts, length, modulation, words, soft):
    """Reported frequency errors, one row per burst and one column per stage 0 word."""
    period = waveform.symbol_ticks(RATE)
    repeat = len(words)
    grid = receiver.GridBatch([b["grid"] for b in bursts], repeat)
    start = np.repeat([b["arrival_tick"] for b in bursts], repeat)
    scale = np.repeat([1 / b["amplitude"] for b in bursts], repeat)
    noise = np.repeat([b["noise"] for b in bursts], repeat)
    _, integrator = receiver.track_batch(grid, start, period, scale, length - 64, modulation,
                                         np.tile(words, len(bursts)), noise=noise, soft=soft)
    reported = np.repeat([b["acq_freq"] for b in bursts], repeat) + integrator
    truth = np.repeat([b["freq"] for b in bursts], repeat)
    return (reported - truth).reshape(len(bursts), repeat)


def design_job(job):
    modulation, length, count, seed = job
    started = time.time()
    bursts, missed = prepare(modulation, length, count, seed)
    esn0 = 10 ** (ESN0_DB / 10)
    phase_factor, timing_factor, _ = bounds.data_factors(constellation.POINTS[modulation], esn0)
    freq_bound = bounds.crb_frequency_burst(esn0, length, phase_factor)
    arrival = np.array([b["arrival_error"] for b in bursts])
    out = {"modulation": modulation, "length": length, "bursts": len(bursts), "missed": missed,
           "arrival_preamble": np.sqrt(np.mean(arrival ** 2) / bounds.crb_timing(esn0, 64)),
           "arrival_burst": np.sqrt(np.mean(arrival ** 2) / bounds.crb_timing_burst(esn0, length, timing_factor)),
           "open_loop": np.sqrt(np.mean(np.array([b["acq_freq"] - b["freq"] for b in bursts]) ** 2) / freq_bound),
           "ratios": {}}

    # carrier shifts at today's timing shifts, timing shifts at the best carrier shifts, then carrier again
    for soft in ((False, True) if modulation != constellation.QPSK else (False,)):
        best = TODAY
        for search in ("carrier", "timing", "carrier"):
            carrier_kp, carrier_ki, timing_kp, timing_ki = receiver.word_shifts(best)
            if search == "carrier":
                words = [receiver.shifts_word(kp, ki, timing_kp, timing_ki) for kp, ki in CARRIER]
            else:
                words = [receiver.shifts_word(carrier_kp, carrier_ki, kp, ki) for kp, ki in TIMING]
            words = [w for w in words if (w, soft) not in out["ratios"]]
            if words:
                errors = frequency_errors(bursts, length, modulation, words, soft)
                for word, column in zip(words, errors.T):
                    out["ratios"][(word, soft)] = np.sqrt(np.mean(column ** 2) / freq_bound)
            best = min((w for (w, s) in out["ratios"] if s == soft), key=lambda w: out["ratios"][(w, soft)])
    out["seconds"] = time.time() - started
    print("%s %d: %d bursts, %.0f s" % (constellation.NAMES[modulation], length, len(bursts), out["seconds"]),
          file=sys.stderr, flush=True)
    return out


def timing_allowed(word):
    timing_kp, timing_ki = receiver.word_shifts(word)[2:]
    return (TIMING_KP_RANGE[0] <= timing_kp <= TIMING_KP_RANGE[1]
            and TIMING_KI_RANGE[0] <= timing_ki <= TIMING_KI_RANGE[1])


def choose(results, modulation, lengths, soft):
    """The word with the lowest worst ratio over the lengths of a class, among words run at all of them."""
    tables = [results[(modulation, length)]["ratios"] for length in lengths]
    common = set.intersection(*[{w for (w, s) in table if s == soft and timing_allowed(w)} for table in tables])
    score = {w: max(table[(w, soft)] for table in tables) for w in common}
    best = min(score, key=score.get)
    if modulation == constellation.QPSK and TODAY in score and score[TODAY] < 1.1 * score[best]:
        best = TODAY
    return best, score[best]


def ratio_at(results, modulation, length, word, soft):
    """A word's ratio at a length, run there or not."""
    value = results[(modulation, length)]["ratios"].get((word, soft))
    return "%6.3f" % value if value is not None else "     -"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--quick", action="store_true", help="fewer bursts per length")
    parser.add_argument("--smoke", action="store_true", help="a handful of bursts, to try the script")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=61)
    parser.add_argument("--save", help="keep every word's figures in this file")
    parser.add_argument("--load", help="choose from figures kept by --save instead of running the bursts")
    args = parser.parse_args()
    if args.load:
        results, effort = pickle.load(open(args.load, "rb"))
    else:
        effort = "smoke" if args.smoke else "quick" if args.quick else "full"
        jobs = [(modulation, length, 3 if args.smoke else LENGTHS[length][1 if args.quick else 0],
                 args.seed + 10 * modulation + k)
                for modulation in range(3) for k, length in enumerate(LENGTHS)]
        jobs.sort(key=lambda job: -job[1] * job[2])
        with multiprocessing.Pool(args.jobs) as pool:
            results = {(r["modulation"], r["length"]): r for r in pool.map(design_job, jobs, chunksize=1)}
        if args.save:
            pickle.dump((results, effort), open(args.save, "wb"))

    # Hard decisions as specified; soft ones only where they give the margin that hard ones do not.
    words, rows, decisions = [], [], []
    for modulation in range(3):
        hard = {c: choose(results, modulation, lengths, False) for c, lengths in CLASSES.items()}
        table, soft = hard, False
        if modulation != constellation.QPSK and max(score for _, score in hard.values()) >= 2.0:
            candidate = {c: choose(results, modulation, lengths, True) for c, lengths in CLASSES.items()}
            if max(score for _, score in candidate.values()) < 2.0:
                table, soft = candidate, True
        decisions.append("soft" if soft else "hard")
        words += [table[c][0] for c in range(7, 13)]
        soft_table = {c: choose(results, modulation, lengths, True) for c, lengths in CLASSES.items()} \
            if modulation != constellation.QPSK else None
        for length in LENGTHS:
            r = results[(modulation, length)]
            length_class = int(length).bit_length() - 1
            hard_word = hard[length_class][0]
            soft_word = soft_table[length_class][0] if soft_table else None
            rows.append("# %-5s %4d %3d %d %6.3f %6.3f %7.2f %s 0x%08X %s %s %s" % (
                constellation.NAMES[modulation], length, r["bursts"], r["missed"], r["arrival_preamble"],
                r["arrival_burst"], r["open_loop"], ratio_at(results, modulation, length, hard_word, False),
                hard_word, ratio_at(results, modulation, length, soft_word, True) if soft_word else "     -",
                "0x%08X" % soft_word if soft_word else "         -", ratio_at(results, modulation, length, TODAY,
                                                                             False)))

    lines = ["# Written by dv/model/gains_design.py (%s effort); do not edit." % effort,
             "# LOOP_GAINS reset words, row 6 x modulation + length class - 7: 4:0 carrier kp, 12:8 carrier ki,",
             "# 20:16 timing kp, 28:24 timing ki. Every class is chosen from the model's loops at Es/N0 %.0f dB,"
             % ESN0_DB,
             "# 16 Msym/s, timing within half a symbol and offsets within 10% of the symbol rate, as the word",
             "# with the lowest worst RMS over the lengths run for its class (128 and 240 for class 7), among",
             "# the words run with timing kp %d to %d and timing ki %d to %d." % (TIMING_KP_RANGE + TIMING_KI_RANGE),
             "# Decisions: %s." % ", ".join("%s %s" % (constellation.NAMES[m], decisions[m]) for m in range(3)),
             "#",
             "# row modulation class word"]
    for row, word in enumerate(words):
        lines.append("%2d %-5s %2d 0x%08X" % (row, constellation.NAMES[row // 6], 7 + row % 6, word))
    lines += ["#",
              "# RMS over the square root of the bound. Arrival against the preamble's bound and against the",
              "# bound of the whole burst (preamble known, data unknown). Open-loop and reported frequency against",
              "# the whole burst's bound: the reported frequency with hard decisions at the class's best hard word,",
              "# with soft decisions at its best soft word, and with hard decisions at 0x%08X." % TODAY,
              "# modulation length bursts missed arrival_preamble arrival_burst open_loop hard word soft word "
              "today"]
    lines += rows
    text = "\n".join(lines) + "\n"
    open(OUTPUT, "w").write(text)
    print(text)


if __name__ == "__main__":
    main()
