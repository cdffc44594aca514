#!/usr/bin/env python3
"""Local search around the lowest bursts of the symbol floor.

Usage:
  floor_search.py --round R [--start] [--lowest N] [--variants M] CASES TARGETS_LOG [TARGETS_LOG ...]
  floor_search.py --report CASES TARGETS_LOG [TARGETS_LOG ...]

CASES is the build's case folder, holding each shard's bursts.txt. A targets.log is written by
dv/tb/summarize.py --mer-at-least with one "mer frame" line per burst naming its shard. --round
appends round R to dv/tests/cases/symbol_floor_search.txt: for each of the N lowest bursts of each
log not yet varied, M variants that move one or two of its parameters a little and keep to the range of the
floor, each sent with the bursts that were on air with it. --start adds the known low bursts below
and their variants. --report prints the figures of each log and, for the search, the lowest by
round.
"""
import argparse
import math
import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import generate  # noqa: E402

signal_cases = sys.modules["signal_cases"]
waveform = generate.waveform

HEADER = """# Written by dv/tests/floor_search.py from the MER of earlier runs; not edited by hand.
# round group parent rate length level offset timing planned bin seed start
# level in RMS ADC steps, offset in symbol rates off the planned carrier, timing in symbols,
# planned offset from the bin centre in Hz, start the plan tick relative to the group's first burst
"""
THRESHOLDS = (45, 36, 34, 33, 32)  # dB
LENGTH_CLASSES = ((128, 256), (257, 768), (769, 4096))

# Known low bursts, each with the burst that was on air with it. The first is 0.306 symbol early
# and 8.25% of the rate high with a neighbour two bins away, the second the lowest of the first
# 384 wide bursts. The neighbour of the first is not known, so one is drawn within the range.
STARTS = (
    ("close", [
        {"rate": 3, "length": 204, "level": 141.0, "freq": 0.0825, "timing": -0.306, "planned": 0.0, "bin": 2,
         "seed": 1, "start": 0},
        {"rate": 2, "length": 320, "level": 300.0, "freq": -0.04, "timing": 0.2, "planned": 0.0, "bin": 0,
         "seed": 2, "start": -3000},
    ]),
    ("wide_worst", [
        {"rate": 1, "length": 137, "level": 342.2, "freq": -0.0818, "timing": 0.074, "planned": 2471749.0, "bin": 11,
         "seed": 3, "start": 36333},
        {"rate": 0, "length": 637, "level": 331.0, "freq": -0.0027, "timing": -0.274, "planned": 442580.0, "bin": 29,
         "seed": 4, "start": 0},
    ]),
)


# READING
def read_mer(log):
    """(MER, case, frame, index) of every burst of one targets.log."""
    pattern = re.compile(r"^mer frame (\d+) index (\d+) (\S+) dB in (\S+)$")
    bursts = []
    with open(log) as handle:
        for line in handle:
            if line.startswith("mer frame"):
                match = pattern.match(line.strip())
                if not match:
                    raise ValueError(f"{log}: unreadable line {line.strip()}")
                bursts.append((float(match.group(3)), match.group(4), int(match.group(1)), int(match.group(2))))
    if not bursts:
        raise ValueError(f"{log}: no burst MER")
    return bursts


def read_case(folder):
    """Frame and index to the burst's fields of bursts.txt."""
    bursts = {}
    with open(os.path.join(folder, "bursts.txt")) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if len(fields) != 11:
                raise ValueError(f"{folder}/bursts.txt line {number}: unreadable")
            bursts[(int(fields[0]), int(fields[1]))] = {
                "rate": int(fields[2]), "length": int(fields[3]), "level": float(fields[4]), "freq": float(fields[5]),
                "timing": float(fields[6]), "planned": float(fields[7]), "bin": int(fields[8]),
                "seed": int(fields[9]), "tick": int(fields[10])}
    return bursts


def measured(cases, logs):
    """Every burst of the logs as (MER, case, frame, index, fields)."""
    shards = {}
    out = []
    for log in logs:
        for mer, case, frame, index in read_mer(log):
            if case not in shards:
                shards[case] = read_case(os.path.join(cases, case))
            out.append((mer, case, frame, index, shards[case][(frame, index)]))
    return out, shards


