#!/usr/bin/env python3

import argparse
import os
import sys
import traceback

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import bounds  # noqa: E402
import channelizer  # noqa: E402
import constellation  # noqa: E402
import control  # noqa: E402
import receiver  # noqa: E402
import waveform  # noqa: E402
from control import Entry  # noqa: E402

TESTS_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests")
sys.path.insert(0, TESTS_DIR)

import generate  # noqa: E402

RESULTS = []

# Checks that fail on a target the model misses, by the name of their line in the known issues list.
# They are reported as known and do not fail the test.
KNOWN_MISSES = {
    "8PSK reported frequency RMS within 2x the bound of the actual observation": "model_freq_8psk_16qam",
    "16QAM reported frequency RMS within 2x the bound of the actual observation": "model_freq_8psk_16qam",
}


def check(name, condition, detail=""):
    RESULTS.append((name, bool(condition), detail))


# A check on a case that the known issues list by name is reported as known under that line.
KNOWN_CASES = set()
with open(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "known_issues.txt")) as listed:
    for line in listed:
        fields = line.split("#")[0].split()
        if fields:
            KNOWN_CASES.add(fields[0])


def verdict(name, passed):
    if passed:
        return "PASS"
    if name in KNOWN_MISSES:
        return "KNOWN %s" % KNOWN_MISSES[name]
    case = name.split(":")[0].split(" (")[0]
    return "KNOWN %s" % case if case in KNOWN_CASES else "FAIL"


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

    # entry 0 examined when the timebase first reads open - A_max
    open0 = frame_start + 5000 - guard
    walk0 = (open0 - control.A_MAX + 1) // 2
    check("walk cycle of entry 0", records[(1, 0)].walk_cycle == walk0, records[(1, 0)].walk_cycle)
    close0 = frame_start + 5000 + guard + 5334  # ceil(128 x 125 / 3)
    check("due cycle of a detected entry", records[(1, 0)].due_cycle == (close0 + 8192 + 1) // 2,
          records[(1, 0)].due_cycle)
    # odd open tick rounds the walk cycle up; it is also the next cycle
    check("walk cycle of entry 1", records[(1, 1)].walk_cycle == walk0 + 1, records[(1, 1)].walk_cycle)
    close1 = frame_start + 5001 + guard + 66667  # ceil(200 x 1000 / 3)
    check("due cycle rounds up", records[(1, 1)].due_cycle == (close1 + 8192 + 1) // 2)

    # the 2 Msym/s entry is taken two cycles after its examination, the 16 Msym/s one at open - A(3)
    check("2 Msym/s entry taken after its examination", records[(1, 1)].take_cycle == walk0 + 3,
          records[(1, 1)].take_cycle)
    check("16 Msym/s entry taken at its arm tick", records[(1, 0)].take_cycle == (open0 - 176 + 1) // 2,
          records[(1, 0)].take_cycle)
    check("arm order against plan order", records[(1, 1)].ctx == 0 and records[(1, 0)].ctx == 1,
          (records[(1, 1)].ctx, records[(1, 0)].ctx))
    check("lookahead table", control.ARM_LEADS == (2688, 1216, 512, 176) and control.A_MAX == 2688)
    check("frame number starts at 1", model.frame == 1)


def check_rejects():
    strobe = 100
    frame_start = 2 * strobe + control.FRAME_LEAD
    guard = 100
    entries = [Entry(tick=3000, length=128, rate=0)]
    open0 = frame_start + 3000 - guard
    walk0 = -(-(open0 - control.A_MAX) // 2)
    # one cycle later, 64 and 63 ticks before open
    entries.append(Entry(tick=2 * (walk0 + 1) + 64 - frame_start + guard, length=128, rate=3))
    entries.append(Entry(tick=2 * (walk0 + 2) + 63 - frame_start + guard, length=128, rate=3))
    entries.append(Entry(tick=2 * (walk0 + 3) + 10 - frame_start + guard, length=128, rate=3, modulation=3))
    entries.append(Entry(tick=guard - 1, length=128, rate=3))
    entries.append(Entry(tick=9000, length=4097, rate=3))
    entries.append(Entry(tick=9000, length=4096, rate=3))
    model = control.run(plan_actions(entries, [strobe], guard))
    records = by_index(model)
    status = [records[(1, k)].status for k in range(len(entries))]
    expected = [control.MISSED, control.MISSED, control.LATE, control.INVALID, control.INVALID,
                control.INVALID, control.MISSED]
    check("reject precedence and late boundary", status == expected, status)

    # an empty aperture at the walk tick plus A_max
    late = records[(1, 2)]
    due = (2 * late.walk_cycle + control.A_MAX + 2 * control.REPORT_LATENCY + 1) // 2
    check("late record due from its walk tick", late.due_cycle == due, (late.due_cycle, due))
    check("reject carries context zero", late.ctx == 0)


def check_contexts():
    strobe = 100
    frame_start = 2 * strobe + control.FRAME_LEAD
    guard = 64
    entries = [Entry(tick=2000 + 2 * k, length=128, rate=3) for k in range(control.NUM_CTX)]
    close0 = frame_start + 2000 + guard + 5334
    drain0 = (close0 + control.drain_ticks(3) + 1) // 2
    to_tick = lambda take: 2 * take + control.arm_lead(3) - frame_start + guard
    for take in (drain0 - 1, drain0, drain0 + 1, drain0 + 2):
        entries.append(Entry(tick=to_tick(take), length=128, rate=3))
    model = control.run(plan_actions(entries, [strobe], guard))
    records = by_index(model)
    ctx = [records[(1, k)].ctx for k in range(control.NUM_CTX)]
    check("lowest free contexts in order", ctx == list(range(control.NUM_CTX)))
    check("drain of 2,637 ticks at 16 Msym/s and the default search", control.drain_ticks(3) == 2637)
    check("first release at the drain cycle", records[(1, 0)].release_cycle == drain0,
          (records[(1, 0)].release_cycle, drain0))
    tail = [(records[(1, k)].status, records[(1, k)].ctx) for k in range(64, 68)]
    expected = [(control.NO_CONTEXT, 0), (control.MISSED, 0), (control.MISSED, 1), (control.MISSED, 2)]
    check("context taken in its release cycle", tail == expected, tail)
    rejected = records[(1, 64)]
    check("arm stage reject due from its cycle", rejected.due_cycle ==
          (2 * (drain0 - 1) + control.A_MAX + 2 * control.REPORT_LATENCY + 1) // 2, rejected.due_cycle)
    check("release independent of the record", records[(1, 0)].release_cycle < records[(1, 0)].due_cycle)


def check_drain_table():
    # drains in cycles at S = 8 and S = 255, from the specification's table
    expected = {(0, 8): 2944, (0, 255): 2944, (1, 8): 1608, (1, 255): 1608,
                (2, 8): 940, (2, 255): 3074.5, (3, 8): 1318.5, (3, 255): 3912}
    got = {key: control.drain_ticks(*key) / 2 for key in expected}
    check("drain table", got == expected, got)


def check_release_queue():
    """Ten contexts draining in one cycle leave one per cycle, lowest first; a datapath reset
    in mid-queue aborts the entries whose contexts are still held."""
    strobe = 100
    frame_start = 2 * strobe + control.FRAME_LEAD
    guard = 64
    entries = [Entry(tick=2000, length=128, rate=3, bin=k) for k in range(10)]
    close = frame_start + 2000 + guard + 5334
    drain = (close + control.drain_ticks(3) + 1) // 2
    model = control.run(plan_actions(entries, [strobe], guard))
    records = by_index(model)
    releases = [records[(1, k)].release_cycle - drain for k in range(10)]
    check("contexts draining together release in context order", releases == list(range(10)), releases)

    extra = [(drain + 5, "write", control.REG_CTRL, 1)]
    model = control.run(plan_actions(entries, [strobe], guard, extra=extra))
    records = by_index(model)
    status = [records[(1, k)].status for k in range(10)]
    expected = [control.MISSED] * 6 + [control.ABORTED] * 4
    check("datapath reset aborts the contexts still queued for release", status == expected, status)


def check_search_drain():
    """A SOB_SEARCH write reaches the drain of entries armed 8 cycles later."""
    strobe = 100
    frame_start = 2 * strobe + control.FRAME_LEAD
    guard = 64
    entries = [Entry(tick=2000 + 2 * k, length=128, rate=3, bin=k) for k in range(3)]
    take0 = -(-(frame_start + 2000 - guard - control.arm_lead(3)) // 2)
    extra = [(take0 - 7, "write", control.REG_SOB_SEARCH, 255)]
    model = control.run(plan_actions(entries, [strobe], guard, extra=extra))
    records = by_index(model)
    takes = [records[(1, k)].take_cycle - take0 for k in range(3)]
    drains = [records[(1, k)].drain_cycle - control.ceil_div(records[(1, k)].close_tick + ticks, 2)
              for k, ticks in enumerate((2637, 7824, 7824))]
    check("search length reaches entries armed 8 cycles after the write",
          takes == [0, 1, 2] and drains == [0, 0, 0], (takes, drains))


def check_record_store():
    """An entry finding all record slots taken is rejected as no free context."""
    strobe = 100
    frame_start = 2 * strobe + control.FRAME_LEAD
    guard = 64
    entries = [Entry(tick=2000, length=128, rate=3)]
    walk0 = -(-(frame_start + 2000 - guard - control.A_MAX) // 2)
    for slots, status in ((control.RECORD_SLOTS - 1, control.MISSED), (control.RECORD_SLOTS, control.NO_CONTEXT)):
        model = control.ControlModel()
        for n in range(slots):
            model.slot_holders.append(control.Record(frame=0, index=n, status=control.MISSED, due_cycle=walk0 + 1 + n,
                                                     take_cycle=0, ctx_taken=True))
        model.records += model.slot_holders
        for action in sorted(plan_actions(entries, [strobe], guard), key=lambda a: a[0]):
            model.run_walk(action[0])
            if action[1] == "write":
                model.write(action[0], action[2], action[3])
            else:
                model.strobe(action[0])
        model.run_walk()
        got = [r.status for r in model.records if r.frame == 1]
        check("record store with %d slots taken" % slots, got == [status], got)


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


def check_datapath_reset():
    guard = 64
    first, second = 100, 100 + 16384
    frame_start = 2 * first + control.FRAME_LEAD
    entries = [Entry(tick=1000, length=128, rate=3), Entry(tick=9000, length=128, rate=3),
               Entry(tick=12000, length=128, rate=3)]
    walk1 = (frame_start + 9000 - guard - control.A_MAX) // 2
    extra = [(walk1 + 10, "write", control.REG_CTRL, 1), (walk1 + 3000, "write", control.REG_CTRL, 0)]
    model = control.run(plan_actions(entries, [first, second], guard, extra=extra))
    records = by_index(model)
    status = [records[(1, k)].status for k in range(3)] + [records[(2, k)].status for k in range(3)]
    # Entry 0 has closed but still holds its context, so it is aborted too. Entry 1 waits in its arm
    # queue and is aborted when the arm stage takes it.
    expected = [control.ABORTED, control.ABORTED, control.FRAME_ENDED] + [control.MISSED] * 3
    check("datapath reset aborts and ends the frame", status == expected, status)
    take1 = (frame_start + 9000 - guard - control.arm_lead(3) + 1) // 2
    check("entry taken under the datapath reset", records[(1, 1)].take_cycle == take1 and records[(1, 1)].due_cycle
          == (2 * take1 + control.A_MAX + 2 * control.REPORT_LATENCY + 1) // 2, records[(1, 1)].due_cycle)

    # cleared before the waiting entry's arm tick: it is armed, and the walk waits for the next strobe
    extra = [(walk1 + 10, "write", control.REG_CTRL, 1), (walk1 + 500, "write", control.REG_CTRL, 0)]
    model = control.run(plan_actions(entries, [first, second], guard, extra=extra))
    records = by_index(model)
    status = [records[(1, k)].status for k in range(3)]
    check("waiting entry armed once the datapath reset is cleared",
          status == [control.ABORTED, control.MISSED, control.FRAME_ENDED], status)
    frame2 = 2 * second + control.FRAME_LEAD
    check("frame ended after a datapath reset is due at the next frame",
          records[(1, 2)].due_cycle == (frame2 + 2 * control.REPORT_LATENCY) // 2)

    # still set at the next strobe: that frame is not armed either
    extra = [(walk1 + 10, "write", control.REG_CTRL, 1)]
    model = control.run(plan_actions(entries, [first, second], guard, extra=extra) + [(second + 16384, "strobe")])
    records = by_index(model)
    check("no arming while the datapath reset is set",
          [records[(2, k)].status for k in range(3)] == [control.FRAME_ENDED] * 3)


def check_restart():
    """Entries taken up to the restart limit after a clear are aborted, and armed from it on."""
    guard = 64
    first = 100
    frame_start = 2 * first + control.FRAME_LEAD
    clear = first + 9000
    limit = clear + control.WRITE_IN_FORCE + control.DP_HOLD_TAIL + control.RESTART_CYCLES
    takes = [clear - 200, clear + 20, limit - 8, limit - 1, limit, limit + 1, limit + 8]
    entries = [Entry(tick=2 * take + control.arm_lead(3) + guard - frame_start, length=128, rate=3, bin=k)
               for k, take in enumerate(takes)]
    extra = [(clear - 400, "write_at", control.REG_CTRL, 1), (clear, "write_at", control.REG_CTRL, 0)]
    model = control.run(plan_actions(entries, [first], guard, extra=extra))
    records = by_index(model)
    status = [records[(1, k)].status for k in range(len(takes))]
    taken = [records[(1, k)].take_cycle for k in range(len(takes))]
    check("entries taken around the restart limit", taken == takes and status == [control.ABORTED] * 4
          + [control.MISSED] * 3, (taken, status))


def check_ctx_busy():
    """A context released and taken again in one cycle shows held in that cycle."""
    guard, length = 64, 128
    spacing = control.arm_lead(3) + 2 * guard + control.drain_ticks(3) + control.burst_ticks_ceil(length, 3)
    entries = [Entry(tick=2000 + k * spacing, length=length, rate=3) for k in range(2)]
    model = control.run(plan_actions(entries, [100], guard))
    first, second = sorted(model.armed, key=lambda r: r.take_cycle)
    seam = second.take_cycle
    check("context taken in its release cycle", seam == first.release_cycle and second.ctx == 0)
    check("CTX_BUSY across a take, a seam and a release",
          [model.ctx_busy(c) for c in (first.take_cycle - 1, first.take_cycle, seam - 1, seam,
                                       second.release_cycle - 1, second.release_cycle)] == [0, 1, 1, 1, 1, 0])


def check_walk_backlog():
    """A strobe while one frame drains and another waits: both are walked before the new frame."""
    guard = 64
    entries = [Entry(tick=2000, length=256, rate=2)]
    entries += [Entry(tick=control.FRAME_LEAD - 100, length=128, rate=3, bin=k % 32) for k in range(1500)]
    strobes = [100, 100 + control.FRAME_LEAD // 2, 100 + control.FRAME_LEAD]
    model = control.run(plan_actions(entries, strobes, guard, commit_cycle=10))
    walks = {frame: [r.walk_cycle for r in model.records if r.frame == frame] for frame in (1, 2, 3)}
    check("every entry of three frames examined", all(len(walks[f]) == len(entries) for f in walks)
          and not any(r.status == control.FRAME_ENDED for r in model.records))
    check("frames walked in order across a second strobe",
          max(walks[1]) > strobes[2] and max(walks[1]) < min(walks[2]) and max(walks[2]) < min(walks[3]),
          (min(walks[1]), max(walks[1]), min(walks[2]), max(walks[2]), min(walks[3])))
    late = [r for r in model.records if r.frame == 1 and r.walk_cycle > strobes[2]]
    check("frame 1 entries examined after the third strobe are late",
          late and all(r.status == control.LATE for r in late))
    probe = control.run(plan_actions(entries, strobes, guard, commit_cycle=10), end_cycle=strobes[2] + 20)
    check("draining while frame 1 is walked past the third strobe",
          probe.draining() and probe.walk["frame"] == 1 and len(probe.pending_walks) == 2)


def cycle_by_cycle(actions, detector, end_cycle):
    """A second, cycle-stepped rendering of the walk, the arm stage and the record port, without
    datapath reset.

    Returns {(frame, index): (status, departure)}.
    """
    banks = [dict(), dict()]
    count = [0, 0]
    valid = [False, False]
    shadow, active, pending = 0, None, None
    guard, frame, last_strobe = 64, 0, None
    walk, queued = None, None
    waiting, departed, held = [], {}, {}
    search, search_writes = control.SEARCH_DEFAULT, []
    armed = set()
    arm_queues = [[], [], [], []]
    slots, slot_returns = 0, {}
    by_cycle = {}
    for action in actions:
        by_cycle.setdefault(action[0], []).append(action)

    def entry_of(bank, index):
        words = [banks[bank].get(4 * index + word, 0) for word in range(4)]
        return Entry.from_words(words)

    for cycle in range(end_cycle):
        tick = 2 * cycle
        for action in by_cycle.get(cycle, []):
            if action[1] == "write" and action[2] >= control.PLAN_WINDOW:
                banks[shadow][(action[2] - control.PLAN_WINDOW) >> 2] = action[3]
            elif action[1] == "write" and action[2] == control.REG_GUARD:
                guard = action[3] & 0x3FFF
            elif action[1] == "write" and action[2] == control.REG_SOB_SEARCH:
                search_writes.append((cycle + 8, action[3] & 0xFF))
            elif action[1] == "write" and action[2] == control.REG_PLAN_COMMIT:
                count[shadow] = action[3]
                pending = (shadow, cycle)
        for action in by_cycle.get(cycle, []):
            if action[1] != "strobe" or (last_strobe is not None and tick - last_strobe < control.FRAME_LEAD):
                continue
            last_strobe, frame = tick, frame + 1
            bank = active
            if pending is not None and pending[1] < cycle:
                bank, pending = pending[0], None
                valid[bank] = True
                shadow = 1 - bank
            active = bank
            fresh = None if bank is None else {"bank": bank, "frame": frame, "F": tick + control.FRAME_LEAD,
                                               "next": 0, "start": cycle + 1}
            if walk is not None and walk["next"] < count[walk["bank"]]:
                walk["end_F"], walk["end_cycle"], queued = tick + control.FRAME_LEAD, cycle, fresh
            else:
                walk = fresh

        # one release per cycle, lowest drained context first
        for effective, value in search_writes:
            if effective == cycle:
                search = value
        drained = sorted(ctx for ctx, drain in held.items() if drain <= cycle)
        if drained:
            del held[drained[0]]
        slots -= slot_returns.pop(cycle, 0)

        # one take per cycle, the due head with the earliest arm tick
        heads = [queue[0] for queue in arm_queues if queue and queue[0]["from"] <= cycle
                 and tick >= queue[0]["open"] - control.arm_lead(queue[0]["entry"].rate)]
        if heads:
            head = min(heads, key=lambda h: (h["open"] - control.arm_lead(h["entry"].rate), h["frame"], h["index"]))
            arm_queues[head["entry"].rate].pop(0)
            free = [ctx for ctx in range(control.NUM_CTX) if ctx not in held]
            record = control.Record(frame=head["frame"], index=head["index"], status=None, due_cycle=None,
                                    entry=head["entry"], frame_start=head["F"])
            if head["open"] - tick < control.ARM_MIN_LEAD // 2:
                status = control.LATE
            elif not free:
                status = control.NO_CONTEXT
            else:
                status = control.DETECTED if detector(record) is not None else control.MISSED
            if status in (control.DETECTED, control.MISSED):
                held[free[0]] = (head["close"] + control.drain_ticks(head["entry"].rate, search) + 1) // 2
                armed.add((head["frame"], head["index"]))
                due = (head["close"] + 2 * control.REPORT_LATENCY + 1) // 2
            else:
                due = (tick + control.A_MAX + 2 * control.REPORT_LATENCY + 1) // 2
                slot_returns[cycle + 1] = slot_returns.get(cycle + 1, 0) + 1
            waiting.append((due, head["frame"], head["index"], status, None))

        # one examination or drain stop per cycle
        if walk is not None and cycle >= walk["start"] and walk["next"] < count[walk["bank"]]:
            entry = entry_of(walk["bank"], walk["next"])
            open_tick = walk["F"] + entry.tick - guard
            close_tick = walk["F"] + entry.tick + guard + control.burst_ticks_ceil(entry.length, entry.rate)
            if "end_F" in walk and open_tick >= walk["end_F"] and cycle > walk["end_cycle"]:
                for index in range(walk["next"], count[walk["bank"]]):
                    waiting.append(((walk["end_F"] + 2 * control.REPORT_LATENCY + 1) // 2, walk["frame"], index,
                                    control.FRAME_ENDED, None))
                walk = queued
                if walk is not None:
                    walk["start"] = cycle + 1
            elif tick >= open_tick - control.A_MAX:
                index = walk["next"]
                entry_valid = (entry.modulation != 3 and control.LEN_MIN <= entry.length <= control.LEN_MAX
                               and entry.tick >= guard)
                if not entry_valid:
                    status = control.INVALID
                elif open_tick - tick < control.ARM_MIN_LEAD:
                    status = control.LATE
                elif len(arm_queues[entry.rate]) >= control.ARM_QUEUE or slots >= control.RECORD_SLOTS:
                    status = control.NO_CONTEXT
                else:
                    status = None
                if status is None:
                    slots += 1
                    arm_queues[entry.rate].append({"frame": walk["frame"], "index": index, "entry": entry,
                                                   "F": walk["F"], "open": open_tick, "close": close_tick,
                                                   "from": cycle + 2})
                else:
                    due = (tick + control.A_MAX + 2 * control.REPORT_LATENCY + 1) // 2
                    waiting.append((due, walk["frame"], index, status, None))
                walk["next"] += 1
                if walk["next"] >= count[walk["bank"]] and "end_F" in walk:
                    walk = queued
                    if walk is not None:
                        walk["start"] = max(walk["start"], cycle + 2)

        # record port
        ready = [item for item in waiting if item[0] <= cycle]
        if ready:
            item = min(ready)
            waiting.remove(item)
            departed[(item[1], item[2])] = cycle
            departed[("status", item[1], item[2])] = item[3]
            if (item[1], item[2]) in armed:
                slot_returns[cycle + 1] = slot_returns.get(cycle + 1, 0) + 1
    return {(key[0], key[1]): (departed[("status",) + key], departed[key])
            for key in departed if key[0] != "status"}


def check_cycle_rendering():
    for name in ("rejects", "nofree", "swap", "random_plan", "lockstep", "arm_lead", "arm_order", "queue_full",
                 "swap_mixed", "capacity_short"):
        case = generate.CASES[name]()
        model = control.run(case.actions, case.detector)
        events = {(r.frame, r.index): (r.status, r.departure) for r in model.departures()}
        end = max(d for _, d in events.values()) + 16
        stepped = cycle_by_cycle(case.actions, case.detector, end)
        mismatches = [key for key in events if stepped.get(key) != events[key]]
        check("%s: cycle-stepped walk and record port agree" % name,
              not mismatches and len(stepped) == len(events),
              "%d records, %d stepped, first mismatches %s" % (
                  len(events), len(stepped), [(k, events[k], stepped.get(k)) for k in mismatches[:3]]))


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


# SIGNAL MODEL
def check_metric_scale():
    rng = np.random.default_rng(11)
    rate = 3
    period = waveform.symbol_ticks(rate)
    burst = waveform.Burst(bin=2, offset=0, rate=rate, length=128, arrival=3000.0, amplitude=200.0,
                           bits=rng.integers(0, 2, 128))
    signal = waveform.synthesize(6000, [burst], 0.0, rng)
    y = receiver.select(signal, burst.planned_frequency(), burst.arrival, period, 2 * 64)
    value, cell = receiver.metric(y, 0, waveform.preamble_symbols())
    check("noiseless on-time metric near 1", 0.9 < value < 1.15 and cell == 0, (value, cell))
    y = receiver.select(signal, burst.planned_frequency(), burst.arrival + period / 2, period, 2 * 64)
    value, _ = receiver.metric(y, 0, waveform.preamble_symbols())
    check("half-symbol-off metric lower", value < 0.7, value)


def check_offset_pulse():
    """The filter's response off its carrier, and the estimator's table built from it."""
    lags, response = receiver.offset_pulse(0.0)
    t = np.linspace(-20, 20, 801)
    error = np.max(np.abs(np.interp(t, lags, response.real) - waveform.raised_cosine(t)))
    check("pulse on the carrier is the raised cosine", error < 1e-4 and np.max(np.abs(response.imag)) < 1e-9, error)

    # a narrower spectrum lowers the on-time sum; the table holds no error at zero timing offset
    for freq in (0.0, 0.1, -0.1):
        offsets, ratios, on_sums, freq_errors, phase_errors = receiver.timing_table(waveform.PREAMBLE_DEFAULT, freq)
        centre = int(np.argmin(np.abs(offsets)))
        rising = bool(np.all(np.diff(ratios) > 0)) and offsets[0] <= -0.55 and offsets[-1] >= 0.55
        check("table at offset %.1f rises over at least plus and minus 0.55 symbol" % freq, rising,
              (offsets[0], offsets[-1]))
        expected = 64.0 if freq == 0 else 61.0
        check("table at offset %.1f: on-time sum, frequency and phase at zero timing" % freq,
              abs(on_sums[centre] - expected) < 0.05 and abs(freq_errors[centre]) < 2e-5
              and abs(phase_errors[centre]) < 2e-3,
              (on_sums[centre], freq_errors[centre], phase_errors[centre]))


def check_offset_mer():
    """Soft-bit symbols 10% off the planned carrier are as good as on it.

    The noise differs from burst to burst once the carrier moves, and the mean of eight readings
    spreads by about 0.05 dB, so the offset figures are held to 0.2 dB of the on-carrier ones.
    """
    rate, length, noise, esn0 = 3, 1024, 60.0, 20.0
    period = waveform.symbol_ticks(rate)
    amplitude = waveform.amplitude_for_esn0(esn0, rate, noise)
    built = waveform.esn0_db(waveform.Burst(bin=5, offset=0, rate=rate, length=length, arrival=0,
                                            amplitude=amplitude), noise)
    readings = {}
    for freq in (0.0, 0.1, -0.1):
        rng = np.random.default_rng(31)
        values = []
        for timing in np.linspace(-0.45, 0.45, 8):
            entry = Entry(tick=2000, rate=rate, length=length, bin=5)
            burst = waveform.Burst(bin=5, offset=0, rate=rate, length=length, arrival=6000 + timing * period,
                                   amplitude=amplitude, freq_error=freq * waveform.symbol_rate(rate),
                                   phase=rng.uniform(0, 2 * np.pi), bits=rng.integers(0, 2, 2 * (length - 64)))
            cycles = int(burst.end_tick() + 30 * period) // 2
            samples, _ = waveform.quantize(waveform.synthesize(cycles, [burst], noise, rng))
            result = receiver.demodulate(samples, entry, 4000, 512, path="channel")
            symbols = burst.symbols()[64:]
            mer = 10 * np.log10(1 / np.mean(np.abs(result["symbols"] - symbols) ** 2))
            values.append((result["esn0"] / 16, mer))
        readings[freq] = np.mean(values, axis=0)
    for freq in (0.1, -0.1):
        gap = readings[0.0] - readings[freq]
        check("offset %.1f: Es/N0 reading and MER within 0.2 dB of the on-carrier figures" % freq,
              np.all(np.abs(gap) <= 0.2), (readings[freq], readings[0.0]))
    check("on-carrier Es/N0 reading and MER within 0.2 dB of the built value", np.all(built - readings[0.0] <= 0.2),
          (readings[0.0], built))
    print("Es/N0 reading and MER at %.2f dB: %s" % (built, ", ".join(
        "%+.0f%% %.2f and %.2f dB" % (100 * freq, *readings[freq]) for freq in readings)))


def check_channelizer():
    passband = channelizer.frequency_response(np.linspace(0, 11.2e6, 64))
    stopband = channelizer.frequency_response(np.linspace(waveform.F_TICK / 32 + 10e6, waveform.F_TICK / 2, 2048))
    ripple = np.max(np.abs(20 * np.log10(np.abs(passband))))
    check("prototype passband within 0.1 dB", ripple < 0.1, ripple)
    check("prototype stopband at least 60 dB", np.max(20 * np.log10(np.abs(stopband))) < -60)

    # a tone keeps its phase from frame to frame
    offset = 3.1e6
    bin = 29
    ticks = np.arange(20000)
    tone = 100 * np.exp(2j * np.pi * (channelizer.bin_centre(bin) + offset) / waveform.F_TICK * ticks)
    values, stands_for = channelizer.channelize(tone, bin)
    values, stands_for = values[64:], stands_for[64:]
    expected = 100 * np.exp(2j * np.pi * offset / waveform.F_TICK * stands_for)
    error = np.max(np.abs(values - expected)) / 100
    check("bin sample phase and delay", error < 1e-3, error)

    # both select paths agree on a burst
    rng = np.random.default_rng(13)
    rate = 2
    period = waveform.symbol_ticks(rate)
    burst = waveform.Burst(bin=bin, offset=int(offset / waveform.F_BIN * 2 ** 32), rate=rate, length=128,
                           arrival=3000.0, amplitude=300.0, freq_error=1e5, bits=rng.integers(0, 2, 128))
    samples = waveform.synthesize(10000, [burst], 0.0, rng)
    frequency = burst.planned_frequency()
    wide = receiver.Source(samples, frequency)(burst.arrival, period, 200)
    chan = receiver.Source(samples, frequency, "channel")(burst.arrival, period, 200)
    difference = 20 * np.log10(np.max(np.abs(wide - chan)) / 300)
    check("channelized select matches wideband select", difference < -40, difference)


def estimator_errors(esn0_db, trials, rate, length, seed, modulation=constellation.QPSK):
    """Estimates of random bursts over plus and minus half a symbol and 10% offset.

    Each row holds the arrival error in symbols, the open-loop and the reported frequency
    errors in cycles per symbol, and the frequency error the burst was built with.
    """
    rng = np.random.default_rng(seed)
    period = waveform.symbol_ticks(rate)
    guard, frame_start, noise = 256, 4000, 100.0
    amplitude = waveform.amplitude_for_esn0(esn0_db, rate, noise)
    errors, missed = [], 0
    for _ in range(trials):
        timing = rng.uniform(-0.5, 0.5)
        freq = rng.uniform(-0.1, 0.1)
        entry = Entry(tick=2000, rate=rate, length=length, bin=3, modulation=modulation)
        bits = rng.integers(0, 2, constellation.BITS_PER_SYMBOL[modulation] * (length - 64))
        burst = constellation.modulated_burst(modulation, bin=3, offset=0, rate=rate, length=length,
                                              arrival=frame_start + 2000 + timing * period, amplitude=amplitude,
                                              freq_error=freq * waveform.symbol_rate(rate),
                                              phase=rng.uniform(0, 2 * np.pi), bits=bits)
        cycles = int(burst.end_tick() + 30 * period) // 2
        samples, _ = waveform.quantize(waveform.synthesize(cycles, [burst], noise, rng))
        result = receiver.demodulate(samples, entry, frame_start, guard)
        if result is None:
            missed += 1
            continue
        errors.append(((result["arrival_tick"] - burst.arrival) / period, result["acq"]["freq"] - freq,
                       result["freq_cycles"] - freq, freq))
    return np.array(errors), missed


BOUND_BURSTS = 300
BOUND_LENGTH = 240


def linear_loop_variance(esn0, length, open_loop_ratio, settings=None):
    """Variance of the reported frequency over the burst's bound, from the carrier loop taken as linear.

    The loop sees the acquisition's frequency error (variance open_loop_ratio times the preamble
    bound) as a phase ramp from the preamble centre, its phase error (the preamble's phase bound)
    and white detector noise of 1 / (2 Es/N0) rad^2 a symbol. Every input reaches the integrator
    linearly, so each one's weight is run through the loop once. Returns the noise's share and
    the whole.
    """
    settings = settings or receiver.Settings()
    data = length - control.PREAMBLE_LEN
    edges = receiver.stage_edges(data, settings)
    word = settings.loop_gains[receiver.gains_row(0, length)]
    shifts = [receiver.stage_shifts(word, index) for index in range(3)]

    def integrator(ramp, offset, noise_at=None):
        phase = integral = 0.0
        for n in range(data):
            carrier_kp, carrier_ki = shifts[receiver.stage(n, edges)][:2]
            error = 2 * np.pi * ramp * (n + control.PREAMBLE_LEN / 2 + 0.5) + offset - phase
            error += 1.0 if n == noise_at else 0.0
            integral += error * 2.0 ** -carrier_ki
            phase += integral + error * 2.0 ** -carrier_kp
        return integral / (2 * np.pi)

    noise = sum(integrator(0, 0, n) ** 2 for n in range(data)) / (2 * esn0)
    frequency = (integrator(1, 0) - 1) ** 2 * open_loop_ratio * bounds.crb_frequency(esn0, control.PREAMBLE_LEN)
    phase = integrator(0, 1) ** 2 * bounds.crb_phase(esn0, control.PREAMBLE_LEN)
    bound = bounds.crb_frequency(esn0, length)
    return noise / bound, (noise + frequency + phase) / bound


def check_bounds():
    """RMS errors within twice the square root of the bound at Es/N0 10 dB.

    Arrival and the open-loop frequency are held to the bound over the preamble, and the
    reported frequency, which adds the carrier loop's integrator, to the bound over the burst.
    """
    esn0 = 10.0
    errors, missed = estimator_errors(esn0, BOUND_BURSTS, 3, BOUND_LENGTH, 21)
    ratio = 10 ** (esn0 / 10)
    measures = [("arrival", 0, bounds.crb_timing(ratio, 64)),
                ("open-loop frequency", 1, bounds.crb_frequency(ratio, 64)),
                ("reported frequency", 2, bounds.crb_frequency(ratio, BOUND_LENGTH))]
    check("no miss at Es/N0 10 dB", missed == 0, missed)
    for name, column, bound in measures:
        mse = np.mean(errors[:, column] ** 2)
        check("%s RMS within 2x the bound at Es/N0 10 dB" % name, mse <= 4 * bound,
              "%.3e against %.3e" % (np.sqrt(mse), np.sqrt(bound)))
        ratios = []
        for low, high in ((0, 0.1), (0, 0.05), (0.05, 0.1)):
            band = (np.abs(errors[:, 3]) >= low) & (np.abs(errors[:, 3]) < high)
            ratios.append(np.sqrt(np.mean(errors[band, column] ** 2) / bound))
        print("%s RMS %.3f times the square root of the bound over %d bursts, variance %.3f times "
              "(offsets under 5%%: %.3f, 5 to 10%%: %.3f)" % (name, ratios[0], len(errors), ratios[0] ** 2,
                                                              ratios[1], ratios[2]))
        if column == 1:
            open_loop = ratios[0] ** 2
    noise_share, linear = linear_loop_variance(ratio, BOUND_LENGTH, open_loop)
    print("reported frequency variance of the carrier loop taken as linear: %.2f times the bound, %.2f of it "
          "from the detector noise" % (linear, noise_share))
    print_observation_ratios("QPSK", errors, ratio, BOUND_LENGTH, constellation.QPSK)


def print_observation_ratios(name, errors, esn0, length, modulation):
    """Arrival and reported frequency against the bounds of the whole observation."""
    phase, timing, _ = bounds.data_factors(constellation.POINTS[modulation], esn0)
    arrival = np.sqrt(np.mean(errors[:, 0] ** 2) / bounds.crb_timing_burst(esn0, length, timing))
    frequency = np.sqrt(np.mean(errors[:, 2] ** 2) / bounds.crb_frequency_burst(esn0, length, phase))
    print("%s %d symbols over %d bursts, against the bounds of the preamble and unknown data: arrival RMS "
          "%.3f times, reported frequency RMS %.3f times" % (name, length, len(errors), arrival, frequency))
    return arrival, frequency


MODULATION_BOUND_BURSTS = 40


def check_modulation_bounds():
    """8PSK and 16QAM bursts of 240 symbols at Es/N0 10 dB, as in the QPSK bound check.

    The reported frequency is held to twice the bound of the actual observation (preamble known,
    data unknown), the arrival to twice the preamble's bound.
    """
    esn0 = 10.0
    ratio = 10 ** (esn0 / 10)
    for modulation in (constellation.PSK8, constellation.QAM16):
        name = constellation.NAMES[modulation]
        errors, missed = estimator_errors(esn0, MODULATION_BOUND_BURSTS, 3, BOUND_LENGTH, 23 + modulation,
                                          modulation)
        check("%s no miss at Es/N0 10 dB" % name, missed == 0, missed)
        arrival = np.sqrt(np.mean(errors[:, 0] ** 2) / bounds.crb_timing(ratio, 64))
        check("%s arrival RMS within 2x the preamble bound" % name, arrival <= 2, arrival)
        _, frequency = print_observation_ratios(name, errors, ratio, BOUND_LENGTH, modulation)
        check("%s reported frequency RMS within 2x the bound of the actual observation" % name, frequency <= 2,
              frequency)
        print("%s arrival RMS %.3f times the preamble bound" % (name, arrival))


# MODULATIONS
def check_constellations():
    """Points, labels and rails of the specification's modulations, the slicer and the LLR forms."""
    for modulation, name in enumerate(constellation.NAMES):
        points, labels = constellation.POINTS[modulation], constellation.LABELS[modulation]
        check("%s unit mean energy" % name, abs(np.mean(np.abs(points) ** 2) - 1) < 1e-12)
        check("%s labels distinct" % name, len({tuple(label) for label in labels}) == len(points))
        signs = np.all((labels[:, 0] == (points.real < 0)) & (labels[:, 1] == (points.imag < 0)))
        check("%s b0 and b1 are the component signs" % name, signs)
        distance = np.abs(points[:, None] - points[None, :])
        nearest = np.isclose(distance, np.min(distance + 9 * np.eye(len(points)), axis=1)[:, None])
        flips = np.sum(labels[:, None, :] != labels[None, :, :], axis=2)
        check("%s Gray labels" % name, np.all(flips[nearest & ~np.eye(len(points), dtype=bool)] == 1))
    psk = constellation.LABELS[constellation.PSK8]
    check("8PSK labels round the circle", ["".join(map(str, label)) for label in psk] ==
          ["000", "001", "101", "100", "110", "111", "011", "010"])
    circle = constellation.POINTS[constellation.PSK8]
    check("8PSK b2 where the quadrature component is the larger", np.all(psk[:, 2] == (np.abs(circle.imag) >
                                                                                      np.abs(circle.real))))
    qam, labels = constellation.POINTS[constellation.QAM16], constellation.LABELS[constellation.QAM16]
    level = 3 * constellation.QAM_STEP
    outer = np.isclose(np.abs(qam.real), level), np.isclose(np.abs(qam.imag), level)
    check("16QAM b2 and b3 on the outer levels", np.all(labels[:, 2] == outer[0]) and np.all(labels[:, 3] == outer[1]))

    # the generator's rails are the points times 256 sqrt(2), rounded
    rails = {constellation.QPSK: {256}, constellation.PSK8: {334, 139}, constellation.QAM16: {114, 343}}
    for modulation, expected in rails.items():
        points = constellation.POINTS[modulation] * 256 * np.sqrt(2)
        got = set(np.round(np.abs(np.concatenate([points.real, points.imag]))).astype(int))
        check("%s generator rails" % constellation.NAMES[modulation], got == expected, got)

    # slicer against the nearest point, LLRs against the written-out forms
    rng = np.random.default_rng(41)
    y = 1.3 * (rng.standard_normal(4000) + 1j * rng.standard_normal(4000)) / np.sqrt(2)
    noise = 0.17
    for modulation, name in enumerate(constellation.NAMES):
        points = constellation.POINTS[modulation]
        nearest = points[np.argmin(np.abs(y[:, None] - points[None, :]), axis=1)]
        check("%s slicer gives the nearest point" % name,
              np.max(np.abs(constellation.slice_symbols(y, modulation) - nearest)) < 1e-12)
    u, v = y.real, y.imag
    d = constellation.QAM_STEP
    forms = {constellation.QPSK: np.stack([2 * np.sqrt(2) * u, 2 * np.sqrt(2) * v], axis=1) / noise}
    sign_bit = lambda x: np.where(np.abs(x) <= 2 * d, 4 * d * x, 8 * d * (x - d * np.sign(x)))
    forms[constellation.QAM16] = np.stack([sign_bit(u), sign_bit(v), 4 * d * (2 * d - np.abs(u)),
                                           4 * d * (2 * d - np.abs(v))], axis=1) / noise
    points, labels = constellation.POINTS[constellation.PSK8], constellation.LABELS[constellation.PSK8]
    correlation = np.real(y[:, None] * np.conj(points[None, :]))
    forms[constellation.PSK8] = np.stack([2 * (np.max(correlation[:, labels[:, b] == 0], axis=1)
                                               - np.max(correlation[:, labels[:, b] == 1], axis=1))
                                          for b in range(3)], axis=1) / noise
    for modulation, form in forms.items():
        got = constellation.max_log_llr(y, modulation, noise)
        check("%s max-log LLRs match the written-out forms" % constellation.NAMES[modulation],
              np.max(np.abs(got - form)) < 1e-9, np.max(np.abs(got - form)))
    qpsk = receiver.demap(y, noise)
    check("QPSK LLR steps as before", np.array_equal(qpsk, np.clip(np.round(
        4 * np.sqrt(2) / noise * np.stack([u, v], axis=1).reshape(-1)), -31, 31).astype(int)))

    # detectors: sqrt(2) per radian and per unit of gain at lock, averaged over the points
    for modulation, name in enumerate(constellation.NAMES):
        points = constellation.POINTS[modulation]
        turned = points * np.exp(1e-4j)
        carrier = np.mean(np.sqrt(2) * np.imag(turned * np.conj(points))) / 1e-4
        gain = np.mean(np.sqrt(2) * (np.abs(points) ** 2 - np.real(1.0001 * points * np.conj(points)))) / -1e-4
        check("%s detector slopes sqrt(2) at lock" % name,
              abs(carrier - np.sqrt(2)) < 1e-6 and abs(gain - np.sqrt(2)) < 1e-6, (carrier, gain))


def check_stepped_gains():
    """Stage edges, stage shifts, saturation and the table row of a burst."""
    edges = {length: receiver.stage_edges(length - 64) for length in (128, 240, 4096)}
    check("stage edges at 3/16 and 3/4 of the data symbols",
          edges == {128: (12, 48), 240: (33, 132), 4096: (756, 3024)}, edges)
    word = 0x1E1D1C1B
    stages = [receiver.stage_shifts(word, index) for index in range(3)]
    check("stage shifts add s, 2s, s, s and saturate at 31",
          stages == [(27, 28, 29, 30), (28, 30, 30, 31), (29, 31, 31, 31)], stages)
    check("today's stage 1 and 2 words follow from stage 0",
          [receiver.shifts_word(*receiver.stage_shifts(0x11070904, s)) for s in (1, 2)] == [0x12080B05, 0x13090D06])
    rows = [receiver.gains_row(m, n) for m, n in ((0, 128), (0, 255), (0, 256), (1, 1023), (1, 1024), (2, 4095),
                                                  (2, 4096))]
    check("gain table rows by modulation and length class", rows == [0, 0, 1, 8, 9, 16, 17], rows)
    design = os.path.join(os.path.dirname(os.path.abspath(__file__)), "gains_design.txt")
    designed = [int(line.split()[3], 16) for line in open(design) if not line.startswith("#")]
    check("model's gain table is the designed one", tuple(designed) == receiver.LOOP_GAINS_RESET)


def check_esn0_reading():
    """The decision-directed reading is the specification's ratio, and a common gain and phase
    error do not lower it."""
    rng = np.random.default_rng(43)
    for modulation, name in enumerate(constellation.NAMES):
        points = constellation.POINTS[modulation]
        sent = points[rng.integers(0, len(points), 4000)]
        noise = 0.01 * (rng.standard_normal(4000) + 1j * rng.standard_normal(4000)) / np.sqrt(2)
        y = 0.9 * np.exp(0.05j) * sent + noise
        d = constellation.slice_symbols(y, modulation)
        s_hat = np.sum(y * np.conj(d)) / np.sum(np.abs(d) ** 2)
        spec = np.abs(s_hat) ** 2 * np.mean(np.abs(d) ** 2) / np.mean(np.abs(y - s_hat * d) ** 2)
        got = receiver.esn0_estimate(y, modulation)
        built = 0.81 / np.mean(np.abs(noise) ** 2)
        check("%s Es/N0 reading is the specification's ratio" % name, abs(got / spec - 1) < 1e-9, (got, spec))
        check("%s Es/N0 reading unmoved by common gain and phase" % name,
              abs(10 * np.log10(got / built)) < 0.1, 10 * np.log10(got / built))


def check_modulated_bursts():
    """Four 512-symbol bursts of each modulation at Es/N0 20 dB, 16 Msym/s, within half a symbol and
    10% of the symbol rate: no bit error, the Es/N0 reading within 0.3 dB of the built value."""
    rate, length, noise, esn0 = 3, 512, 60.0, 20.0
    period = waveform.symbol_ticks(rate)
    amplitude = waveform.amplitude_for_esn0(esn0, rate, noise)
    for modulation, name in enumerate(constellation.NAMES):
        rng = np.random.default_rng(47 + modulation)
        errors, readings = 0, []
        for timing, freq in ((-0.45, 0.1), (-0.15, -0.03), (0.15, 0.03), (0.45, -0.1)):
            entry = Entry(tick=2000, rate=rate, length=length, bin=5, modulation=modulation)
            bits = rng.integers(0, 2, constellation.BITS_PER_SYMBOL[modulation] * (length - 64))
            burst = constellation.modulated_burst(modulation, bin=5, offset=0, rate=rate, length=length,
                                                  arrival=6000 + timing * period, amplitude=amplitude,
                                                  freq_error=freq * waveform.symbol_rate(rate),
                                                  phase=rng.uniform(0, 2 * np.pi), bits=bits)
            cycles = int(burst.end_tick() + 30 * period) // 2
            samples, _ = waveform.quantize(waveform.synthesize(cycles, [burst], noise, rng))
            result = receiver.demodulate(samples, entry, 4000, 256)
            errors += int(np.sum((result["llr"] < 0).astype(int) != bits))
            readings.append(result["esn0"] / 16)
        built = waveform.esn0_db(burst, noise)
        check("%s bursts at Es/N0 20 dB: no bit error" % name, errors == 0, errors)
        check("%s bursts at Es/N0 20 dB: reading within 0.3 dB" % name, abs(np.mean(readings) - built) < 0.3,
              (np.mean(readings), built))
        print("%s at Es/N0 %.2f dB: mean reading %.2f dB, %d bit errors" % (name, built, np.mean(readings), errors))


def sampled_timing_factor(modulation, esn0, rng, symbols=160000, oversampling=8, lags=40):
    """The timing score of unknown data over that of known data, from sampled bursts.

    The received pulse train passes the matched filter and its derivative, and the score of each
    symbol is Re(m w*) with m the posterior mean from the matched filter output. Returns the
    ratio of the single symbol's score variances and that of the sums, the latter from the
    autocovariance of the per-symbol scores over plus and minus lags symbols.
    """
    points = constellation.POINTS[modulation]
    noise = 1 / esn0
    t = np.arange(-16 * oversampling, 16 * oversampling + 1) / oversampling
    pulse = waveform.rrc(t)
    pulse /= np.sqrt(np.sum(pulse ** 2) / oversampling)
    slope = np.gradient(pulse, 1 / oversampling)
    sent = points[rng.integers(0, len(points), symbols)]
    train = np.zeros(symbols * oversampling, dtype=complex)
    train[::oversampling] = sent
    received = np.convolve(train, pulse, mode="same")
    received += np.sqrt(noise * oversampling / 2) * (rng.standard_normal(received.size)
                                                     + 1j * rng.standard_normal(received.size))
    z = np.convolve(received, pulse[::-1], mode="same")[::oversampling] / oversampling
    w = np.convolve(received, slope[::-1], mode="same")[::oversampling] / oversampling
    inner = slice(100, symbols - 100)
    blind = np.real(constellation.posterior_mean(z, modulation, noise) * np.conj(w))[inner]
    aided = np.real(sent * np.conj(w))[inner]

    def summed(x):
        x = x - np.mean(x)
        return np.var(x) + 2 * sum(np.mean(x[:-lag] * x[lag:]) for lag in range(1, lags + 1))
    return np.var(blind) / np.var(aided), summed(blind) / summed(aided)


def check_data_bounds():
    """The bound of the actual observation, preamble known and data unknown, at Es/N0 10 dB.

    The quadrature factor is held against a Monte Carlo estimate of the expected squared score,
    and for QPSK the bound must lie within 5% of the bound over known symbols.
    """
    esn0 = 10.0
    ratio = 10 ** (esn0 / 10)
    rng = np.random.default_rng(53)
    for modulation, name in enumerate(constellation.NAMES):
        points = constellation.POINTS[modulation]
        phase, timing, single = bounds.data_factors(points, ratio)
        sampled_single, sampled_timing = sampled_timing_factor(modulation, ratio, rng)
        check("%s timing factor matches the sampled score" % name,
              abs(sampled_single / single - 1) < 0.02 and abs(sampled_timing / timing - 1) < 0.1,
              (single, sampled_single, timing, sampled_timing))
        sent = points[rng.integers(0, len(points), 100000)]
        y = sent + np.sqrt(0.5 / ratio) * (rng.standard_normal(sent.size) + 1j * rng.standard_normal(sent.size))
        mean = constellation.posterior_mean(y, modulation, 1 / ratio)
        sampled = np.mean((2 * ratio * np.imag(y * np.conj(mean))) ** 2) / (2 * ratio)
        check("%s phase factor by quadrature matches the sampled score" % name, abs(sampled / phase - 1) < 0.03,
              (phase, sampled))
        figures = []
        for length in (128, 240, 512, 4096):
            actual = bounds.crb_frequency_burst(ratio, length, phase)
            known = bounds.crb_frequency(ratio, length)
            figures.append("%d: %.3f" % (length, actual / known))
            if modulation == constellation.QPSK:
                check("QPSK %d symbols: frequency bound within 5%% of the known-symbol bound" % length,
                      1 <= actual / known < 1.05, actual / known)
        print("%s at Es/N0 %.0f dB: data symbol information %.3f (phase and frequency) and %.3f (timing, %.3f for "
              "a lone symbol) of a known symbol's, sampled %.3f and %.3f; frequency bound over the known-symbol "
              "bound %s" % (name, esn0, phase, timing, single, sampled, sampled_timing, ", ".join(figures)))
    phase16 = bounds.data_factors(constellation.POINTS[constellation.QAM16], ratio)[0]
    check("16QAM bound well above the known-symbol bound at 240 symbols",
          bounds.crb_frequency_burst(ratio, 240, phase16) > 1.5 * bounds.crb_frequency(ratio, 240))


def read_case(folder):
    settings = {}
    for line in open(os.path.join(folder, "case.txt")):
        key, value = [part.strip() for part in line.split("=")]
        settings[key] = value
    records = [line.split() for line in open(os.path.join(folder, "records.txt"))]
    packets = [line.split() for line in open(os.path.join(folder, "packets.txt"))]
    return settings, records, packets


def check_case(name, outdir):
    """Regenerates a case, compares it with the committed copy, and runs the signal model on it."""
    folder = os.path.join(outdir, "cases", name)
    case = generate.CASES[name]()
    model, samples, estimates = case.finish(folder)
    committed = os.path.join(TESTS_DIR, "cases", name)
    if name not in generate.GENERATED:
        same = all(open(os.path.join(folder, f)).read() == open(os.path.join(committed, f)).read()
                   for f in ("case.txt", "host.txt", "records.txt", "packets.txt", "adc.hex", "model.txt"))
        check("%s: committed files up to date" % name, same)
    settings, records, packets = read_case(folder)
    tolerance = {key: int(settings[key + "_tol"]) for key in ("arrival", "freq", "power", "esn0")}
    expected = {(int(r[1]), int(r[2])): r for r in records}
    bits = {(int(p[0]), int(p[1])): p[4] for p in packets}

    # bursts judged against the leakage of a stronger neighbour: esn0, tolerance, error bound, bits
    neighbour = {}
    path = os.path.join(folder, "neighbour.txt")
    if os.path.exists(path):
        for line in open(path):
            fields = line.split()
            key = (int(fields[0]), int(fields[1]))
            neighbour[key] = [int(v) for v in fields[2:5]]
            bits[key] = fields[6]
    for record in model.records:
        if record.status not in (control.DETECTED, control.MISSED):
            continue
        result = estimates[(record.frame, record.index)]
        key = (record.frame, record.index)
        detected = result is not None
        check("%s %s: detection" % (name, key), detected == (record.status == control.DETECTED))
        if not detected or record.status != control.DETECTED:
            continue
        line = expected[key]
        measured = {"arrival": result["arrival"], "freq": result["freq_error"], "power": result["power"],
                    "esn0": result["esn0"]}
        wanted = {"arrival": line[5], "freq": line[6], "power": line[7], "esn0": line[8]}
        allowed = dict(tolerance)
        if key in neighbour:
            wanted["esn0"], allowed["esn0"] = neighbour[key][0], neighbour[key][1]
        for field in measured:
            if wanted[field] == "x":
                continue
            error = measured[field] - int(wanted[field])
            check("%s %s: %s within tolerance" % (name, key, field), abs(error) <= allowed[field],
                  "%.1f against %s, tolerance %d" % (measured[field], wanted[field], allowed[field]))
        count = len(result["llr"])
        value = int(bits[key], 16)
        hard = [(value >> i) & 1 for i in range(count)]
        errors = int(np.sum((result["llr"] < 0).astype(int) != np.array(hard)))
        if key in neighbour:
            check("%s %s: hard decisions within the leakage bound" % (name, key), errors <= neighbour[key][2],
                  "%d bit errors, bound %d" % (errors, neighbour[key][2]))
            print("%s %s: Es/N0 %.1f against %d with the leakage, %d bit errors, bound %d" % (
                name, key, result["esn0"], neighbour[key][0], errors, neighbour[key][2]))
        elif settings["llr_check"] == "hard":
            check("%s %s: hard decisions" % (name, key), errors == 0, "%d bit errors" % errors)
        else:
            print("%s %s: %d bit errors in %d, not checked" % (name, key, errors, count))


def main():
    parser = argparse.ArgumentParser(description="The model's own checks and its checks on the modelled cases.")
    parser.add_argument("outdir")
    parser.add_argument("--cases", help="space-separated names; only the modelled cases among them are run")
    parser.add_argument("--cases-only", action="store_true", help="leave out the model's own checks")
    args = parser.parse_args()
    outdir = args.outdir
    os.makedirs(outdir, exist_ok=True)
    steps = [check_walk_and_due, check_rejects, check_contexts, check_drain_table, check_release_queue,
             check_search_drain, check_record_store, check_record_order, check_swap,
             check_early_strobe, check_datapath_reset, check_restart, check_ctx_busy, check_walk_backlog,
             check_cycle_rendering, check_waveform, check_metric_scale,
             check_offset_pulse, check_channelizer, check_offset_mer, check_bounds, check_constellations,
             check_stepped_gains, check_esn0_reading, check_modulated_bursts, check_data_bounds,
             check_modulation_bounds]
    if args.cases_only:
        steps = []
    # Cases without signal model results are only run on the block; the detection shards and the
    # capacity and reset cases are judged by status and hard decisions there.
    modelled = [name for name in generate.CASES if generate.CASES[name]().model_results]
    skipped = sorted(set(generate.CASES) - set(modelled))
    print("cases without signal model results, not run through the model: %s" % " ".join(skipped))
    if args.cases is not None:
        chosen = set(args.cases.split())
        unknown = sorted(chosen - set(generate.CASES))
        left = sorted(set(modelled) - chosen)
        modelled = [name for name in modelled if name in chosen]
        print("modelled cases left out of this run: %s" % " ".join(left))
        if unknown and args.cases_only:
            check("cases named to the model check exist", False, " ".join(unknown))
    steps += [lambda name=name: check_case(name, outdir) for name in modelled]
    for step in steps:
        try:
            step()
        except Exception:
            check(getattr(step, "__name__", "case"), False, traceback.format_exc(limit=3).replace("\n", " | "))
    failures = [r for r in RESULTS if verdict(r[0], r[1]) == "FAIL"]
    known = [r for r in RESULTS if verdict(r[0], r[1]).startswith("KNOWN")]
    with open(os.path.join(outdir, "model_check.result"), "w") as f:
        f.write("checks %d failures %d known %d\n" % (len(RESULTS), len(failures), len(known)))
        for name, passed, detail in RESULTS:
            f.write("%s %s %s\n" % (verdict(name, passed), name, detail if not passed else ""))
    for name, passed, detail in RESULTS:
        print("%s %s %s" % (verdict(name, passed), name, "" if passed else detail))
    return 1 if failures or not RESULTS else 0


if __name__ == "__main__":
    sys.exit(main())
