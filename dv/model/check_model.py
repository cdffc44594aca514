#!/usr/bin/env python3
"""Checks of the reference model against hand-worked cases and the bounds.

Usage: check_model.py OUTDIR [--quick]
Writes OUTDIR/model_check.result and exits non-zero on any failure.
"""

import os
import sys
import traceback

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import control  # noqa: E402
import waveform  # noqa: E402
from control import Entry  # noqa: E402

RESULTS = []


def check(name, condition, detail=""):
    RESULTS.append((name, bool(condition), detail))


def plan_actions(entries, strobes, guard=64, commit_cycle=10, extra=()):
    actions = [(0, "write", control.REG_GUARD, guard)]
    for index, entry in enumerate(entries):
        for word, value in enumerate(entry.words()):
            actions.append((1, "write", control.PLAN_WINDOW + 16 * index + 4 * word, value))
    actions.append((commit_cycle, "write", control.REG_PLAN_COMMIT, len(entries)))
    actions += [(cycle, "strobe") for cycle in strobes]
    actions += list(extra)
    return actions


def by_index(model):
    return {(r.frame, r.index): r for r in model.departures()}


# CONTROL MODEL
def check_walk_and_due():
    strobe = 100
    frame_start = 2 * strobe + control.FRAME_LEAD
    guard = 64
    entries = [Entry(tick=5000, length=128, rate=3), Entry(tick=5001, length=200, rate=0)]
    model = control.run(plan_actions(entries, [strobe], guard), lambda r: {"end_tick": 0})
    records = by_index(model)

    # entry 0 examined when the timebase first reads open - A
    open0 = frame_start + 5000 - guard
    walk0 = (open0 - control.ARM_LEAD + 1) // 2
    check("walk cycle of entry 0", records[(1, 0)].walk_cycle == walk0, records[(1, 0)].walk_cycle)
    close0 = frame_start + 5000 + guard + 5334  # ceil(128 x 125 / 3)
    check("due cycle of a detected entry", records[(1, 0)].due_cycle == (close0 + 8192 + 1) // 2,
          records[(1, 0)].due_cycle)
    # odd open tick rounds the walk cycle up; it is also the next cycle
    check("walk cycle of entry 1", records[(1, 1)].walk_cycle == walk0 + 1, records[(1, 1)].walk_cycle)
    close1 = frame_start + 5001 + guard + 66667  # ceil(200 x 1000 / 3)
    check("due cycle rounds up", records[(1, 1)].due_cycle == (close1 + 8192 + 1) // 2)
    check("frame number starts at 1", model.frame == 1)


def check_rejects():
    strobe = 100
    frame_start = 2 * strobe + control.FRAME_LEAD
    guard = 100
    entries = [Entry(tick=3000, length=128, rate=3)]
    open0 = frame_start + 3000 - guard
    walk0 = -(-(open0 - control.ARM_LEAD) // 2)
    # one cycle later, 64 and 63 ticks before open
    entries.append(Entry(tick=2 * (walk0 + 1) + 64 - frame_start + guard, length=128, rate=3))
    entries.append(Entry(tick=2 * (walk0 + 2) + 63 - frame_start + guard, length=128, rate=3))
    entries.append(Entry(tick=2 * (walk0 + 3) + 10 - frame_start + guard, length=128, rate=3, modulation=2))
    entries.append(Entry(tick=guard - 1, length=128, rate=3))
    entries.append(Entry(tick=9000, length=4097, rate=3))
    entries.append(Entry(tick=9000, length=4096, rate=3))
    model = control.run(plan_actions(entries, [strobe], guard))
    records = by_index(model)
    status = [records[(1, k)].status for k in range(len(entries))]
    expected = [control.MISSED, control.MISSED, control.LATE, control.INVALID, control.INVALID,
                control.INVALID, control.MISSED]
    check("reject precedence and late boundary", status == expected, status)

    # an empty aperture at the later of open and walk tick plus A
    late = records[(1, 2)]
    due = (2 * late.walk_cycle + control.ARM_LEAD + 2 * control.REPORT_LATENCY + 1) // 2
    check("late record due from its walk tick", late.due_cycle == due, (late.due_cycle, due))
    check("reject carries context zero", late.ctx == 0)


def check_contexts():
    strobe = 100
    frame_start = 2 * strobe + control.FRAME_LEAD
    guard = 64
    entries = [Entry(tick=2000 + 2 * k, length=128, rate=3) for k in range(control.NUM_CTX)]
    close0 = frame_start + 2000 + guard + 5334
    departure0 = (close0 + 2 * control.REPORT_LATENCY + 1) // 2
    to_tick = lambda walk: 2 * walk + control.ARM_LEAD - frame_start + guard
    for walk in (departure0 + 1, departure0 + 2, departure0 + 3, departure0 + 4):
        entries.append(Entry(tick=to_tick(walk), length=128, rate=3))
    model = control.run(plan_actions(entries, [strobe], guard))
    records = by_index(model)
    ctx = [records[(1, k)].ctx for k in range(control.NUM_CTX)]
    check("lowest free contexts in order", ctx == list(range(control.NUM_CTX)))
    check("first departure", records[(1, 0)].departure == departure0, records[(1, 0)].departure)
    tail = [(records[(1, k)].status, records[(1, k)].ctx) for k in range(64, 68)]
    expected = [(control.NO_CONTEXT, 0), (control.MISSED, 0), (control.MISSED, 1), (control.MISSED, 2)]
    check("release latency of two cycles", tail == expected, tail)


def check_record_order():
    strobe = 100
    guard = 0
    # three apertures closing on one tick leave on consecutive cycles in plan order
    entries = [Entry(tick=4000 + 2 * (2 - k) * 0, length=128, rate=3, bin=k) for k in range(3)]
    model = control.run(plan_actions(entries, [strobe], guard))
    ordered = model.departures()
    check("equal due cycles leave in index order",
          [r.index for r in ordered] == [0, 1, 2] and
          [r.departure - ordered[0].departure for r in ordered] == [0, 1, 2])
    check("equal due cycles share the due", len({r.due_cycle for r in ordered}) == 1)


def check_swap():
    guard = 64
    bank0 = [Entry(tick=1000, length=128, rate=3), Entry(tick=40000, length=128, rate=3)]
    bank1 = [Entry(tick=3000, length=128, rate=3, bin=9)]
    first, second = 100, 100 + 16384
    actions = plan_actions(bank0, [first, second], guard)
    for word, value in enumerate(bank1[0].words()):
        actions.append((first + 10, "write", control.PLAN_WINDOW + 4 * word, value))
    actions.append((second - 1, "write", control.REG_PLAN_COMMIT, 1))
    model = control.run(actions)
    records = by_index(model)
    check("swap at the next strobe", (2, 0) in records and records[(2, 0)].entry.bin == 9)
    ended = records.get((1, 1))
    frame2 = 2 * second + control.FRAME_LEAD
    check("frame ended record", ended is not None and ended.status == control.FRAME_ENDED and
          ended.due_cycle == (frame2 + 2 * control.REPORT_LATENCY) // 2)

    # a commit in the strobe cycle waits for the following strobe
    actions = plan_actions(bank0, [first, second], guard)
    for word, value in enumerate(bank1[0].words()):
        actions.append((first + 10, "write", control.PLAN_WINDOW + 4 * word, value))
    actions.append((second, "write", control.REG_PLAN_COMMIT, 1))
    model = control.run(actions)
    records = by_index(model)
    check("commit in the strobe cycle is not swapped", records[(2, 0)].entry.bin == 0)

    # a second commit while pending is refused
    actions = plan_actions(bank0, [first], guard) + [(20, "write", control.REG_PLAN_COMMIT, 1)]
    model = control.run(actions)
    check("commit while pending refused", len(model.slverr) == 1)


def check_early_strobe():
    guard = 64
    entries = [Entry(tick=1000, length=128, rate=3)]
    model = control.run(plan_actions(entries, [100, 100 + 8191], guard))
    check("early strobe ignored", model.frame == 1 and model.strobe_early)
    model = control.run(plan_actions(entries, [100, 100 + 8192], guard))
    check("strobe FRAME_LEAD later accepted", model.frame == 2 and not model.strobe_early)


# WAVEFORM
def check_waveform():
    rng = np.random.default_rng(7)
    rate = 3
    burst = waveform.Burst(bin=0, offset=0, rate=rate, length=2000, arrival=1000.25, amplitude=100.0,
                           bits=rng.integers(0, 2, 2 * 1936))
    signal = waveform.synthesize(60000, [burst], 0.0, rng)
    period = waveform.symbol_ticks(rate)
    inner = signal[int(burst.arrival + 100 * period):int(burst.end_tick() - 100 * period)]
    power_db = 10 * np.log10(np.mean(np.abs(inner) ** 2) / 100.0 ** 2)
    check("burst mean power equals amplitude squared", abs(power_db) < 0.1, power_db)

    # matched filter at the symbol centres gives amplitude times the symbol
    ticks = np.arange(len(signal))
    centres = burst.arrival + period * np.arange(64, 80)
    values = []
    for centre in centres:
        window = (ticks > centre - 12 * period) & (ticks < centre + 12 * period)
        values.append(np.sum(signal[window] * waveform.rrc((centre - ticks[window]) / period)) / period)
    error = np.max(np.abs(np.array(values) / 100.0 - burst.symbols()[64:80]))
    check("matched filter recovers symbols", error < 0.02, error)


def main():
    if len(sys.argv) < 2:
        print(__doc__)
        return 2
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    for step in (check_walk_and_due, check_rejects, check_contexts, check_record_order, check_swap,
                 check_early_strobe, check_waveform):
        try:
            step()
        except Exception:
            check(step.__name__, False, traceback.format_exc(limit=3))
    failures = [r for r in RESULTS if not r[1]]
    with open(os.path.join(outdir, "model_check.result"), "w") as f:
        f.write("checks %d failures %d\n" % (len(RESULTS), len(failures)))
        for name, passed, detail in RESULTS:
            f.write("%s %s %s\n" % ("PASS" if passed else "FAIL", name, detail if not passed else ""))
    for name, passed, detail in RESULTS:
        print("%s %s %s" % ("PASS" if passed else "FAIL", name, "" if passed else detail))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