def on_air(burst, others):
    """The bursts of a shard whose spans overlap that of burst."""
    lead, span = signal_cases.floor_span(burst, signal_cases.FLOOR_GUARD)
    first = burst["tick"] - lead
    found = []
    for other in others:
        if other is burst:
            continue
        other_lead, other_span = signal_cases.floor_span(other, signal_cases.FLOOR_GUARD)
        if other["tick"] - other_lead <= first + span and first <= other["tick"] - other_lead + other_span:
            found.append(other)
    return found


def group_of(burst, others):
    """A burst and those on air with it, plan ticks relative to the first of them."""
    members = [burst] + on_air(burst, others)
    base = min(b["tick"] for b in members)
    group = []
    for b in members:
        member = {key: value for key, value in b.items() if key != "tick"}
        member["start"] = b["tick"] - base
        group.append(member)
    return group


# VARIANTS
def bin_distance(a, b):
    return min((a - b) % 32, (b - a) % 32)


def vary(group, rng, count):
    """Variants of the group's first burst, each moving one or two of its parameters."""
    moves = ("offset", "timing", "level", "length", "planned", "seed", "bin", "neighbour")
    variants = []
    while len(variants) < count:
        target = dict(group[0])
        neighbours = [dict(b) for b in group[1:]]
        chosen = rng.choice(len(moves), size=int(rng.integers(1, 3)), replace=False)
        for move in (moves[k] for k in chosen):
            sign = rng.choice((-1, 1))
            if move == "offset":
                target["freq"] = float(np.clip(target["freq"] + sign * rng.uniform(0.003, 0.02), -0.1, 0.1))
            elif move == "timing":
                target["timing"] = float(np.clip(target["timing"] + sign * rng.uniform(0.01, 0.08), -0.5, 0.5))
            elif move == "level":
                target["level"] = target["level"] * math.exp(sign * rng.uniform(0.05, 0.25))
            elif move == "length":
                step = max(4, int(target["length"] * rng.uniform(0.02, 0.12)))
                target["length"] = int(np.clip(target["length"] + sign * step, 128, 4096))
            elif move == "planned":
                reach = signal_cases.floor_reach(target["rate"])
                target["planned"] = float(np.clip(target["planned"] + sign * rng.uniform(0.05, 0.3) * reach,
                                                  -reach, reach))
            elif move == "seed":
                target["seed"] = int(rng.integers(1 << 31))
            elif move == "bin" and neighbours:
                near = [k for k in range(32) if all(bin_distance(k, n["bin"]) >= signal_cases.FLOOR_BIN_SPACING
                                                    for n in neighbours)
                        and any(bin_distance(k, n["bin"]) == signal_cases.FLOOR_BIN_SPACING for n in neighbours)]
                target["bin"] = int(rng.choice(near))
            elif move == "neighbour" and neighbours:
                for n in neighbours:
                    n["freq"] = rng.uniform(-0.1, 0.1)
                    n["timing"] = rng.uniform(-0.5, 0.5)
                    n["seed"] = int(rng.integers(1 << 31))
        levels = signal_cases.FLOOR_LEVELS
        room = signal_cases.FLOOR_ON_AIR - max([n["level"] for n in neighbours] + [0.0])
        target["level"] = float(np.clip(target["level"], levels[0], min(levels[1], room)))
        target["freq"] = round(target["freq"], 4)
        target["timing"] = round(target["timing"], 3)
        target["level"] = round(target["level"], 1)
        variant = [target] + neighbours
        if variant != group and variant not in variants:
            variants.append(variant)
    return variants


def write_round(path, number, entries):
    """Appends the groups of a round, each (parent, group), to the list."""
    text = open(path).read() if os.path.exists(path) else HEADER
    for group_index, (parent, group) in enumerate(entries):
        base = min(b["start"] for b in group)
        for b in group:
            text += (f"{number} {group_index} {parent} {b['rate']} {b['length']} {b['level']:.1f} {b['freq']:.4f} "
                     f"{b['timing']:.3f} {b['planned']:.0f} {b['bin']} {b['seed']} {b['start'] - base}\n")
    with open(path, "w") as handle:
        handle.write(text)


