#!/usr/bin/env python3
"""Detection counts and measurement errors over top-level runs.

Usage: summarize.py [targets] RUN_FOLDER CASE_FOLDER [RUN_FOLDER CASE_FOLDER ...]
A run folder holds the testbench's records_out.txt and a case folder its
records.txt, and model.txt and bounds.txt where the case has them. Records
are paired by frame and plan index. Where the model also detected a burst,
the block's and the model's errors against the synthesized values are
compared on the same bursts. Each target given fails the run when it is
missed or cannot be measured.
"""

import argparse
import math
import os
import sys

DETECTED = 0
MISSED = 1
FIELDS = ("arrival", "freq_error", "power", "esn0")
TIMING_FIELDS = ("arrival", "freq_error")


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


def read_bounds(path):
    bounds = {}
    if not os.path.exists(path):
        return bounds
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 4:
                bounds[(int(fields[0]), int(fields[1]))] = [float(text) for text in fields[2:]]
    return bounds


def rms(values):
    return math.sqrt(sum(values) / len(values)) if values else float("nan")


def main(arguments):
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--detected-at-least", type=float, help="share of bursts detected, 0 to 1")
    parser.add_argument("--false-under", type=float, help="share of empty apertures detected, 0 to 1")
    parser.add_argument("--ratio-at-most", type=float, help="block RMS over model RMS, arrival and frequency")
    parser.add_argument("--bound-at-most", type=float, help="model RMS over the bound, arrival and frequency")
    parser.add_argument("--mer-within", type=float,
                        help="dB by which the mean Es/N0 reading may fall below the model's, as the MER target")
    parser.add_argument("folders", nargs="+")
    options = parser.parse_args(arguments)
    if len(options.folders) % 2:
        parser.error("run and case folders come in pairs")
    planned = detected = empty = false_detections = missing = 0
    squares = {name: [] for name in FIELDS}
    esn0_gaps = []  # block minus model Es/N0 in dB on common bursts
    paired = {name: ([], []) for name in FIELDS}  # block and model squares on common bursts
    model_squares = {name: ([], []) for name in TIMING_FIELDS}  # model error and bound squares
    for run, case in zip(options.folders[0::2], options.folders[1::2]):
        expected = read_records(f"{case}/records.txt")
        received = read_records(f"{run}/records_out.txt")
        model = read_model(f"{case}/model.txt")
        bounds = read_bounds(f"{case}/bounds.txt")
        for key, (status, values) in expected.items():
            if key not in received:
                missing += 1
                continue
            got_status, got_values = received[key]
            if status == DETECTED:
                planned += 1
                if key in model and key in bounds:
                    for position, name in enumerate(TIMING_FIELDS):
                        if values[position] is not None:
                            model_squares[name][0].append((model[key][position] - values[position]) ** 2)
                            model_squares[name][1].append(bounds[key][position] ** 2)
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
                if key in model and got_values[3] is not None:
                    esn0_gaps.append((got_values[3] - model[key][3]) / 16.0)
            elif status == MISSED:
                empty += 1
                false_detections += got_status == DETECTED

    failures = []
    print(f"bursts {planned} detected {detected}", end="")
    print(f" ({100.0 * detected / planned:.2f}%)" if planned else "")
    print(f"empty apertures {empty} false detections {false_detections}", end="")
    print(f" ({100.0 * false_detections / empty:.3f}%)" if empty else "")
    if options.detected_at_least is not None:
        if not planned or detected < options.detected_at_least * planned:
            failures.append(f"detected {detected} of {planned}, target {100 * options.detected_at_least:.1f}%")
    if options.false_under is not None:
        if not empty or false_detections >= options.false_under * empty:
            failures.append(f"false detections {false_detections} in {empty} empty apertures, "
                            f"target under {100 * options.false_under:.1f}%")
    for name in FIELDS:
        if squares[name]:
            print(f"{name} rms error {rms(squares[name]):.2f} over {len(squares[name])} bursts")
        block, model = paired[name]
        ratio = rms(block) / rms(model) if block and rms(model) > 0 else float("inf")
        if block:
            print(f"{name} block {rms(block):.2f} model {rms(model):.2f} ratio {ratio:.3f}"
                  f" over {len(block)} bursts both detected")
        if options.ratio_at_most is not None and name in TIMING_FIELDS:
            if not block or ratio > options.ratio_at_most:
                failures.append(f"{name} block over model ratio {ratio:.3f} over {len(block)} bursts, "
                                f"target {options.ratio_at_most}")
    if esn0_gaps:
        gap = sum(esn0_gaps) / len(esn0_gaps)
        print(f"esn0 block minus model mean {gap:.3f} dB, worst {min(esn0_gaps):.3f} dB over {len(esn0_gaps)} bursts")
    if options.mer_within is not None:
        if not esn0_gaps or sum(esn0_gaps) / len(esn0_gaps) < -options.mer_within:
            failures.append(f"mean Es/N0 below the model by more than {options.mer_within} dB"
                            f" over {len(esn0_gaps)} bursts")
    for name in TIMING_FIELDS:
        errors, bound = model_squares[name]
        ratio = rms(errors) / rms(bound) if errors and rms(bound) > 0 else float("inf")
        if errors:
            print(f"{name} model {rms(errors):.2f} bound {rms(bound):.2f} ratio {ratio:.3f}"
                  f" over {len(errors)} bursts the model detected")
        if options.bound_at_most is not None:
            if not errors or ratio > options.bound_at_most:
                failures.append(f"{name} model over bound ratio {ratio:.3f} over {len(errors)} bursts, "
                                f"target {options.bound_at_most}")
    if missing:
        failures.append(f"{missing} expected records missing from the runs")
    for failure in failures:
        print(f"TARGET MISSED: {failure}")
    judged = [options.detected_at_least, options.false_under, options.ratio_at_most, options.bound_at_most,
              options.mer_within]
    if any(target is not None for target in judged):
        print("TARGETS MET" if not failures else "TARGETS NOT MET")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
