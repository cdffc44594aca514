#!/usr/bin/env python3
"""Detection counts and measurement errors over top-level runs.

Usage: summarize.py RUN_FOLDER CASE_FOLDER [RUN_FOLDER CASE_FOLDER ...]
A run folder holds the testbench's records_out.txt and a case folder its
records.txt, and model.txt where the case has one. Records are paired by
frame and plan index. Where the model also detected a burst, the block's
and the model's errors against the synthesized values are compared on the
same bursts.
"""

import os

import math
import sys

DETECTED = 0
MISSED = 1
FIELDS = ("arrival", "freq_error", "power", "esn0")


def read_records(path):
    records = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if len(fields) != 9:
                raise ValueError(f"{path} line {number}: {line.strip()}")
            key = (int(fields[1]), int(fields[2]))
            status = int(fields[3])
            values = [None if text == "x" else int(text) for text in fields[5:]]
            records[key] = (status, values)
    return records


def read_model(path):
    results = {}
    if not os.path.exists(path):
        return results
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 7 and int(fields[2]) == DETECTED:
                results[(int(fields[0]), int(fields[1]))] = [float(text) for text in fields[3:]]
    return results


def rms(values):
    return math.sqrt(sum(values) / len(values)) if values else float("nan")


def main(arguments):
    if len(arguments) < 2 or len(arguments) % 2:
        print(__doc__)
        return 2
    planned = detected = empty = false_detections = missing = 0
    squares = {name: [] for name in FIELDS}
    paired = {name: ([], []) for name in FIELDS}  # block and model squares on common bursts
    for run, case in zip(arguments[0::2], arguments[1::2]):
        expected = read_records(f"{case}/records.txt")
        received = read_records(f"{run}/records_out.txt")
        model = read_model(f"{case}/model.txt")
        for key, (status, values) in expected.items():
            if key not in received:
                missing += 1
                continue
            got_status, got_values = received[key]
            if status == DETECTED:
                planned += 1
                if got_status != DETECTED:
                    continue
                detected += 1
                for position, (name, want, got) in enumerate(zip(FIELDS, values, got_values)):
                    if want is None:
                        continue
                    squares[name].append((got - want) ** 2)
                    if key in model:
                        paired[name][0].append((got - want) ** 2)
                        paired[name][1].append((model[key][position] - want) ** 2)
            elif status == MISSED:
                empty += 1
                false_detections += got_status == DETECTED

    print(f"bursts {planned} detected {detected}", end="")
    print(f" ({100.0 * detected / planned:.2f}%)" if planned else "")
    print(f"empty apertures {empty} false detections {false_detections}")
    for name in FIELDS:
        if squares[name]:
            print(f"{name} rms error {rms(squares[name]):.2f} over {len(squares[name])} bursts")
        block, model = paired[name]
        if block:
            ratio = rms(block) / rms(model) if rms(model) > 0 else float("inf")
            print(f"{name} block {rms(block):.2f} model {rms(model):.2f} ratio {ratio:.3f}"
                  f" over {len(block)} bursts both detected")
    if missing:
        print(f"{missing} expected records missing from the runs")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