def next_round(options):
    path = signal_cases.FLOOR_SEARCH_LIST
    done = [s for s in signal_cases.read_floor_search(path)]
    if any(number >= options.round for number, _ in done):
        sys.exit(f"round {options.round} is already in the list")
    varied = {b["parent"] for _, groups in done for group in groups for b in group[:1]}
    rng = np.random.default_rng(9100 + options.round)
    entries = []
    if options.start:
        for name, group in STARTS:
            entries.append((name, group))
            entries += [(name, variant) for variant in vary(group, rng, options.variants)]
    picked = []
    for log in options.logs:
        bursts, shards = measured(options.cases, [log])
        count = 0
        for mer, case, frame, index, fields in sorted(bursts, key=lambda item: item[0]):
            tag = f"{case}:{index}"
            if tag in varied:
                continue
            varied.add(tag)
            picked.append((mer, tag))
            group = group_of(fields, list(shards[case].values()))
            entries += [(tag, variant) for variant in vary(group, rng, options.variants)]
            count += 1
            if count == options.lowest:
                break
    write_round(path, options.round, entries)
    for mer, tag in picked:
        print(f"varied {tag} at {mer:.2f} dB")
    print(f"round {options.round}: {len(entries)} groups")


# REPORT
def describe(item):
    mer, case, _, index, b = item
    return (f"{mer:.2f} dB  {case} index {index}: {2 << b['rate']} Msym/s, {b['length']} symbols, "
            f"{b['level']:.0f} steps, {100 * b['freq']:+.2f}% off, {b['timing']:+.3f} symbol, "
            f"planned {b['planned'] / 1e6:+.2f} MHz, bin {b['bin']}, seed {b['seed']}")


def figures(name, items):
    values = [item[0] for item in items]
    if not values:
        return f"{name:>18}: no bursts"
    under = " ".join(f"{sum(v < t for v in values):4d}" for t in THRESHOLDS)
    return f"{name:>18}: {len(values):5d} bursts, lowest {min(values):6.2f}, mean {np.mean(values):6.2f} dB, under {under}"


def report(options):
    bursts, shards = measured(options.cases, options.logs)
    print(f"under {', '.join(str(t) for t in THRESHOLDS)} dB")
    print(figures("all", bursts))
    for rate in range(4):
        print(figures(f"{2 << rate} Msym/s", [b for b in bursts if b[4]["rate"] == rate]))
    for low, high in LENGTH_CLASSES:
        print(figures(f"{low} to {high} symbols", [b for b in bursts if low <= b[4]["length"] <= high]))
    for rate in range(4):
        for low, high in LENGTH_CLASSES:
            items = [b for b in bursts if b[4]["rate"] == rate and low <= b[4]["length"] <= high]
            print(figures(f"{2 << rate}M {low}-{high}", items))
    print("lowest ten:")
    for item in sorted(bursts, key=lambda item: item[0])[:10]:
        others = on_air(item[4], list(shards[item[1]].values()))
        near = min((bin_distance(item[4]["bin"], o["bin"]) for o in others), default=None)
        print("  " + describe(item) + (f", nearest burst on air {near} bins away" if others else ", alone"))

    # Search shards by round
    rounds = {}
    for shard, (number, _) in enumerate(signal_cases.read_floor_search()):
        rounds[f"symbol_floor_search_{shard}"] = number
    by_round = {}
    for item in bursts:
        if item[1] in rounds:
            by_round.setdefault(rounds[item[1]], []).append(item)
    lowest = None
    for number in sorted(by_round):
        low = min(by_round[number], key=lambda item: item[0])
        moved = "" if lowest is None else f", lowest so far moved by {min(low[0], lowest) - lowest:+.2f} dB"
        lowest = low[0] if lowest is None else min(lowest, low[0])
        print(f"round {number}: {len(by_round[number])} bursts, lowest {describe(low)}{moved}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--round", type=int)
    parser.add_argument("--start", action="store_true")
    parser.add_argument("--lowest", type=int, default=4)
    parser.add_argument("--variants", type=int, default=6)
    parser.add_argument("--report", action="store_true")
    parser.add_argument("cases")
    parser.add_argument("logs", nargs="+")
    options = parser.parse_args()
    if options.report == (options.round is not None):
        parser.error("give one of --round and --report")
    if options.report:
        report(options)
    else:
        next_round(options)


if __name__ == "__main__":
    main()
