#!/usr/bin/env python3
"""Es/N0 of the on-frequency and the 10% off-frequency burst of offset_isi, block against model.

Usage: measure_offset_isi.py RUN_DIR
RUN_DIR is the folder of a run of the case (build/test/offset_isi), holding records_out.txt
and packets_out.txt. Exits non-zero when either burst's MER misses the model by over 0.2 dB.
"""

import os
import sys
import tempfile

import numpy as np

TESTS_DIR = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(TESTS_DIR, "..", "model"))
sys.path.insert(0, TESTS_DIR)

import control  # noqa: E402
import generate  # noqa: E402
import receiver  # noqa: E402

MER_TARGET = 0.2  # dB against the model at Es/N0 20 dB
LLR_MAX = 31


def read_records(path):
    records = {}
    for line in open(path):
        fields = line.split()
        if len(fields) < 9:
            raise SystemExit("unreadable record line: %s" % line.strip())
        records[(int(fields[1]), int(fields[2]))] = [int(v) for v in fields[:9]]
    return records


def read_llrs(path):
    llrs = {}
    for line in open(path):
        fields = line.split()
        values = [int(v) for v in fields[4].split(",")] if len(fields) > 4 and fields[4] != "-" else []
        llrs[(int(fields[0]), int(fields[1]))] = np.array(values)
    return llrs


def main():
    if len(sys.argv) != 2:
        print(__doc__)
        return 2
    run_dir = sys.argv[1]
    records = read_records(os.path.join(run_dir, "records_out.txt"))
    llrs = read_llrs(os.path.join(run_dir, "packets_out.txt"))

    # the same samples and plan as the run
    case = generate.CASES["offset_isi"]()
    model, samples = case.finish(tempfile.mkdtemp())
    rows = []
    for record in model.records:
        if record.status != control.DETECTED:
            continue
        key = (record.frame, record.index)
        if key not in records:
            raise SystemExit("no record for %s" % (key,))
        burst = record.measurement["burst"]
        result = receiver.demodulate(samples, record.entry, record.frame_start, case.guard, path="channel")
        if result is None:
            raise SystemExit("model misses %s" % (key,))
        block = records[key][8] / 16
        values = llrs.get(key, np.array([]))
        bits = np.asarray(burst.bits)
        errors = int(np.sum((values < 0).astype(int) != bits)) if len(values) == len(bits) else -1
        saturated = int(np.sum(np.abs(values) == LLR_MAX))

        # MER from the soft bits, which only holds when no LLR is saturated
        soft = np.nan
        if len(values) and saturated == 0:
            magnitude = np.abs(values.astype(float))
            soft = 10 * np.log10(np.mean(magnitude) ** 2 / np.var(magnitude))
        rows.append((key, burst.freq_error / 16e6, record.measurement["esn0"] / 16, result["esn0"] / 16, block,
                     soft, errors, saturated, len(values)))

    print("%-8s %7s %9s %9s %9s %9s %9s %10s %10s" % ("burst", "offset", "built dB", "model dB", "block dB",
                                                       "block-mdl", "soft dB", "hard errs", "saturated"))
    failed = False
    for key, offset, built, modelled, block, soft, errors, saturated, count in rows:
        print("%-8s %6.1f%% %9.2f %9.2f %9.2f %9.2f %9.2f %10d %5d/%d" % (
            "%d/%d" % key, 100 * offset, built, modelled, block, block - modelled, soft, errors, saturated, count))
        failed |= abs(block - modelled) > MER_TARGET or errors != 0
    on = [r for r in rows if abs(r[1]) < 0.01]
    off = [r for r in rows if abs(r[1]) >= 0.01]
    if on and off:
        print("on minus off: block %.2f dB, model %.2f dB" % (on[0][4] - off[0][4], on[0][3] - off[0][3]))
    print("MER against the model within %.1f dB: %s" % (MER_TARGET, "no" if failed else "yes"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
